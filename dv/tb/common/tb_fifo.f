-f rtl/common.f
dv/sva/hw_fifo_chk.sv
dv/tb/common/tb_fifo.sv
