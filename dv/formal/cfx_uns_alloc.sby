[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . cfx_uns_alloc.v cfx_uns_alloc_formal.sv --top cfx_uns_alloc_formal -G INDEX_W=3
prep -top cfx_uns_alloc_formal

[files]
../../rtl/include/cfx_defs.vh
../../rtl/host/cfx_uns_alloc.v
cfx_uns_alloc_formal.sv
