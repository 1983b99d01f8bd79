[tasks]
depth2 proof
depth4 proof
cover

[options]
proof: mode prove
proof: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
depth2: read_slang cfx_fifo.v cfx_fifo_formal.sv --top cfx_fifo_formal -G DEPTH=2 -G WIDTH=2
depth4: read_slang cfx_fifo.v cfx_fifo_formal.sv --top cfx_fifo_formal -G DEPTH=4 -G WIDTH=2
cover: read_slang cfx_fifo.v cfx_fifo_formal.sv --top cfx_fifo_formal -G DEPTH=4 -G WIDTH=2
prep -top cfx_fifo_formal

[files]
../../rtl/common/cfx_fifo.v
cfx_fifo_formal.sv
