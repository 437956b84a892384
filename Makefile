# =============================================================================
# Makefile : lint, tests, elaboration, models and mutants
# =============================================================================

include tools/tools.mk
include tools/pnr.mk
include syn/asap7.mk
include pnr/pnr.mk

.DEFAULT_GOAL := all

SHELL  := /bin/bash
PYTHON ?= python3
JOBS   ?= $(shell nproc)
BUILD  := build

export SIM_TEST_CMD
export SIM_BUILD_CMD

# -----------------------------------------------------------------------------
# Shipped builds: top, file list and parameter corners
# -----------------------------------------------------------------------------
BUILDS := \
  hw_ram_1p:rtl/common.f:WIDTH=576,DEPTH=16384 \
  hw_ram_1r1w:rtl/common.f:WIDTH=512,DEPTH=128 \
  hw_secded_enc:rtl/common.f: \
  hw_secded_dec:rtl/common.f: \
  hw_fifo:rtl/common.f:WIDTH=8,DEPTH=4 \
  hw_arb_rr:rtl/common.f:N=64 \
  hw_arb_age:rtl/common.f:N=16 \
  hw_l2_addr_map:rtl/common.f:NUM_BANKS=4 \
  hw_l2_addr_map:rtl/common.f:NUM_BANKS=1 \
  hw_l2_addr_build:rtl/common.f:NUM_BANKS=2 \
  hw_l2_ingress:rtl/ingress.f:NUM_BANKS=4,NUM_PARTITIONS=64,REQ_ENTRIES=128 \
  hw_l2_ingress:rtl/ingress.f:NUM_BANKS=1,NUM_PARTITIONS=8,REQ_ENTRIES=8 \
  hw_l2_ingress:rtl/ingress.f:NUM_BANKS=2,NUM_PARTITIONS=64,REQ_ENTRIES=128,SETS_PER_BANK=64 \
  hw_l2_memport:rtl/memport.f:NUM_BANKS=4,NUM_PARTITIONS=64 \
  hw_l2_memport:rtl/memport.f:NUM_BANKS=1,NUM_PARTITIONS=8,MSHRS_PER_BANK=4,WBB_ENTRIES=4 \
  hw_l2_memport:rtl/memport.f:NUM_BANKS=2,NUM_PARTITIONS=64 \
  hw_l2_ctrl:rtl/ctrl.f:NUM_BANKS=4,NUM_PARTITIONS=64 \
  hw_l2_ctrl:rtl/ctrl.f:NUM_BANKS=1,NUM_WAYS=8,SETS_PER_BANK=4,NUM_PARTITIONS=8,SAMPLED_SETS=16,MSHRS_PER_BANK=4,WBB_ENTRIES=4,REQ_ENTRIES=8 \
  hw_l2_ctrl:rtl/ctrl.f:NUM_BANKS=2,NUM_WAYS=12,NUM_PARTITIONS=48 \
  hw_l2_admit:rtl/admit.f:NUM_BANKS=4,NUM_PARTITIONS=64,REQ_ENTRIES=128 \
  hw_l2_admit:rtl/admit.f:NUM_BANKS=1,SETS_PER_BANK=4,NUM_PARTITIONS=8,MSHRS_PER_BANK=4,REQ_ENTRIES=8 \
  hw_l2_admit:rtl/admit.f:NUM_BANKS=2,SETS_PER_BANK=64,NUM_PARTITIONS=8 \
  hw_l2_admit:rtl/admit.f:SETS_PER_BANK=64,REQ_ENTRIES=32 \
  hw_l2_bank:rtl/bank.f:NUM_BANKS=4,NUM_WAYS=16,NUM_PARTITIONS=64 \
  hw_l2_bank:rtl/bank.f:NUM_BANKS=1,NUM_WAYS=4,SETS_PER_BANK=4,NUM_PARTITIONS=8,MSHRS_PER_BANK=4,WBB_ENTRIES=4,REQ_ENTRIES=8 \
  hw_l2_bank:rtl/bank.f:NUM_BANKS=2,NUM_WAYS=8,SETS_PER_BANK=64,NUM_PARTITIONS=8 \
  hw_l2_miss:rtl/miss.f:NUM_BANKS=4,BANK_INDEX=2 \
  hw_l2_miss:rtl/miss.f:NUM_BANKS=1,NUM_WAYS=4,SETS_PER_BANK=4,NUM_PARTITIONS=8,MSHRS_PER_BANK=4,WBB_ENTRIES=4,REQ_ENTRIES=8 \
  hw_l2_miss:rtl/miss.f:NUM_BANKS=2,BANK_INDEX=1,NUM_WAYS=8,SETS_PER_BANK=64,NUM_PARTITIONS=48,MSHR_TARGETS=2 \
  hw_l2_miss:rtl/miss.f:SETS_PER_BANK=64 \
  hw_l2_miss_share:rtl/miss_share.f:NUM_BANKS=4,NUM_PARTITIONS=64,MSHRS_PER_BANK=16 \
  hw_l2_miss_share:rtl/miss_share.f:NUM_BANKS=1,NUM_PARTITIONS=8,MSHRS_PER_BANK=4 \
  hw_l2_miss_share:rtl/miss_share.f:NUM_BANKS=2,NUM_PARTITIONS=48,MSHRS_PER_BANK=16 \
  hw_l2_alloc:rtl/alloc.f:NUM_WAYS=16,NUM_PARTITIONS=64 \
  hw_l2_alloc:rtl/alloc.f:NUM_WAYS=8,NUM_PARTITIONS=8 \
  hw_l2_alloc:rtl/alloc.f:NUM_WAYS=12,NUM_PARTITIONS=48 \
  hw_l2_alloc:rtl/alloc.f:NUM_WAYS=4,NUM_PARTITIONS=4 \
  hw_l2_umon:rtl/umon.f:NUM_BANKS=4,NUM_WAYS=16,NUM_PARTITIONS=64 \
  hw_l2_umon:rtl/umon.f:NUM_BANKS=1,NUM_WAYS=4,SETS_PER_BANK=4,NUM_PARTITIONS=4 \
  hw_l2_umon:rtl/umon.f:NUM_BANKS=2,NUM_WAYS=12,SETS_PER_BANK=64,NUM_PARTITIONS=48,SAMPLED_SETS=64 \
  hw_l2_top:rtl/top.f: \
  hw_l2_top:rtl/top.f:SETS_PER_BANK=64,SAMPLED_SETS=16 \
  hw_l2_top:rtl/top.f:NUM_BANKS=1,NUM_WAYS=8,NUM_PARTITIONS=8,SETS_PER_BANK=16

