+incdir+rtl/include
rtl/alloc/hw_l2_alloc_pick.v
rtl/alloc/hw_l2_alloc_epoch.v
rtl/alloc/hw_l2_alloc.v
