[tasks]
count2
count3

[options]
mode prove

[engines]
abc pdr

[script]
count2: read_slang cfx_axi_arbiter.v cfx_axi_arbiter_formal.sv --top cfx_axi_arbiter_formal -G COUNT=2
count3: read_slang cfx_axi_arbiter.v cfx_axi_arbiter_formal.sv --top cfx_axi_arbiter_formal -G COUNT=3
prep -top cfx_axi_arbiter_formal

[files]
../../rtl/axi/cfx_axi_arbiter.v
cfx_axi_arbiter_formal.sv
