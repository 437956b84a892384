+incdir+rtl/include
rtl/common/hw_ram_1r1w.v
rtl/common/hw_l2_addr_build.v
rtl/miss/hw_l2_miss_ram.v
rtl/miss/hw_l2_miss_lbuf.v
rtl/miss/hw_l2_miss_target.v
rtl/miss/hw_l2_miss_wbb_port.v
rtl/miss/hw_l2_miss_wbb_drain.v
rtl/miss/hw_l2_miss_wbb.v
rtl/miss/hw_l2_miss_mshr.v
rtl/miss/hw_l2_miss.v
