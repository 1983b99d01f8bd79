[tasks]
count2 proof
count3 proof
cover

[options]
proof: mode prove
cover: mode cover
cover: depth 8

[engines]
proof: abc pdr
cover: smtbmc yices

[script]
count2: read_slang cfx_axi_arbiter.v cfx_axi_arbiter_formal.sv --top cfx_axi_arbiter_formal -G COUNT=2
count3: read_slang cfx_axi_arbiter.v cfx_axi_arbiter_formal.sv --top cfx_axi_arbiter_formal -G COUNT=3
cover: read_slang cfx_axi_arbiter.v cfx_axi_arbiter_formal.sv --top cfx_axi_arbiter_formal -G COUNT=3
prep -top cfx_axi_arbiter_formal

[files]
../../rtl/axi/cfx_axi_arbiter.v
cfx_axi_arbiter_formal.sv
