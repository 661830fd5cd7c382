# volley-sync: lint, test and elaboration.
# Every test is registered in tests/tests.mk; known issues in tests/known_issues.txt.

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3

# A block is a top module with its own file lists, lint waivers and elaboration
# script; volley_sync is registered here, companion blocks in their tests.mk.
# Synthesis list <blk>_RTL_F; simulation list <blk>_SIM_F (-f of the synthesis
# list plus behavioral models of the macros).
flist = $(shell grep -v '^\s*\(//\|-f\|$$\)' $(1))
BLOCKS := volley_sync
volley_sync_TOP := volley_sync
volley_sync_RTL_F := rtl/volley_sync.f
volley_sync_SIM_F := rtl/volley_sync_sim.f
volley_sync_VLT := lint/verilator.vlt
volley_sync_ELAB := lint/elab.tcl
# slang waivers, each with its reason:
# empty-output-connection: the top level leaves the arm synchronizer's level, the
#   ro_next synchronizer's edge and the detector's state open on purpose (the same
#   waiver as PINCONNECTEMPTY in lint/verilator.vlt).
volley_sync_SLANG_WAIVE := -Wno-empty-output-connection
# The C reference model and the DPI-C packages its benches import.
volley_sync_CSRC := $(wildcard tests/model/vsm_*.c)
volley_sync_CHDR := $(wildcard tests/model/*.h)
volley_sync_CINC := tests/model
volley_sync_COMMON_SV := $(sort $(wildcard tests/common/*_pkg.sv))

RTL_F := $(volley_sync_RTL_F)
RTL_SIM_F := $(volley_sync_SIM_F)
MODEL_SRC := $(volley_sync_CSRC)
MODEL_HDR := $(volley_sync_CHDR)
SV_ALL = $(shell find rtl tests -name '*.sv' | sort)

# Simulation: random initial state, assertions on, no host-specific code; an
# elaboration-time $fatal (a configuration outside its legal range) stops the build.
VERILATOR ?= verilator
# --output-groups 0: the C++ files do not depend on -j, so that a mutant's build in
# its copy (-j 1) recompiles only the files that its fault changes.
VFLAGS_BASE := --binary --timing --assert -j $(JOBS) --output-groups 0 -Wno-fatal -Werror-USERFATAL \
	-Wno-lint -Wno-style --x-initial unique --x-assign unique -O2 -LDFLAGS "-lm"
# The C++ optimization of a bench's build: -O2, or <bench>_COPT for a bench whose
# build costs far more than its runs (-O1 compiled volley_sync's unit benches 1.5 to
# 3 times faster and ran them about 1.3 times slower).
COPT := -O2
# Benches find their case lists through +cases, wherever BUILD is.
RUN_ARGS := +verilator+rand+reset+2 +cases=$(CURDIR)/tests/cases

# Verilator's C++ goes through ccache where it is installed (.ci/run installs it). The
# cache is in the build folder and shared with the trees that make mutants copies into
# it; paths inside a tree are hashed relative to its root, so that a copy hits the
# entries of the tree it came from.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)

# The checks of the test command. Each runs its do-<check> target in a sub-make, then
# prints its wall and CPU time and leaves them in $(BUILD)/times/<check>.txt (.ci/run
# prints the table). Run in one invocation after make test, coverage and mutants take
# make test's runs (coverage data, unmutated results) instead of repeating them.
CHECKS := lint test elab coverage formal mutants
TEST_RAN ?= $(if $(filter test,$(MAKECMDGOALS)),1)

.PHONY: all pnr clean format $(CHECKS) $(addprefix do-,$(CHECKS))

all: lint test elab

coverage mutants: | $(filter test,$(MAKECMDGOALS))
$(CHECKS):
	@mkdir -p $(BUILD)/times
	@start=$$(date +%s); rc=0; \
	$(MAKE) --no-print-directory do-$@ TEST_RAN=$(TEST_RAN) || rc=$$?; \
	wall=$$(( $$(date +%s) - start )); \
	times > $(BUILD)/times/$@.rusage; \
	cpu=$$(awk 'NR == 2 { split($$1, u, "m"); split($$2, s, "m"); \
	  printf "%d", u[1] * 60 + u[2] + s[1] * 60 + s[2] }' $(BUILD)/times/$@.rusage); \
	echo "$@ $$wall $$cpu $$rc" > $(BUILD)/times/$@.txt; \
	echo "time $@: wall $$wall s, CPU $$cpu s$$([ $$rc = 0 ] || echo ", failed")"; \
	exit $$rc

# The rules that block makefiles use (benches, tests, model tests) come first.
# A bench is one Verilator build in build/<bench>/; a test is one run of a bench
# with its plusargs, leaving build/<test>/<test>.log and .result (PASS or FAIL).
# <bench>_BLOCK names its block (default volley_sync); <bench>_FLAGS adds
# Verilator options, <bench>_COPT sets its C++ optimization. A bench of a block
# registered for coverage (COV_BLOCKS, tests/coverage/coverage.mk) is built once,
# with line, branch and user coverage and the block's cover modules: its tests write
# build/<test>/<test>.dat, which make coverage merges, and their time-out grows by
# COV_TIMEOUT_SCALE. A bench with <bench>_NOCOV set stays a plain build (for long
# runs that add no coverage; the report lists their tests as not measured).
bench_block = $(or $($(1)_BLOCK),volley_sync)
bench_sim_src = $(call flist,$($(call bench_block,$(1))_RTL_F)) $(call flist,$($(call bench_block,$(1))_SIM_F))
bench_cov = $(if $($(1)_NOCOV),,$(filter $(call bench_block,$(1)),$(COV_BLOCKS)))
bench_cov_src = $(if $(call bench_cov,$(1)),$($(call bench_block,$(1))_COV_SV))
bench_cov_def = $(if $(call bench_cov,$(1)), -DCOV_TOP=V$($(1)_TOP))
bench_cov_dep = $(if $(call bench_cov,$(1)),$($(call bench_block,$(1))_COV_SV) \
  $($(call bench_block,$(1))_COV_VLT) $(COV_MAIN))
define BENCH_RULE
$(BUILD)/$(1)/V$($(1)_TOP): $$(call bench_sim_src,$(1)) $$($$(call bench_block,$(1))_CSRC) \
  $$($$(call bench_block,$(1))_CHDR) $$($$(call bench_block,$(1))_COMMON_SV) $$($(1)_SRC) \
  $$(call bench_cov_dep,$(1))
	@mkdir -p $(BUILD)/$(1)
	@echo "build $(1)$$(if $$(call bench_cov,$(1)), (with coverage))"
	@$$(VERILATOR) $$(if $$(call bench_cov,$(1)),$$(COV_VFLAGS),$$(VFLAGS_BASE)) $$($(1)_FLAGS) \
	  --Mdir $(BUILD)/$(1) --top-module $($(1)_TOP) \
	  -CFLAGS "$$(or $$($(1)_COPT),$$(COPT)) $$(addprefix -I$(CURDIR)/,$$($$(call bench_block,$(1))_CINC))$$(call bench_cov_def,$(1))" \
	  $$(if $$(call bench_cov,$(1)),$$($$(call bench_block,$(1))_COV_VLT)) \
	  -f $$($$(call bench_block,$(1))_SIM_F) $$($$(call bench_block,$(1))_COMMON_SV) $$($(1)_SRC) \
	  $$(call bench_cov_src,$(1)) $$($$(call bench_block,$(1))_CSRC) \
	  $$(if $$(call bench_cov,$(1)),$(CURDIR)/$$(COV_MAIN)) > $(BUILD)/$(1)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/$(1)/build.log; exit 1; }
endef

test_timeout = $(or $($(1)_TIMEOUT),600)$(if $(call bench_cov,$($(1)_BENCH)), * $(COV_TIMEOUT_SCALE))
test_cov_args = $(if $(call bench_cov,$($(1)_BENCH)),+verilator+coverage+file+$(1).dat)
define TEST_RULE
test-$(1): $(BUILD)/$($(1)_BENCH)/V$($($(1)_BENCH)_TOP)
	@mkdir -p $(BUILD)/$(1)
	@rm -f $(BUILD)/$(1)/$(1).dat
	@cd $(BUILD)/$(1) && { timeout $$$$(( $(call test_timeout,$(1)) )) \
	  ../$($(1)_BENCH)/V$($($(1)_BENCH)_TOP) $(RUN_ARGS) +verilator+seed+$(or $($(1)_SEED),1) \
	  $($(1)_ARGS) $(call test_cov_args,$(1)) \
	  > $(1).log 2>&1; echo $$$$? > $(1).rc; } || true
	@if [ "$$$$(cat $(BUILD)/$(1)/$(1).rc)" = 0 ] && grep -q '^TEST PASSED' $(BUILD)/$(1)/$(1).log; \
	  then echo PASS > $(BUILD)/$(1)/$(1).result; else echo FAIL > $(BUILD)/$(1)/$(1).result; fi
	@echo "$(1): $$$$(cat $(BUILD)/$(1)/$(1).result)"
endef

# Tests of a model alone (C and Python), same result convention, run in
# build/<test>/: $(call MODEL_TEST_RULE,name,prerequisites,command).
define MODEL_TEST_RULE
test-$(1): $(2)
	@mkdir -p $(BUILD)/$(1)
	@{ timeout 600 $(3) > $(BUILD)/$(1)/$(1).log 2>&1; echo $$$$? > $(BUILD)/$(1)/$(1).rc; } || true
	@if [ "$$$$(cat $(BUILD)/$(1)/$(1).rc)" = 0 ] && grep -q '^TEST PASSED' $(BUILD)/$(1)/$(1).log; \
	  then echo PASS > $(BUILD)/$(1)/$(1).result; else echo FAIL > $(BUILD)/$(1)/$(1).result; fi
	@echo "$(1): $$$$(cat $(BUILD)/$(1)/$(1).result)"
endef

include tests/tests.mk
# Companion blocks register themselves, their benches and their tests here.
include $(sort $(wildcard tests/*/tests.mk))

