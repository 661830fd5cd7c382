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

# Simulation: random initial state, assertions on, no host-specific code.
VERILATOR ?= verilator
VFLAGS_BASE := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 -LDFLAGS "-lm"
# Benches find their case lists through +cases, wherever BUILD is.
RUN_ARGS := +verilator+rand+reset+2 +cases=$(CURDIR)/tests/cases

.PHONY: all lint test elab pnr clean format

all: lint test elab

# The rules that block makefiles use (benches, tests, model tests) come first.
# A bench is one Verilator build in build/<bench>/; a test is one run of a bench
# with its plusargs, leaving build/<test>/<test>.log and .result (PASS or FAIL).
# <bench>_BLOCK names its block (default volley_sync); <bench>_FLAGS adds
# Verilator options.
bench_block = $(or $($(1)_BLOCK),volley_sync)
bench_sim_src = $(call flist,$($(call bench_block,$(1))_RTL_F)) $(call flist,$($(call bench_block,$(1))_SIM_F))
define BENCH_RULE
$(BUILD)/$(1)/V$($(1)_TOP): $$(call bench_sim_src,$(1)) $$($$(call bench_block,$(1))_CSRC) \
  $$($$(call bench_block,$(1))_CHDR) $$($$(call bench_block,$(1))_COMMON_SV) $$($(1)_SRC)
	@mkdir -p $(BUILD)/$(1)
	@echo "build $(1)"
	@$$(VERILATOR) $$(VFLAGS_BASE) $$($(1)_FLAGS) --Mdir $(BUILD)/$(1) --top-module $($(1)_TOP) \
	  -CFLAGS "-O2 $$(addprefix -I$(CURDIR)/,$$($$(call bench_block,$(1))_CINC))" \
	  -f $$($$(call bench_block,$(1))_SIM_F) $$($$(call bench_block,$(1))_COMMON_SV) $$($(1)_SRC) \
	  $$($$(call bench_block,$(1))_CSRC) > $(BUILD)/$(1)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/$(1)/build.log; exit 1; }
endef

define TEST_RULE
test-$(1): $(BUILD)/$($(1)_BENCH)/V$($($(1)_BENCH)_TOP)
	@mkdir -p $(BUILD)/$(1)
	@cd $(BUILD)/$(1) && { timeout $(or $($(1)_TIMEOUT),600) \
	  ../$($(1)_BENCH)/V$($($(1)_BENCH)_TOP) $(RUN_ARGS) +verilator+seed+$(or $($(1)_SEED),1) \
	  $($(1)_ARGS) > $(1).log 2>&1; echo $$$$? > $(1).rc; } || true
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
lint: $(addprefix lint-,$(BLOCKS))
	@mkdir -p $(BUILD)/lint
	verible-verilog-format --verify --inplace $(SV_ALL) 2>&1 | tee $(BUILD)/lint/format.log
	@echo "lint: passed"

$(addprefix lint-,$(BLOCKS)): lint-%:
	$(VERILATOR) --lint-only -Wall --top-module $($*_TOP) $($*_VLT) -f $($*_SIM_F)
	slang --top $($*_TOP) -Weverything -Werror --error-limit 0 -f $($*_SIM_F) $($*_SLANG_WAIVE)

format:
	verible-verilog-format --inplace $(SV_ALL)

# ------------------------------------------------------------------ elab
elab: $(addprefix elab-,$(BLOCKS))
	@echo "elab: passed"

$(addprefix elab-,$(BLOCKS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@test -n "$${PDK_ROOT:-}" || { echo "elab: PDK_ROOT is not set"; exit 1; }
	yosys -q -l $(BUILD)/elab/$*.log -c $($*_ELAB)
	@echo "elab $*: passed"

# ------------------------------------------------------------------ pnr
# The stock OpenROAD flow on IHP SG13G2, outside the per-landing CI; results,
# reports and logs in build/pnr/ (volley_sync) and build/pnr-<block>/.
NUM_CORES ?= $(JOBS)
volley_sync_FLOW := flow/config.mk
fft_framer_FLOW := flow/fft_framer/config.mk
agc_loop_FLOW := flow/agc_loop/config.mk
.PHONY: $(addprefix pnr-,$(BLOCKS))
pnr: pnr-volley_sync

$(addprefix pnr-,$(BLOCKS)): pnr-%:
	@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$${PDK_ROOT:-}" || { echo "pnr: PDK_ROOT is not set"; exit 1; }
	@mkdir -p $(BUILD)/$(if $(filter volley_sync,$*),pnr,pnr-$*)
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$($*_FLOW) \
	  WORK_HOME=$(CURDIR)/$(BUILD)/$(if $(filter volley_sync,$*),pnr,pnr-$*) NUM_CORES=$(NUM_CORES)

# ------------------------------------------------------------------ tests
# volley_sync's model programs, built in build/model/.
$(BUILD)/model/%: tests/model/%.c $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(BUILD)/model
	gcc -O2 -std=c11 -Wall -Wextra -Itests/model -o $@ $< $(MODEL_SRC) -lm

# All tests; a failure listed in tests/known_issues.txt is reported, not fatal.
test:
	@rm -f $(foreach t,$(TESTS),$(BUILD)/$(t)/$(t).result)
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix test-,$(TESTS)) || true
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
