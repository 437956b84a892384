# =============================================================================
# pnr.mk : layout, sign-off and equivalence of each block
# =============================================================================

# The rules below are expanded as this file is read, before the Makefile
# sets BUILD.
BUILD    ?= build
PNR_OUT   = $(BUILD)/pnr
# Each layout runs on PNR_CORES cores, and make pnr runs PNR_JOBS of them
# side by side, the top-level netlist runs among them. A layout peaks below
# 5 GiB and the top-level netlist's simulation near 12 GiB.
PNR_CORES ?= 2
PNR_JOBS  ?= 3

# -----------------------------------------------------------------------------
# Blocks: name, top, file list and parameters of the build
# -----------------------------------------------------------------------------
# Every unit, the share hold included, is laid out on its own at the layout
# build of the specification (SETS_PER_BANK 64, SAMPLED_SETS 16), the bank
# and miss handling as one bank with their RAM macros. Two are reduced.
# Ingress takes 64 request-table entries (51,000 cells): at 128 (95,000)
# its 17 register files, packed with their pin edges against each other,
# left the router over a thousand violations in each floorplan tried.
# Admission takes 32 request-table entries (171,000 cells), because at the
# default 128 it synthesizes to 530,000. The quotas, pool and weights of all
# 64 partitions are laid out over all four banks, beside a pick over two
# groups of 16 entries and the stage that combines them.
PNR_BLOCKS := \
  alloc:hw_l2_alloc:rtl/alloc.f: \
  ctrl:hw_l2_ctrl:rtl/ctrl.f:SETS_PER_BANK=64,SAMPLED_SETS=16 \
  umon:hw_l2_umon:rtl/umon.f:SETS_PER_BANK=64,SAMPLED_SETS=16 \
  memport:hw_l2_memport:rtl/memport.f: \
  ingress:hw_l2_ingress:rtl/ingress.f:SETS_PER_BANK=64,REQ_ENTRIES=64 \
  bank:hw_l2_bank:rtl/bank.f:SETS_PER_BANK=64 \
  miss:hw_l2_miss:rtl/miss.f:SETS_PER_BANK=64 \
  share:hw_l2_miss_share:rtl/miss_share.f: \
  admit:hw_l2_admit:rtl/admit.f:SETS_PER_BANK=64,REQ_ENTRIES=32

# The top-level netlist runs first, because its simulation takes longest.
PNR_NAMES := top $(foreach block,$(PNR_BLOCKS),$(word 1,$(subst :, ,$(block))))

# -----------------------------------------------------------------------------
# Gate-level runs
# -----------------------------------------------------------------------------
# The testbench sets parameters that a netlist no longer has, so the copy
# under test declares them, unused, at the build's values.
PNR_GATE_BLOCK  := alloc
PNR_GATE_HEADER := parameter integer NUM_WAYS = 16, parameter integer NUM_PARTITIONS = 64
PNR_GATE_TEST   := dv/tb/alloc/tb_alloc.sv
PNR_GATE_TOP    := tb_alloc
PNR_GATE_ARGS   := +epochs=60
PNR_GATE_RESET  := pnr/gate/tb_alloc_reset.sv