# Sign-off checks of the release: proofs, coverage, planted faults.
include $(wildcard tests/formal/formal.mk tests/coverage/coverage.mk tests/mutants/mutants.mk \
  tests/gl/gl.mk)

$(foreach b,$(BENCHES),$(eval $(call BENCH_RULE,$(b))))
$(foreach t,$(SIM_TESTS),$(eval $(call TEST_RULE,$(t))))
.PHONY: $(addprefix test-,$(TESTS)) $(addprefix lint-,$(BLOCKS)) $(addprefix elab-,$(BLOCKS))

# ------------------------------------------------------------------ lint
do-lint: $(addprefix lint-,$(BLOCKS))
	@mkdir -p $(BUILD)/lint
	verible-verilog-format --verify --inplace $(SV_ALL) 2>&1 | tee $(BUILD)/lint/format.log
	@echo "lint: passed"

$(addprefix lint-,$(BLOCKS)): lint-%:
	$(VERILATOR) --lint-only -Wall --top-module $($*_TOP) $($*_VLT) -f $($*_SIM_F)
	slang --top $($*_TOP) -Weverything -Werror --error-limit 0 -f $($*_SIM_F) $($*_SLANG_WAIVE)

format:
	verible-verilog-format --inplace $(SV_ALL)

# ------------------------------------------------------------------ elab
do-elab: $(addprefix elab-,$(BLOCKS))
	@echo "elab: passed"