# Units whose own tests pass and whose share of the faults runs in CI
MUTANT_UNITS := ingress memport ctrl admit bank miss alloc umon

MODELS := model/hw_l2_msgs.m model/hw_l2_pipe.m

# Tests of the coverage selection, which the coverage runs also count as
# test runs in CI
COVERAGE_TESTS := dv/coverage/tests.txt

.PHONY: all ci ci-checks lint test elab model mutants coverage formal synth pnr clean

all: lint elab test

# -----------------------------------------------------------------------------
# CI: coverage beside the other checks
# -----------------------------------------------------------------------------
# The coverage lane starts first because its top-level builds are the longest
# path. Every check runs to its end, and any failure fails the target.
ci:
	@$(MAKE) --no-print-directory -k -j 2 TEST_SKIP=$(COVERAGE_TESTS) coverage ci-checks
	@echo "ci: every check passes"

ci-checks: lint elab formal test mutants

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang, every build
# -----------------------------------------------------------------------------
lint:
	@mkdir -p $(BUILD)/lint
	@printf '%s\n' $(BUILDS) | xargs -P $(JOBS) -n 1 bash -c ' \
	  IFS=: read -r top list params <<< "$$0"; \
	  gflags=""; for p in $${params//,/ }; do gflags="$$gflags -G$$p"; done; \
	  log=$(BUILD)/lint/$$top$${params//[=,]/_}.log; start=$$SECONDS; \
	  if { verilator --lint-only -Wall --quiet-stats lint/waivers.vlt -Irtl/include \
	         -f $$list --top-module $$top $$gflags && \
	       slang --quiet -Werror -Irtl/include -f $$list --top $$top $$gflags; } > $$log 2>&1; \
	  then echo "lint $$top $$params: clean, $$((SECONDS - start)) s"; \
	  else cat $$log; echo "lint $$top $$params: FAIL"; exit 1; fi'
	@echo "lint: clean"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	$(PYTHON) scripts/run_tests.py --jobs $(JOBS) --logdir $(BUILD)/test $(if $(TEST_SKIP),--skip $(TEST_SKIP))

