[tasks]
bmc
cover

[options]
timeout 2400
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 20
cover: vcd off

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include -I rtl/common -f rtl/bank.f rtl/umon/hw_l2_umon_counter.v rtl/umon/hw_l2_umon_part.v fv_occupancy.sv --top hw_l2_bank -G NUM_BANKS=1 -G NUM_WAYS=4 -G SETS_PER_BANK=4 -G NUM_PARTITIONS=4 -G MSHRS_PER_BANK=4 -G REQ_ENTRIES=8
prep -top hw_l2_bank
memory_map
opt -fast
setundef -anyseq

[files]
rtl
dv/formal/fv_occupancy.sv
