# =============================================================================
# pnr.mk : router, equivalence and gate-level simulation commands
# =============================================================================

# -----------------------------------------------------------------------------
# Router
# -----------------------------------------------------------------------------
# The stock flow runs the router in place of OpenROAD. It takes the same
# commands and variables, so nothing else of the flow changes. The sign-off
# script sources the hook for the router's own wiring check.
PNR_ROUTER     := $(shell command -v laypnr)
PNR_FLOW_ARGS   = OPENROAD_EXE=$(PNR_ROUTER) PNR_SIGNOFF_HOOK=$(CURDIR)/tools/signoff_wiring.tcl

PNR_VERSION_CMD = laypnr -version

# -----------------------------------------------------------------------------
# Equivalence of a netlist with its RTL
# -----------------------------------------------------------------------------
# $(call equiv_cmd,TOP,OUTDIR,NETLIST,STAGES,FILELISTS,PARAMS)
equiv_cmd = tools/equiv.sh $(1) $(2) $(3) $(4) "$(SYNTH_LIBS)" "$(5)" "$(6)"

EQUIV_VERSION_CMD = eqcheck --version

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------
# Cell models carry timing checks that a zero-delay netlist would trip.
# $(call gate_test_cmd,FILELIST,TOP,DUT,SEED,ARGS): random two-state start
# of the netlist, as in the unit tests
gate_test_cmd = poppy sim -f $(1) --top $(2) --seed $(4) -nospecify \
                --two-state=random:$(4) --two-state-module $(3) $(5)

# $(call gate_reset_cmd,FILELIST,TOP,ARGS): four-state, every register at X
gate_reset_cmd = poppy sim -f $(1) --top $(2) -nospecify $(3)

# -----------------------------------------------------------------------------
# Presence check of the layout tools
# -----------------------------------------------------------------------------
.PHONY: pnr-tool-check
pnr-tool-check:
	@test -n "$(PNR_ROUTER)" || { echo "missing tool: laypnr" >&2; exit 1; }
	@command -v eqcheck >/dev/null || { echo "missing tool: eqcheck" >&2; exit 1; }
	@command -v gatesyn >/dev/null || { echo "missing tool: gatesyn" >&2; exit 1; }
	@command -v poppy >/dev/null || { echo "missing tool: poppy" >&2; exit 1; }
	@$(PNR_VERSION_CMD)
	@$(EQUIV_VERSION_CMD)

# -----------------------------------------------------------------------------
# Synthesis of a layout netlist
# -----------------------------------------------------------------------------
# $(call synth_netlist_cmd,TOP,FILELIST,OUTDIR,PARAMS,STAGES): flat, with
# the intermediate netlists that the equivalence checker takes as hints
synth_netlist_cmd = tools/synth.sh $(1) $(2) $(3) "$(SYNTH_LIBS)" syn/constraints.sdc \
                    "$(SYNTH_MACRO_LIST)" "" "$(4)" $(5)
