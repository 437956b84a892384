-f rtl/common.f
dv/sva/hw_secded_enc_chk.sv
dv/sva/hw_secded_dec_chk.sv
dv/tb/common/tb_secded.sv
