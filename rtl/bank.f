+incdir+rtl/include
+incdir+rtl/common
rtl/common/hw_ram_1p.v
rtl/common/hw_ram_1r1w.v
rtl/common/hw_secded_enc.v
rtl/common/hw_secded_dec.v
rtl/common/hw_fifo.v
rtl/common/hw_l2_addr_build.v
rtl/bank/hw_l2_bank_ecc_dec.v
rtl/bank/hw_l2_bank_ecc_enc.v
rtl/bank/hw_l2_bank_victim.v
rtl/bank/hw_l2_bank_walk.v
rtl/bank/hw_l2_bank_decide.v
rtl/bank/hw_l2_bank_input.v
rtl/bank/hw_l2_bank_resp.v
rtl/bank/hw_l2_bank_front.v
rtl/bank/hw_l2_bank_back.v
rtl/bank/hw_l2_bank.v
