[tasks]
prove
cover

[options]
timeout 2400
prove: mode prove
cover: mode cover
cover: depth 16
cover: vcd off

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include -f rtl/ingress.f fv_ingress_table.sv --top fv_ingress_table
prep -top fv_ingress_table
flatten
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
rtl
dv/formal/fv_ingress_table.sv
