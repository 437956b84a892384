+define+HW_RAM_MACROS
+incdir+rtl/common
rtl/common/hw_ram_1p_macro.v
rtl/common/hw_ram_1r1w_macro.v
