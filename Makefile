# volley-sync: lint, test and elaboration.
# Every test is registered in tests/tests.mk; known issues in tests/known_issues.txt.

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3

RTL_F := rtl/volley_sync.f
RTL_SIM_F := rtl/volley_sync_sim.f
RTL_SRC := $(shell grep -v '^\s*\(//\|$$\)' $(RTL_F))
RTL_SIM_SRC := $(RTL_SRC) $(shell grep -v '^\s*\(//\|-f\|$$\)' $(RTL_SIM_F))
MODEL_SRC := $(wildcard tests/model/vsm_*.c)
MODEL_HDR := tests/model/vsm.h
COMMON_SV := $(sort $(wildcard tests/common/*_pkg.sv))
SV_ALL := $(shell find rtl tests -name '*.sv' | sort)

# Simulation: random initial state, assertions on, no host-specific code.
VERILATOR ?= verilator
VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 \
	-CFLAGS "-O2 -I$(CURDIR)/tests/model" -LDFLAGS "-lm"
# Benches find their case lists through +cases, wherever BUILD is.
RUN_ARGS := +verilator+rand+reset+2 +cases=$(CURDIR)/tests/cases

# slang waivers, each with its reason:
# empty-output-connection: the top level leaves the arm synchronizer's level, the
#   ro_next synchronizer's edge and the detector's state open on purpose (the same
#   waiver as PINCONNECTEMPTY in lint/verilator.vlt).
SLANG_WAIVE := -Wno-empty-output-connection

include tests/tests.mk

.PHONY: all lint test elab pnr clean format $(addprefix test-,$(TESTS))

all: lint test elab

# ------------------------------------------------------------------ lint
lint:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module volley_sync lint/verilator.vlt -f $(RTL_SIM_F)
	slang --top volley_sync -Weverything -Werror --error-limit 0 -f $(RTL_SIM_F) $(SLANG_WAIVE)
	verible-verilog-format --verify --inplace $(SV_ALL) 2>&1 | tee $(BUILD)/lint/format.log
	@echo "lint: passed"

format:
	verible-verilog-format --inplace $(SV_ALL)

# ------------------------------------------------------------------ elab
elab:
	@mkdir -p $(BUILD)/elab
	@test -n "$${PDK_ROOT:-}" || { echo "elab: PDK_ROOT is not set"; exit 1; }
	yosys -q -l $(BUILD)/elab/yosys.log -c lint/elab.tcl
	@echo "elab: passed"

# ------------------------------------------------------------------ pnr
# The stock OpenROAD flow on IHP SG13G2, outside the per-landing CI; results,
# reports and logs in build/pnr/.
NUM_CORES ?= $(JOBS)
pnr:
	@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$${PDK_ROOT:-}" || { echo "pnr: PDK_ROOT is not set"; exit 1; }
	@mkdir -p $(BUILD)/pnr
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/pnr NUM_CORES=$(NUM_CORES)

# ------------------------------------------------------------------ tests
# A bench is one Verilator build in build/<bench>/; a test is one run of a bench
# with its plusargs, leaving build/<test>/<test>.log and .result (PASS or FAIL).
define BENCH_RULE
$(BUILD)/$(1)/V$($(1)_TOP): $$(RTL_SIM_SRC) $$(MODEL_SRC) $$(MODEL_HDR) $$(COMMON_SV) $$($(1)_SRC)
	@mkdir -p $(BUILD)/$(1)
	@echo "build $(1)"
	@$$(VERILATOR) $$(VFLAGS) --Mdir $(BUILD)/$(1) --top-module $($(1)_TOP) \
	  -f $$(RTL_SIM_F) $$(COMMON_SV) $$($(1)_SRC) $$(MODEL_SRC) > $(BUILD)/$(1)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/$(1)/build.log; exit 1; }
endef
$(foreach b,$(BENCHES),$(eval $(call BENCH_RULE,$(b))))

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
$(foreach t,$(SIM_TESTS),$(eval $(call TEST_RULE,$(t))))

# Tests of the model alone (C and Python), same result convention: a program of
# tests/model/ built in build/model/, run in build/<test>/.
$(BUILD)/model/%: tests/model/%.c $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(BUILD)/model
	gcc -O2 -std=c11 -Wall -Wextra -Itests/model -o $@ $< $(MODEL_SRC) -lm

define MODEL_TEST_RULE
test-$(1): $(2)
	@mkdir -p $(BUILD)/$(1)
	@{ timeout 600 $(3) > $(BUILD)/$(1)/$(1).log 2>&1; echo $$$$? > $(BUILD)/$(1)/$(1).rc; } || true
	@if [ "$$$$(cat $(BUILD)/$(1)/$(1).rc)" = 0 ] && grep -q '^TEST PASSED' $(BUILD)/$(1)/$(1).log; \
	  then echo PASS > $(BUILD)/$(1)/$(1).result; else echo FAIL > $(BUILD)/$(1)/$(1).result; fi
	@echo "$(1): $$$$(cat $(BUILD)/$(1)/$(1).result)"
endef
$(eval $(call MODEL_TEST_RULE,model_self,$(BUILD)/model/selftest,$(BUILD)/model/selftest))
$(eval $(call MODEL_TEST_RULE,model_numpy,$(BUILD)/model/dump,\
  $(PYTHON) tests/model/numpy_xcheck.py $(BUILD)/model/dump))
$(eval $(call MODEL_TEST_RULE,model_false_alarm,$(BUILD)/model/false_alarm,\
  $(BUILD)/model/false_alarm tests/cases/model_false_alarm.txt))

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
