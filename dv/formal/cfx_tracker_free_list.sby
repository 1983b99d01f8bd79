[options]
mode prove

[engines]
abc pdr

[script]
read_slang cfx_fifo.v cfx_ram_sp.v cfx_tracker_free_list.v cfx_tracker_free_list_formal.sv --top cfx_tracker_free_list_formal -G DEPTH=4
prep -top cfx_tracker_free_list_formal

[files]
../../rtl/common/cfx_fifo.v
../../rtl/common/cfx_ram_sp.v
../../rtl/tracker/cfx_tracker_free_list.v
cfx_tracker_free_list_formal.sv
