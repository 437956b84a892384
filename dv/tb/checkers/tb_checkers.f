dv/checkers/hw_l2_axi_chk.sv
dv/checkers/hw_l2_apb_chk.sv
dv/tb/checkers/tb_checkers.sv
