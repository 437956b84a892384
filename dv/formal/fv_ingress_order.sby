[tasks]
bmc
cover

[options]
timeout 2400
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 20
cover: vcd off

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include -f rtl/ingress.f fv_ingress_order.sv --top fv_ingress_order
prep -top fv_ingress_order
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
rtl
dv/formal/fv_ingress_order.sv
