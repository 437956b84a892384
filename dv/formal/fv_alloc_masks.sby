[tasks]
prove
cover

[options]
timeout 2400
prove: mode prove
cover: mode cover
cover: depth 80
cover: vcd off

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include -f rtl/alloc.f fv_alloc_masks.sv --top fv_alloc_masks
prep -top fv_alloc_masks
setundef -anyseq

[files]
rtl
dv/formal/fv_alloc_masks.sv
