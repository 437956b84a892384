+incdir+rtl/include
+incdir+rtl/common
+incdir+rtl/ctrl
rtl/common/hw_ram_1p.v
rtl/common/hw_ram_1r1w.v
rtl/common/hw_secded_enc.v
rtl/common/hw_secded_dec.v
rtl/common/hw_fifo.v
rtl/common/hw_arb_rr.v
rtl/common/hw_arb_age.v
rtl/common/hw_l2_addr_map.v
rtl/common/hw_l2_addr_build.v
rtl/ingress/hw_l2_ingress_oldest.v
rtl/ingress/hw_l2_ingress_top2.v
rtl/ingress/hw_l2_ingress_pick.v
rtl/ingress/hw_l2_ingress_table.v
rtl/ingress/hw_l2_ingress_quota.v
rtl/ingress/hw_l2_ingress_resp.v
rtl/ingress/hw_l2_ingress.v
rtl/admit/hw_l2_admit_encode.v
rtl/admit/hw_l2_admit_table.v
rtl/admit/hw_l2_admit_group.v
rtl/admit/hw_l2_admit_quota.v
rtl/admit/hw_l2_admit_pick.v
rtl/admit/hw_l2_admit.v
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
rtl/miss/hw_l2_miss_ram.v
rtl/miss/hw_l2_miss_lbuf.v
rtl/miss/hw_l2_miss_target.v
rtl/miss/hw_l2_miss_wbb_port.v
rtl/miss/hw_l2_miss_wbb_drain.v
rtl/miss/hw_l2_miss_wbb.v
rtl/miss/hw_l2_miss_mshr.v
rtl/miss/hw_l2_miss.v
rtl/miss/hw_l2_miss_share.v
rtl/memport/hw_l2_memport_rr.v
rtl/memport/hw_l2_memport_regulator.v
rtl/memport/hw_l2_memport_select.v
rtl/memport/hw_l2_memport_wdata.v
rtl/memport/hw_l2_memport.v
rtl/ctrl/hw_l2_ctrl_decode.v
rtl/ctrl/hw_l2_ctrl_part.v
rtl/ctrl/hw_l2_ctrl_commit.v
rtl/ctrl/hw_l2_ctrl_counter.v
rtl/ctrl/hw_l2_ctrl_errlog.v
rtl/ctrl/hw_l2_ctrl_alloc.v
rtl/ctrl/hw_l2_ctrl_walk.v
rtl/ctrl/hw_l2_ctrl_maint.v
rtl/ctrl/hw_l2_ctrl_global.v
rtl/ctrl/hw_l2_ctrl.v
rtl/umon/hw_l2_umon_match.v
rtl/umon/hw_l2_umon_lru.v
rtl/umon/hw_l2_umon_counter.v
rtl/umon/hw_l2_umon_group.v
rtl/umon/hw_l2_umon_part.v
rtl/umon/hw_l2_umon.v
rtl/alloc/hw_l2_alloc_pick.v
rtl/alloc/hw_l2_alloc_epoch.v
rtl/alloc/hw_l2_alloc.v
rtl/top/hw_l2_top.v
