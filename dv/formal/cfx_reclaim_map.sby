[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16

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