$(addprefix elab-,$(BLOCKS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@test -n "$${PDK_ROOT:-}" || { echo "elab: PDK_ROOT is not set"; exit 1; }
	yosys -q -l $(BUILD)/elab/$*.log -c $($*_ELAB)
	@echo "elab $*: passed"

# ------------------------------------------------------------------ pnr
# The stock OpenROAD flow on IHP SG13G2, outside the per-landing CI; results,
# reports and logs in build/pnr/ (volley_sync) and build/pnr-<block>/. Each layout
# ends with its summary (flow/pnr_summary.tcl, run by the flow's own "run" target):
# routing, router DRC, slack at each corner, size; it fails on any violation and on
# any report it cannot read. pnr-summary-<block> reads a finished layout again.
NUM_CORES ?= $(JOBS)
volley_sync_FLOW := flow/config.mk
fft_framer_FLOW := flow/fft_framer/config.mk
agc_loop_FLOW := flow/agc_loop/config.mk
# The requirements' one 80 MHz clock, checked against each block's constraints.
PNR_CLOCK_PERIOD := 12.5
pnr_work = $(CURDIR)/$(BUILD)/$(if $(filter volley_sync,$(1)),pnr,pnr-$(1))
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/$($(1)_FLOW) WORK_HOME=$(call pnr_work,$(1))
# The flow's folders of a block (its nickname is the block's name).
pnr_dir = $(call pnr_work,$(1))/$(2)/ihp-sg13g2/$(1)/base
.PHONY: pnr pnr-tools $(addprefix pnr-,$(BLOCKS)) $(addprefix pnr-summary-,$(BLOCKS))
pnr: pnr-volley_sync

pnr-tools:
	@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$${PDK_ROOT:-}" || { echo "pnr: PDK_ROOT is not set"; exit 1; }

$(addprefix pnr-,$(BLOCKS)): pnr-%: pnr-tools
	@mkdir -p $(call pnr_work,$*)
	$(call pnr_flow,$*) NUM_CORES=$(NUM_CORES)
	@$(MAKE) --no-print-directory pnr-summary-$*

$(addprefix pnr-summary-,$(BLOCKS)): pnr-summary-%: pnr-tools
	@rm -f $(call pnr_dir,$*,reports)/pnr_summary.txt
	@rc=0; PNR_CLOCK_PERIOD=$(PNR_CLOCK_PERIOD) $(call pnr_flow,$*) -s run \
	  RUN_SCRIPT=$(CURDIR)/flow/pnr_summary.tcl RUN_LOG_NAME_STEM=pnr_summary > /dev/null 2>&1 || rc=$$?; \
	if [ -f $(call pnr_dir,$*,reports)/pnr_summary.txt ]; then cat $(call pnr_dir,$*,reports)/pnr_summary.txt; \
	else tail -n 20 $(call pnr_dir,$*,logs)/pnr_summary.log 2>/dev/null || true; rc=1; \
	  echo "pnr summary: FAIL (no summary written; log: $(call pnr_dir,$*,logs)/pnr_summary.log)"; fi; \
	exit $$rc

# ------------------------------------------------------------------ tests
# volley_sync's model programs, built in build/model/.
$(BUILD)/model/%: tests/model/%.c $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(BUILD)/model
	gcc -O2 -std=c11 -Wall -Wextra -Itests/model -o $@ $< $(MODEL_SRC) -lm

# All tests; a failure listed in tests/known_issues.txt is reported, not fatal.
# SLOW_TESTS (registered with the tests, longest first) start first, so that a
# parallel run does not end on one of them.
do-test:
	@rm -f $(foreach t,$(TESTS),$(BUILD)/$(t)/$(t).result $(BUILD)/$(t)/$(t).dat)
	@$(MAKE) --no-print-directory -k -j $(JOBS) \
	  $(addprefix test-,$(foreach t,$(SLOW_TESTS),$(filter $(t),$(TESTS))) $(filter-out $(SLOW_TESTS),$(TESTS))) || true
	@pass=0; fail=0; known=0; \
	for t in $(TESTS); do \
	  r=$$(cat $(BUILD)/$$t/$$t.result 2>/dev/null || echo FAIL); \
	  if [ "$$r" = PASS ]; then pass=$$((pass+1)); \
	  elif grep -qx "$$t" <(sed 's/\s*#.*//' tests/known_issues.txt); then \
	    known=$$((known+1)); echo "known issue: $$t failed (tests/known_issues.txt)"; \
	  else fail=$$((fail+1)); echo "FAILED: $$t (log: $(BUILD)/$$t/$$t.log)"; fi; \
	done; \
	echo "known issues failing: $$known"; \
	echo "test: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

clean:
	rm -rf $(BUILD)
