+incdir+rtl/include
rtl/common/hw_fifo.v
rtl/common/hw_arb_rr.v
rtl/admit/hw_l2_admit_encode.v
rtl/admit/hw_l2_admit_table.v
rtl/admit/hw_l2_admit_group.v
rtl/admit/hw_l2_admit_quota.v
rtl/admit/hw_l2_admit_pick.v
rtl/admit/hw_l2_admit.v
