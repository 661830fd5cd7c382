# Coverage of volley_sync: every simulation test of a volley_sync bench, rebuilt with
# Verilator line, branch and user coverage in $(BUILD)/cov/<bench>/ and run in
# $(BUILD)/cov/run/<test>/; merged, reported per module and against the test plan's
# cover points in $(BUILD)/coverage/. Exclusions: tests/coverage/exclusions.vlt.

COV_DIR := $(BUILD)/cov
COV_OUT := $(BUILD)/coverage
# Cover modules bound into the units and the top.
COV_SV := $(sort $(wildcard tests/coverage/vs_cov_*.sv))
COV_VLT := tests/coverage/exclusions.vlt
COV_MAIN := tests/coverage/cov_main.cpp
COV_TESTS := $(foreach t,$(SIM_TESTS),$(if $(filter volley_sync,$(call bench_block,$($(t)_BENCH))),$(t)))
COV_BENCHES := $(sort $(foreach t,$(COV_TESTS),$($(t)_BENCH)))
# Coverage slows a run; the time-out of a test grows by this factor.
COV_TIMEOUT_SCALE := 4
COV_VFLAGS := $(filter-out --binary,$(VFLAGS_BASE)) --cc --exe --build --timing \
	--coverage-line --coverage-user

.PHONY: coverage $(addprefix cov-run-,$(COV_TESTS))

define COV_BENCH_RULE
$(COV_DIR)/$(1)/V$($(1)_TOP): $$(call bench_sim_src,$(1)) $$($$(call bench_block,$(1))_CSRC) \
  $$($$(call bench_block,$(1))_CHDR) $$($$(call bench_block,$(1))_COMMON_SV) $$($(1)_SRC) \
  $(COV_SV) $(COV_VLT) $(COV_MAIN)
	@mkdir -p $(COV_DIR)/$(1)
	@echo "coverage build $(1)"
	@$$(VERILATOR) $$(COV_VFLAGS) $$($(1)_FLAGS) --Mdir $(COV_DIR)/$(1) --top-module $($(1)_TOP) \
	  -CFLAGS "-O2 $$(addprefix -I$(CURDIR)/,$$($$(call bench_block,$(1))_CINC)) -DCOV_TOP=V$($(1)_TOP)" \
	  $(COV_VLT) -f $$($$(call bench_block,$(1))_SIM_F) $$($$(call bench_block,$(1))_COMMON_SV) \
	  $$($(1)_SRC) $(COV_SV) $$($$(call bench_block,$(1))_CSRC) $(CURDIR)/$(COV_MAIN) \
	  > $(COV_DIR)/$(1)/build.log 2>&1 || { tail -40 $(COV_DIR)/$(1)/build.log; exit 1; }
endef

define COV_TEST_RULE
cov-run-$(1): $(COV_DIR)/$($(1)_BENCH)/V$($($(1)_BENCH)_TOP)
	@rm -rf $(COV_DIR)/run/$(1)
	@mkdir -p $(COV_DIR)/run/$(1)
	@cd $(COV_DIR)/run/$(1) && { timeout $$$$(( $(or $($(1)_TIMEOUT),600) * $(COV_TIMEOUT_SCALE) )) \
	  ../../$($(1)_BENCH)/V$($($(1)_BENCH)_TOP) $(RUN_ARGS) +verilator+seed+$(or $($(1)_SEED),1) \
	  $($(1)_ARGS) +verilator+coverage+file+$(1).dat > $(1).log 2>&1; echo $$$$? > $(1).rc; } || true
	@if [ "$$$$(cat $(COV_DIR)/run/$(1)/$(1).rc)" = 0 ] && grep -q '^TEST PASSED' $(COV_DIR)/run/$(1)/$(1).log; \
	  then echo PASS > $(COV_DIR)/run/$(1)/$(1).result; else echo FAIL > $(COV_DIR)/run/$(1)/$(1).result; fi
	@echo "coverage run $(1): $$$$(cat $(COV_DIR)/run/$(1)/$(1).result)"
endef

$(foreach b,$(COV_BENCHES),$(eval $(call COV_BENCH_RULE,$(b))))
$(foreach t,$(COV_TESTS),$(eval $(call COV_TEST_RULE,$(t))))

# Runs every test (a failure is decided by the report), merges the data of every run
# that wrote it and reports; a missing data file fails in the report.
coverage:
	@rm -rf $(COV_OUT)
	@mkdir -p $(COV_OUT)
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix cov-run-,$(COV_TESTS)) || true
	@dats=$$(for t in $(COV_TESTS); do f=$(COV_DIR)/run/$$t/$$t.dat; [ -f $$f ] && echo $$f; done); \
	  test -n "$$dats" || { echo "coverage: no coverage data written"; exit 1; }; \
	  verilator_coverage -write $(COV_OUT)/merged.dat $$dats > $(COV_OUT)/merge.log 2>&1 \
	  && verilator_coverage -write-info $(COV_OUT)/merged.info $(COV_OUT)/merged.dat \
	  >> $(COV_OUT)/merge.log 2>&1 || { cat $(COV_OUT)/merge.log; exit 1; }
	@$(PYTHON) tests/coverage/cov_report.py --out $(COV_OUT) --runs $(COV_DIR)/run \
	  --tests "$(COV_TESTS)" --known tests/known_issues.txt --rtl-list $(volley_sync_RTL_F) \
	  --points tests/coverage/cover_points.txt --exclusions $(COV_VLT)
