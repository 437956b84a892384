dv/env/hw_l2_ref_lru.sv
dv/env/hw_l2_ref_shares.sv
dv/tb/refmodel/tb_ref_perf.sv
