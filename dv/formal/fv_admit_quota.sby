[tasks]
prove
reserve
pool
cover

[options]
timeout 2400
prove: mode prove
reserve: mode prove
pool: mode prove
pool: depth 4
cover: mode cover
cover: depth 16
cover: vcd off

[engines]
prove: abc pdr
reserve: abc pdr
pool: smtbmc yices
cover: smtbmc bitwuzla

[script]
prove: read_slang -D FV_COUNTS_ONLY -I rtl/include -f rtl/admit.f fv_admit_quota.sv --top hw_l2_admit_quota -G NUM_PARTITIONS=4 -G MSHRS_PER_BANK=4
reserve: read_slang -D FV_RESERVED_ONLY -I rtl/include -f rtl/admit.f fv_admit_quota.sv --top hw_l2_admit_quota -G NUM_PARTITIONS=4 -G MSHRS_PER_BANK=4
pool: read_slang -D FV_POOL_ONLY -I rtl/include -f rtl/admit.f fv_admit_quota.sv --top hw_l2_admit_quota -G NUM_PARTITIONS=4 -G MSHRS_PER_BANK=4
cover: read_slang -I rtl/include -f rtl/admit.f fv_admit_quota.sv --top hw_l2_admit_quota -G NUM_PARTITIONS=4 -G MSHRS_PER_BANK=4
prep -top hw_l2_admit_quota
flatten
prove: opt -fast
prove: techmap
prove: opt -fast
reserve: opt -fast
reserve: techmap
reserve: opt -fast
setundef -anyseq

[files]
rtl
dv/formal/fv_admit_quota.sv
