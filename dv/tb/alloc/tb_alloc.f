+incdir+rtl/include
-f rtl/alloc.f
dv/sva/hw_l2_alloc_chk.sv
dv/tb/alloc/tb_alloc.sv
