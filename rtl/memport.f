+incdir+rtl/include
rtl/common/hw_ram_1r1w.v
rtl/common/hw_fifo.v
rtl/memport/hw_l2_memport_rr.v
rtl/memport/hw_l2_memport_regulator.v
rtl/memport/hw_l2_memport_select.v
rtl/memport/hw_l2_memport_wdata.v
rtl/memport/hw_l2_memport.v
