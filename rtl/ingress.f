+incdir+rtl/include
rtl/common/hw_l2_addr_map.v
rtl/common/hw_ram_1r1w.v
rtl/common/hw_fifo.v
rtl/ingress/hw_l2_ingress_oldest.v
rtl/ingress/hw_l2_ingress_top2.v
rtl/ingress/hw_l2_ingress_pick.v
rtl/ingress/hw_l2_ingress_table.v
rtl/ingress/hw_l2_ingress_quota.v
rtl/ingress/hw_l2_ingress_resp.v
rtl/ingress/hw_l2_ingress.v
