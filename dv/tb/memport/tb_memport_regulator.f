-f rtl/memport.f
+incdir+rtl/include
dv/sva/hw_l2_memport_chk.sv
dv/sva/hw_ram_1r1w_chk.sv
dv/sva/hw_fifo_chk.sv
dv/tb/memport/tb_memport_regulator.sv
