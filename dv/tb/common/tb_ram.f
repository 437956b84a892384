-f rtl/common.f
dv/sva/hw_ram_1p_chk.sv
dv/sva/hw_ram_1r1w_chk.sv
dv/tb/common/tb_ram.sv
