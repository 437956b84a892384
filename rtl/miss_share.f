+incdir+rtl/include
rtl/miss/hw_l2_miss_share.v
