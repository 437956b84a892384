-f rtl/common.f
dv/sva/hw_arb_rr_chk.sv
dv/sva/hw_arb_age_chk.sv
dv/tb/common/tb_arb.sv
