+incdir+rtl/include
+incdir+rtl/ctrl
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
