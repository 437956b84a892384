# =============================================================================
# tools.mk : simulator, synthesis and equivalence commands
# =============================================================================

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------
# One test run from the repository root. The run starts the design under test
# from a random two-state state derived from the seed.
SIM_TEST_CMD = poppy sim -f {filelist} --top {top} --seed {seed} \
               --two-state=random:{seed} --two-state-module {dut} {args}

# The same run with every register of the design starting at X
SIM_TEST_X_CMD = poppy sim -f {filelist} --top {top} --seed {seed} {args}
export SIM_TEST_X_CMD

# Compile only, for the mutant build check
SIM_BUILD_CMD = poppy sim --lint-only -f {filelist} --top {top} {args}

SIM_VERSION_CMD = poppy --version

# -----------------------------------------------------------------------------
# Elaboration check: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
# $(call elab_cmd,TOP,FILELIST,PARAMETERS)
elab_cmd = gatesyn lint --top $(1) --rules chip --no-latches -f $(2) $(3)

SYNTH_VERSION_CMD = gatesyn --version

# -----------------------------------------------------------------------------
# Presence check of the tools above
# -----------------------------------------------------------------------------
.PHONY: tool-check
tool-check:
	@command -v poppy >/dev/null || { echo "missing tool: poppy" >&2; exit 1; }
	@command -v gatesyn >/dev/null || { echo "missing tool: gatesyn" >&2; exit 1; }
	@$(SIM_VERSION_CMD)
	@$(SYNTH_VERSION_CMD)

# -----------------------------------------------------------------------------
# Synthesis of one top: $(call synth_cmd,TOP,FILELIST,OUTDIR,KEPT_MODULES)
# -----------------------------------------------------------------------------
synth_cmd = tools/synth.sh $(1) $(2) $(3) "$(SYNTH_LIBS)" syn/constraints.sdc "$(SYNTH_MACRO_LIST)" "$(4)"
