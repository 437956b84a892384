+incdir+rtl/common
rtl/common/hw_ram_1p.v
rtl/common/hw_ram_1r1w.v
rtl/common/hw_secded_enc.v
rtl/common/hw_secded_dec.v
rtl/common/hw_fifo.v
rtl/common/hw_arb_rr.v
rtl/common/hw_arb_age.v
rtl/common/hw_l2_addr_map.v
rtl/common/hw_l2_addr_build.v
