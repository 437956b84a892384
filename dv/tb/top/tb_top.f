-f rtl/top.f
+incdir+rtl/include
+incdir+dv/tb/top
dv/sva/hw_arb_age_chk.sv
dv/sva/hw_arb_rr_chk.sv
dv/sva/hw_fifo_chk.sv
dv/sva/hw_l2_admit_chk.sv
dv/sva/hw_l2_admit_quota_chk.sv
dv/sva/hw_l2_alloc_chk.sv
dv/sva/hw_l2_bank_chk.sv
dv/sva/hw_l2_ctrl_chk.sv
dv/sva/hw_l2_ingress_chk.sv
dv/sva/hw_l2_memport_chk.sv
dv/sva/hw_l2_miss_chk.sv
dv/sva/hw_l2_min_entry_chk.sv
dv/sva/hw_l2_top_chk.sv
dv/sva/hw_l2_umon_chk.sv
dv/sva/hw_ram_1p_chk.sv
dv/sva/hw_ram_1r1w_chk.sv
dv/checkers/hw_l2_axi_chk.sv
dv/checkers/hw_l2_apb_chk.sv
dv/checkers/hw_l2_placement_chk.sv
dv/checkers/hw_l2_occupancy_chk.sv
dv/env/hw_l2_traffic_pkg.sv
dv/env/hw_l2_ddr_model.sv
dv/env/hw_l2_ref_lru.sv
dv/env/hw_l2_ref_shares.sv
dv/env/hw_l2_ref_model.sv
dv/env/hw_l2_scoreboard.sv
dv/env/hw_l2_cu_model.sv
dv/env/hw_l2_apb_host.sv
dv/tb/top/tb_top_inject.sv
dv/tb/top/tb_top_bind.sv
dv/tb/top/tb_top_forward_count.sv
dv/tb/top/tb_top_drain_count.sv
dv/tb/top/tb_top_share_count.sv
dv/tb/top/tb_top.sv
