[tasks]
bmc
cover

[options]
timeout 2400
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 10
cover: vcd off

[engines]
bmc: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include -f rtl/ingress.f fv_ingress_limits.sv --top hw_l2_ingress -G NUM_BANKS=1 -G SETS_PER_BANK=4 -G NUM_PARTITIONS=4 -G REQ_ENTRIES=8
prep -top hw_l2_ingress
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
rtl
dv/formal/fv_ingress_limits.sv
