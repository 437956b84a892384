# =============================================================================
# asap7.mk : ASAP7 slow-corner libraries for synthesis
# =============================================================================

# FLOW_HOME points at OpenROAD-flow-scripts, whose platform holds the PDK
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Sequential cells first, since the first library sets the time unit
ASAP7_SS_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz

# RAM wrappers are kept as black boxes until the macro mapping lands
SYNTH_BLACKBOXES := hw_ram_1p hw_ram_1r1w

# Units synthesized on their own: top and file list
SYNTH_UNITS := \
  hw_l2_ingress:rtl/ingress.f \
  hw_l2_memport:rtl/memport.f \
  hw_l2_ctrl:rtl/ctrl.f \
  hw_l2_alloc:rtl/alloc.f \
  hw_l2_admit:rtl/admit.f \
  hw_l2_bank:rtl/bank.f \
  hw_l2_miss:rtl/miss.f \
  hw_l2_umon:rtl/umon.f
