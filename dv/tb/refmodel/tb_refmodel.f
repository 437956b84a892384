dv/env/hw_l2_ddr_model.sv
dv/env/hw_l2_ref_lru.sv
dv/env/hw_l2_ref_model.sv
dv/env/hw_l2_scoreboard.sv
dv/tb/refmodel/tb_refmodel.sv
