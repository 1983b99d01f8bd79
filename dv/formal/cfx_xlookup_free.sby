[tasks]
ownership proof
rate proof
cover

[options]
proof: mode prove
cover: mode cover
cover: depth 16

[engines]
proof: abc pdr
cover: smtbmc yices

[script]
ownership: read_slang -I . cfx_ram_sp.v cfx_xlookup_free.v cfx_xlookup_free_formal.sv --top cfx_xlookup_free_formal -G EXCH_LOG2=2
cover: read_slang -I . cfx_ram_sp.v cfx_xlookup_free.v cfx_xlookup_free_formal.sv --top cfx_xlookup_free_formal -G EXCH_LOG2=2
rate: read_slang -I . cfx_ram_sp.v cfx_xlookup_free.v cfx_xlookup_free_formal.sv --top cfx_xlookup_free_formal -G EXCH_LOG2=4 -G OWNERSHIP=0
prep -top cfx_xlookup_free_formal

[files]
../../rtl/include/cfx_defs.vh
../../rtl/common/cfx_ram_sp.v
../../rtl/lookup/cfx_xlookup_free.v
cfx_xlookup_free_formal.sv
