# =============================================================================
# asap7.mk : ASAP7 slow-corner libraries, macros and synthesis units
# =============================================================================

# FLOW_HOME points at OpenROAD-flow-scripts, whose platform holds the PDK
ASAP7_PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR      ?= $(ASAP7_PLATFORM_DIR)/lib/NLDM

# Sequential cells first, since the first library sets the time unit
ASAP7_SS_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
# The wrappers tile their arrays over exactly these cells, one-port SRAMs
# behind hw_ram_1p and 1R1W register files behind hw_ram_1r1w.
ASAP7_MACROS := \
  fakeram7_2048x39 \
  fakeram7_256x256 \
  fakeram7_64x256 \
  fakeregfile_128x64 \
  fakeregfile_64x64 \
  fakeregfile_32x46

ASAP7_MACRO_LIBS := $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
ASAP7_MACRO_LEFS := $(foreach macro,$(ASAP7_MACROS),$(ASAP7_PLATFORM_DIR)/lef/$(macro).lef)

# Macros last, after the cells that set the units
SYNTH_LIBS := $(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)

# Defines HW_RAM_MACROS and adds the tiles to every synthesis run
SYNTH_MACRO_LIST := syn/macros.f

# -----------------------------------------------------------------------------
# Synthesis runs
# -----------------------------------------------------------------------------
# Units on their own (top and file list), then the full design
SYNTH_UNITS := \
  hw_l2_ingress:rtl/ingress.f \
  hw_l2_memport:rtl/memport.f \
  hw_l2_ctrl:rtl/ctrl.f \
  hw_l2_admit:rtl/admit.f \
  hw_l2_bank:rtl/bank.f \
  hw_l2_miss:rtl/miss.f \
  hw_l2_miss_share:rtl/miss_share.f \
  hw_l2_umon:rtl/umon.f \
  hw_l2_alloc:rtl/alloc.f \
  hw_l2_top:rtl/top.f

# Modules kept whole in the full design, so that their cells are counted
SYNTH_TOP_KEEP := hw_l2_ingress hw_l2_admit hw_l2_bank hw_l2_miss hw_l2_miss_share hw_l2_memport hw_l2_umon hw_l2_alloc hw_l2_ctrl
