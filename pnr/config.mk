# =============================================================================
# config.mk : layout settings of every block, ASAP7
# =============================================================================

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_BLOCK)

# -----------------------------------------------------------------------------
# Netlist and constraints
# -----------------------------------------------------------------------------
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_HOME)/constraints.sdc
export PNR_SYNTH_SDC       = $(PNR_HOME)/../syn/constraints.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
include $(PNR_HOME)/../syn/asap7.mk

export ADDITIONAL_LEFS  = $(ASAP7_MACRO_LEFS)
export ADDITIONAL_LIBS  = $(ASAP7_MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# The units' wide buses need a pin on every track of the die edge.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# The margins keep slack in hand for the step from global-route estimates
# to extracted wires. The setup margin also limits the hold buffers on paths
# that are short at the fast corner and long at the slow one, such as the
# bandwidth limits into memport's adders.
export HOLD_SLACK_MARGIN     = 10
export SETUP_SLACK_MARGIN    = 40
export POST_GLOBAL_ROUTE_TCL = $(PNR_HOME)/hold.tcl
