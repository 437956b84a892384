-f rtl/memport.f
+incdir+rtl/include
+incdir+dv/tb/memport
dv/checkers/hw_l2_axi_chk.sv
dv/sva/hw_l2_memport_chk.sv
dv/sva/hw_ram_1r1w_chk.sv
dv/sva/hw_fifo_chk.sv
dv/sva/hw_arb_rr_chk.sv
dv/env/hw_l2_ddr_model.sv
dv/env/hw_l2_ref_shares.sv
dv/tb/memport/tb_memport_share.sv
