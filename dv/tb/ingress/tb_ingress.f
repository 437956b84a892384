+incdir+rtl/include
-f rtl/ingress.f
dv/env/hw_l2_traffic_pkg.sv
dv/env/hw_l2_cu_model.sv
dv/checkers/hw_l2_axi_chk.sv
dv/sva/hw_l2_ingress_chk.sv
dv/sva/hw_ram_1r1w_chk.sv
dv/sva/hw_fifo_chk.sv
dv/tb/ingress/tb_ingress.sv
