+incdir+rtl/include
rtl/common/hw_ram_1r1w.v
rtl/umon/hw_l2_umon_match.v
rtl/umon/hw_l2_umon_lru.v
rtl/umon/hw_l2_umon_counter.v
rtl/umon/hw_l2_umon_group.v
rtl/umon/hw_l2_umon_part.v
rtl/umon/hw_l2_umon.v