ASAP7_CELL_MODELS = $(wildcard $(ASAP7_PLATFORM_DIR)/verilog/stdcell/*RVT*.v) \
                    $(ASAP7_PLATFORM_DIR)/verilog/stdcell/empty.v

# -----------------------------------------------------------------------------
# One block: synthesis, layout, sign-off and equivalence
# -----------------------------------------------------------------------------
# $(call pnr_flow,NAME,TOP,TARGETS): the stock flow on the block's folder,
# one step at a time, since its steps share files (-j1 leaves the job
# slots of make pnr)
pnr_flow = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/pnr/config.mk PNR_HOME=$(CURDIR)/pnr \
  PNR_BLOCK=$(1) PNR_TOP=$(2) \
  PNR_NETLIST=$(CURDIR)/$(PNR_OUT)/$(1)/synth/$(2).v \
  WORK_HOME=$(CURDIR)/$(PNR_OUT)/$(1)/flow NUM_CORES=$(PNR_CORES) \
  $(PNR_FLOW_ARGS) $(3)

pnr_field = $(word $(1),$(subst :, ,$(2)))
pnr_list  = $(subst $(comma),$(space),$(1))

comma := ,
space := $(empty) $(empty)

define pnr_block
$(PNR_OUT)/$(1)/summary.txt:
	@rm -rf $(PNR_OUT)/$(1) && mkdir -p $(PNR_OUT)/$(1)
	@echo "pnr $(1): synthesis"
	@$(call synth_netlist_cmd,$(2),$(3),$(PNR_OUT)/$(1)/synth,$(call pnr_list,$(4)),$(PNR_OUT)/$(1)/stages) \
	  > $(PNR_OUT)/$(1)/synth.txt || echo "synthesis failed" > $(PNR_OUT)/$(1)/failed
	@echo "pnr $(1): layout"
	@test -e $(PNR_OUT)/$(1)/failed || $(call pnr_flow,$(1),$(2)) > $(PNR_OUT)/$(1)/flow.log 2>&1 \
	  || echo "layout failed" > $(PNR_OUT)/$(1)/failed
	@test -e $(PNR_OUT)/$(1)/failed || $(call pnr_flow,$(1),$(2),run RUN_SCRIPT=$(CURDIR)/pnr/signoff.tcl) \
	  > $(PNR_OUT)/$(1)/signoff.log 2>&1 || echo "sign-off failed" > $(PNR_OUT)/$(1)/failed
	@echo "pnr $(1): equivalence"
	@test -e $(PNR_OUT)/$(1)/failed || $(call equiv_cmd,$(2),$(PNR_OUT)/$(1)/equiv,$(PNR_OUT)/$(1)/flow/results/asap7/$(1)/base/6_final.v,$(PNR_OUT)/$(1)/stages,$(SYNTH_MACRO_LIST) $(3),$(call pnr_list,$(4))) \
	  > $(PNR_OUT)/$(1)/equiv.txt 2>&1 || true
	@pnr/summary.sh $(1) "$(or $(4),layout build)" $(PNR_OUT)/$(1) > $$@
	@cat $$@
endef

$(foreach block,$(PNR_BLOCKS),$(eval $(call pnr_block,$(call pnr_field,1,$(block)),$(call pnr_field,2,$(block)),$(call pnr_field,3,$(block)),$(call pnr_field,4,$(block)))))

# -----------------------------------------------------------------------------
# Gate-level runs of one block
# -----------------------------------------------------------------------------
# Both netlists, synthesized and routed, run the unit test and the start
# from X.
PNR_GATE_TOP_MODULE = $(call pnr_field,2,$(filter $(PNR_GATE_BLOCK):%,$(PNR_BLOCKS)))

# $(call pnr_gate_run,KIND,NETLIST)
define pnr_gate_run
	@sed -E '0,/^module $(PNR_GATE_TOP_MODULE) ?\(/s//module $(PNR_GATE_TOP_MODULE) #($(PNR_GATE_HEADER)) (/' \
	  $(2) > $(PNR_OUT)/gate/$(1).v
	@printf '%s\n' +incdir+rtl/include $(ASAP7_CELL_MODELS) $(PNR_OUT)/gate/$(1).v $(PNR_GATE_TEST) \
	  > $(PNR_OUT)/gate/$(1)_test.f
	@printf '%s\n' +incdir+rtl/include $(ASAP7_CELL_MODELS) $(PNR_OUT)/gate/$(1).v $(PNR_GATE_RESET) \
	  > $(PNR_OUT)/gate/$(1)_reset.f
	@if $(call gate_test_cmd,$(PNR_OUT)/gate/$(1)_test.f,$(PNR_GATE_TOP),$(PNR_GATE_TOP_MODULE),1,$(PNR_GATE_ARGS)) \
	  > $(PNR_OUT)/gate/$(1)_test.log 2>&1 \
	  && grep -Eq '^[1-9][0-9]* passed, 0 failed$$$$' $(PNR_OUT)/gate/$(1)_test.log; \
	  then result=pass; else result=FAIL; fi; \
	  echo "gate     $(PNR_GATE_BLOCK) $(1) netlist, $(PNR_GATE_TOP) seed 1: $$$$result" >> $$@
	@if $(call gate_reset_cmd,$(PNR_OUT)/gate/$(1)_reset.f,$(basename $(notdir $(PNR_GATE_RESET)))) \
	  > $(PNR_OUT)/gate/$(1)_reset.log 2>&1 && grep -q '^PASS' $(PNR_OUT)/gate/$(1)_reset.log; \
	  then result=pass; else result=FAIL; fi; \
	  echo "gate     $(PNR_GATE_BLOCK) $(1) netlist, start from X: $$$$result" >> $$@
endef

define pnr_gate
$(PNR_OUT)/gate/summary.txt: $(PNR_OUT)/$(PNR_GATE_BLOCK)/summary.txt
	@rm -rf $(PNR_OUT)/gate && mkdir -p $(PNR_OUT)/gate
	@echo "pnr gate-level runs"
$(call pnr_gate_run,synthesized,$(PNR_OUT)/$(PNR_GATE_BLOCK)/synth/$(PNR_GATE_TOP_MODULE).v)
$(call pnr_gate_run,routed,$(PNR_OUT)/$(PNR_GATE_BLOCK)/flow/results/asap7/$(PNR_GATE_BLOCK)/base/6_final.v)
	@cat $$@
endef

$(eval $(pnr_gate))

# -----------------------------------------------------------------------------
# Top-level netlist runs
# -----------------------------------------------------------------------------
# The full top is synthesized flat with the RAM macros, then runs one
# top-level test from a random two-state start and a start from X. The macro
# cells run on the RAM wrappers' behavioral models (pnr/gate/macro_models.f).
# The layout build takes about 13 minutes to synthesize and 35 to run the
# test, so GATE_BUILD can name the smallest shipped top build instead
# (NUM_BANKS=1,NUM_WAYS=8,NUM_PARTITIONS=8,SETS_PER_BANK=16).
GATE_OUT      = $(PNR_OUT)/top
GATE_BUILD   ?= SETS_PER_BANK=64,SAMPLED_SETS=16
GATE_TEST    ?= top_smoke
GATE_SEED    ?= 1
GATE_TIMEOUT ?= 3600
GATE_RESYNTH ?= 1

# The testbench sets parameters that the netlist no longer has, so the copy
# under test declares them, unused.
GATE_HEADER := parameter integer NUM_BANKS = 0, parameter integer NUM_WAYS = 0, \
  parameter integer SETS_PER_BANK = 0, parameter integer NUM_PARTITIONS = 0, \
  parameter integer SAMPLED_SETS = 0, parameter integer MSHRS_PER_BANK = 0, \
  parameter integer MSHR_TARGETS = 0, parameter integer WBB_ENTRIES = 0, \
  parameter integer REQ_ENTRIES = 0, parameter integer ADDR_WIDTH = 0, \
  parameter integer EPOCH_CYCLES = 0

# The testbench defaults differ from the RTL's for these, so the netlist's
# values are passed wherever the build leaves them at default.
GATE_RTL_DEFAULTS := SETS_PER_BANK=1024 SAMPLED_SETS=32 EPOCH_CYCLES=1048576

gate_name      = $(word 1,$(subst =, ,$(1)))
GATE_SETTINGS  = $(call pnr_list,$(GATE_BUILD)) \
                 $(foreach setting,$(GATE_RTL_DEFAULTS),$(if $(filter $(call gate_name,$(setting))=%,$(call pnr_list,$(GATE_BUILD))),,$(setting)))
GATE_PARAMS     = $(foreach setting,$(GATE_SETTINGS),-G$(setting))
GATE_TEST_ARGS  = +test=$(GATE_TEST) $(GATE_PARAMS)
GATE_RESET_ARGS = $(filter -GNUM_PARTITIONS=% -GADDR_WIDTH=%,$(GATE_PARAMS))

# Bound checkers and the RTL file list stay out, since a flat netlist has
# none of the modules they bind to.
GATE_TB_FILTER := -e '^-f rtl/' -e '^dv/sva/' -e 'tb_top_bind\.sv'

# $(call gate_top_run,NAME,COMMAND,LOG,PATTERN): one run, judged by its exit
# code and closing line, and failed when it exceeds GATE_TIMEOUT seconds
define gate_top_run
	@start=$$$$(date +%s); note=""; \
	  timeout $(GATE_TIMEOUT) $(2) > $(3) 2>&1; status=$$$$?; \
	  if [ $$$$status = 0 ] && grep -Eq '$(4)' $(3); then result=pass; else result=FAIL; fi; \
	  if [ $$$$status = 124 ]; then note=", time-out"; fi; \
	  echo "gate     top $(1): $$$$result$$$$note, $$$$(( $$$$(date +%s) - start )) s" >> $$@
endef

define gate_top
$(GATE_OUT)/summary.txt:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@if [ "$(GATE_RESYNTH)" = 1 ]; then rm -rf $(GATE_OUT); fi
	@mkdir -p $(GATE_OUT)/sim && rm -f $$@ $(GATE_OUT)/sim/*
	@if [ "$(GATE_RESYNTH)" = 1 ]; then \
	  echo "gate: synthesis of hw_l2_top ($(GATE_BUILD))"; start=$$$$(date +%s); \
	  if $(call synth_netlist_cmd,hw_l2_top,rtl/top.f,$(GATE_OUT)/synth,$(call pnr_list,$(GATE_BUILD)),) \
	    > $(GATE_OUT)/synth.txt 2>&1 && grep -q '^hw_l2_top cells=[0-9]' $(GATE_OUT)/synth.txt; \
	  then result=pass; else result=FAIL; fi; \
	  echo "gate     top synthesis, $(GATE_BUILD): $$$$result, $$$$(( $$$$(date +%s) - start )) s," \
	    "$$$$(grep -o '^hw_l2_top cells=[0-9]* registers=[0-9]* macros=[0-9]*' $(GATE_OUT)/synth.txt)" \
	    > $(GATE_OUT)/synth_summary.txt; \
	fi
	@cat $(GATE_OUT)/synth_summary.txt > $$@ 2> /dev/null || echo "gate     top synthesis: FAIL, no summary" > $$@
	@sed -E '0,/^module hw_l2_top ?\(/s//module hw_l2_top #($(GATE_HEADER)) (/' \
	  $(GATE_OUT)/synth/hw_l2_top.v > $(GATE_OUT)/sim/hw_l2_top.v \
	  || echo "gate     top netlist: FAIL, $(GATE_OUT)/synth/hw_l2_top.v is missing" >> $$@
	@{ echo +define+HW_L2_NETLIST; printf '%s\n' $(ASAP7_CELL_MODELS); \
	  echo "-f pnr/gate/macro_models.f"; echo $(GATE_OUT)/sim/hw_l2_top.v; \
	  grep -v $(GATE_TB_FILTER) dv/tb/top/tb_top.f; } > $(GATE_OUT)/sim/test.f
	@{ echo +incdir+rtl/include; printf '%s\n' $(ASAP7_CELL_MODELS); \
	  echo "-f pnr/gate/macro_models.f"; echo $(GATE_OUT)/sim/hw_l2_top.v; \
	  echo pnr/gate/tb_top_reset.sv; } > $(GATE_OUT)/sim/reset.f
	@echo "gate: $(GATE_TEST) on the netlist"
$(call gate_top_run,netlist $(GATE_TEST) seed $(GATE_SEED),$(call gate_test_cmd,$(GATE_OUT)/sim/test.f,tb_top,hw_l2_top,$(GATE_SEED),$(GATE_TEST_ARGS)),$(GATE_OUT)/sim/test.log,^[1-9][0-9]* passed$(comma) 0 failed$$$$)
	@echo "gate: netlist from X"
$(call gate_top_run,netlist start from X,$(call gate_reset_cmd,$(GATE_OUT)/sim/reset.f,tb_top_reset,$(GATE_RESET_ARGS)),$(GATE_OUT)/sim/reset.log,^PASS)
	@cat $$@
endef

$(eval $(gate_top))

.PHONY: gate
gate: pnr-tool-check
	@$(MAKE) --no-print-directory $(GATE_OUT)/summary.txt || true
	@test -s $(GATE_OUT)/summary.txt || { echo "gate: no summary"; exit 1; }
	@test $$(grep -c ': pass' $(GATE_OUT)/summary.txt) = 3 || { echo "gate: failed"; exit 1; }
	@echo "gate: the top netlist passes its test and leaves reset known"

# -----------------------------------------------------------------------------
# Every block, then the check
# -----------------------------------------------------------------------------
# PNR_NAMES on the command line picks blocks, and top picks the top-level
# netlist runs. The allocation engine's gate-level runs follow its block.
PNR_SUMMARIES = $(foreach name,$(PNR_NAMES),$(PNR_OUT)/$(name)/summary.txt) \
                $(if $(filter $(PNR_GATE_BLOCK),$(PNR_NAMES)),$(PNR_OUT)/gate/summary.txt)

.PHONY: pnr-blocks pnr-check $(PNR_SUMMARIES)

pnr-blocks: $(PNR_SUMMARIES)

# Tops of the blocks laid out in this run
PNR_LAID_TOPS = $(foreach block,$(PNR_BLOCKS),$(if $(filter $(call pnr_field,1,$(block)),$(PNR_NAMES)),$(call pnr_field,2,$(block))))

# Every unit that hw_l2_top instantiates must be a block of the run, and
# every summary must be complete, since a run cut short can leave no FAIL.
pnr-check:
	@cat $(PNR_SUMMARIES) > $(PNR_OUT)/summary.txt 2> /dev/null || true
	@echo "pnr summary ($(PNR_OUT)/summary.txt):"
	@cat $(PNR_OUT)/summary.txt
	@for file in $(PNR_SUMMARIES); do \
	  test -s $$file || { echo "pnr: $$file is missing"; exit 1; }; \
	done
	@if grep -q 'FAIL' $(PNR_OUT)/summary.txt; then echo "pnr: failed"; exit 1; fi
	@for name in $(filter-out top,$(PNR_NAMES)); do \
	  grep -q ' result=pass$$' $(PNR_OUT)/$$name/summary.txt || { echo "pnr: $$name has no passing result"; exit 1; }; \
	done
	@$(if $(filter $(PNR_GATE_BLOCK),$(PNR_NAMES)),test $$(grep -c ': pass$$' $(PNR_OUT)/gate/summary.txt) = 4 \
	  || { echo "pnr: the gate-level runs of $(PNR_GATE_BLOCK) are incomplete"; exit 1; })
	@$(if $(filter top,$(PNR_NAMES)),test $$(grep -c ': pass$(comma)' $(GATE_OUT)/summary.txt) = 3 \
	  || { echo "pnr: the top-level netlist runs are incomplete"; exit 1; })
	@test -n "$(filter top,$(PNR_NAMES))" || { echo "pnr: the top-level netlist runs were not made"; exit 1; }
	@for unit in $$(sed -nE 's/^[[:space:]]*(hw_[a-z0-9_]+)[[:space:]]*(#|[a-z_][a-z0-9_]*[[:space:]]*\().*/\1/p' \
	  rtl/top/hw_l2_top.v | sort -u); do \
	  case " $(PNR_LAID_TOPS) " in *" $$unit "*) ;; *) echo "pnr: no block of this run lays out $$unit"; exit 1;; esac; \
	done
	@echo "pnr: every block routed, clean and equal to its RTL"
