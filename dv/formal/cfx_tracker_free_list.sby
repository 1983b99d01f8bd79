[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang cfx_fifo.v cfx_ram_sp.v cfx_tracker_free_list.v cfx_tracker_free_list_formal.sv --top cfx_tracker_free_list_formal -G DEPTH=4
prep -top cfx_tracker_free_list_formal

[files]
../../rtl/common/cfx_fifo.v
../../rtl/common/cfx_ram_sp.v
../../rtl/tracker/cfx_tracker_free_list.v
cfx_tracker_free_list_formal.sv
