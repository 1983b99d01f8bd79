[tasks]
depth2
depth4

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
depth2: read_slang cfx_fifo.v cfx_fifo_formal.sv --top cfx_fifo_formal -G DEPTH=2 -G WIDTH=2
depth4: read_slang cfx_fifo.v cfx_fifo_formal.sv --top cfx_fifo_formal -G DEPTH=4 -G WIDTH=2
prep -top cfx_fifo_formal

[files]
../../rtl/common/cfx_fifo.v
cfx_fifo_formal.sv
