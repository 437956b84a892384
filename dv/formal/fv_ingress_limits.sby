[tasks]
bmc
cover

[options]
timeout 540
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 10
cover: vcd off

[engines]
bmc: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include -f rtl/ingress.f fv_ingress_limits.sv --top fv_ingress_limits
prep -top fv_ingress_limits
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
rtl
dv/formal/fv_ingress_limits.sv
