[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I . cfx_ram_sp.v cfx_reclaim_map.v cfx_reclaim_map_formal.sv --top cfx_reclaim_map_formal
prep -top cfx_reclaim_map_formal

[files]
../../rtl/include/cfx_defs.vh
../../rtl/common/cfx_ram_sp.v
../../rtl/reclaim/cfx_reclaim_map.v
cfx_reclaim_map_formal.sv
