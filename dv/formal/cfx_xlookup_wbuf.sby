[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -I . cfx_xlookup_wbuf.v cfx_xlookup_wbuf_formal.sv --top cfx_xlookup_wbuf_formal
prep -top cfx_xlookup_wbuf_formal

[files]
../../rtl/include/cfx_defs.vh
../../rtl/lookup/cfx_xlookup_wbuf.v
cfx_xlookup_wbuf_formal.sv
