-f rtl/admit.f
+incdir+rtl/include
dv/sva/hw_fifo_chk.sv
dv/sva/hw_arb_rr_chk.sv
dv/tb/admit/tb_admit.sv
dv/sva/hw_l2_admit_chk.sv
dv/sva/hw_l2_admit_quota_chk.sv