# -----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@printf '%s\n' $(BUILDS) | xargs -P $(JOBS) -n 1 bash -c ' \
	  IFS=: read -r top list params <<< "$$0"; \
	  gflags=""; for p in $${params//,/ }; do gflags="$$gflags -G $$p"; done; \
	  log=$(BUILD)/elab/$$top$${params//[=,]/_}.log; start=$$SECONDS; \
	  if $(call elab_cmd,$$top,$$list,$$gflags) > $$log 2>&1; \
	  then echo "elab $$top $$params: clean, $$((SECONDS - start)) s"; \
	  else cat $$log; echo "elab $$top $$params: FAIL"; exit 1; fi'
	@echo "elab: clean"

# -----------------------------------------------------------------------------
# Protocol models (outside CI)
# -----------------------------------------------------------------------------
model:
	@mkdir -p $(BUILD)/model
	@set -e; for m in $(MODELS); do \
	  name=$$(basename $$m .m); \
	  echo "model $$name"; \
	  rumur --deadlock-detection stuck --output $(BUILD)/model/$$name.c $$m; \
	  cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  $(BUILD)/model/$$name | tee $(BUILD)/model/$$name.log | tail -n 12; \
	  grep -q "No error found" $(BUILD)/model/$$name.log; \
	done

# -----------------------------------------------------------------------------
# Mutants of the units whose own tests pass
# -----------------------------------------------------------------------------
mutants:
	$(PYTHON) scripts/mutants.py run $(MUTANT_UNITS) --jobs $(JOBS)

# -----------------------------------------------------------------------------
# Line, branch and cover point coverage in Verilator
# -----------------------------------------------------------------------------
# Two models build at a time, each with half the jobs
coverage:
	$(PYTHON) scripts/coverage.py --jobs $(JOBS) --builds 2 --build-jobs $$(( ($(JOBS) + 1) / 2 )) \
	  --selection $(COVERAGE_TESTS) --build $(BUILD)/coverage

# -----------------------------------------------------------------------------
# Formal proofs at the formal build, in parallel
# -----------------------------------------------------------------------------
# The longest tasks are listed first, so the parallel run ends sooner
FORMAL_TASKS := \
  fv_min_entry:bmc \
  fv_min_entry:cover \
  fv_ingress_order:bmc \
  fv_admit_quota:prove \
  fv_admit_quota:pool \
  fv_occupancy:bmc \
  fv_bank_place:bmc \
  fv_bank_window:bmc \
  fv_ingress_table:prove \
  fv_ingress_limits:bmc \
  fv_admit_quota:reserve \
  fv_alloc_masks:prove \
  fv_alloc_masks:cover \
  fv_ingress_order:cover \
  fv_bank_place:cover \
  fv_bank_window:cover \
  fv_admit_quota:cover \
  fv_ingress_table:cover \
  fv_ingress_limits:cover \
  fv_occupancy:cover

formal:
	@mkdir -p $(BUILD)/formal
	@printf '%s\n' $(FORMAL_TASKS) | xargs -P $(JOBS) -n 1 bash -c ' \
	  name=$${0%:*}; task=$${0#*:}; run=$(BUILD)/formal/$$name-$$task; \
	  if sby -f -d $$run dv/formal/$$name.sby $$task > $$run.log 2>&1; \
	  then echo "formal $$name $$task: pass"; \
	  else echo "formal $$name $$task: FAIL, see $$run.log"; exit 1; fi'
	@echo "formal: every proof passes"

# -----------------------------------------------------------------------------
# Synthesis at 425 MHz, ASAP7 slow corner, each unit and the full top (outside CI)
# -----------------------------------------------------------------------------
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/synth
	@set -eo pipefail; : > $(BUILD)/synth/summary.txt; for unit in $(SYNTH_UNITS); do \
	  IFS=: read -r top list <<< "$$unit"; \
	  keep=""; if [ "$$top" = hw_l2_top ]; then keep="$(SYNTH_TOP_KEEP)"; fi; \
	  $(call synth_cmd,$$top,$$list,$(BUILD)/synth,$$keep) | tee -a $(BUILD)/synth/summary.txt; \
	done
	@if grep -q 'slack_ps=-' $(BUILD)/synth/summary.txt; then echo "synth: negative slack"; exit 1; fi
	@if grep -q '^hw_l2_top cells=' $(BUILD)/synth/summary.txt; then \
	  for unit in $$(sed -nE 's/^[[:space:]]*(hw_[a-z0-9_]+)[[:space:]]*(#|[a-z_][a-z0-9_]*[[:space:]]*\().*/\1/p' \
	    rtl/top/hw_l2_top.v | sort -u); do \
	    grep -Eq "^($$unit cells=|  $$unit copies=)" $(BUILD)/synth/summary.txt \
	      || { echo "synth: $$unit has no figures in the summary"; exit 1; }; \
	  done; \
	fi
	@echo "synth: every unit and the full top meet the clock"

# -----------------------------------------------------------------------------
# Layout of each block at both corners, equivalence and gate-level runs
# (outside CI)
# -----------------------------------------------------------------------------
pnr: pnr-tool-check
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) pnr-blocks || true
	@$(MAKE) --no-print-directory pnr-check

clean:
	rm -rf $(BUILD)
