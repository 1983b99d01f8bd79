[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang cfx_fifo.v cfx_fifo_formal.sv --top cfx_fifo_formal -G DEPTH=2 -G WIDTH=2
prep -top cfx_fifo_formal

[files]
../../rtl/common/cfx_fifo.v
cfx_fifo_formal.sv
