-f rtl/umon.f
+incdir+rtl/include
dv/sva/hw_ram_1r1w_chk.sv
dv/sva/hw_l2_umon_chk.sv
dv/tb/umon/tb_umon.sv
