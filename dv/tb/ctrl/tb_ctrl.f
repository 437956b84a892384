+incdir+rtl/include
+incdir+dv/tb/ctrl
-f rtl/ctrl.f
dv/checkers/hw_l2_apb_chk.sv
dv/sva/hw_l2_ctrl_chk.sv
dv/tb/ctrl/tb_ctrl.sv
