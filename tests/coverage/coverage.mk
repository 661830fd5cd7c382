# Coverage per block. Every bench of a registered block is built with Verilator line,
# branch and user coverage and the block's cover modules (Makefile, BENCH_RULE), so
# each of its simulation tests writes build/<test>/<test>.dat as it runs. make
# coverage merges the data of the block's tests and reports in $(BUILD)/coverage/<block>/;
# after make test in the same invocation it takes that run's data, else it runs the
# tests itself. A block registers in its tests.mk:
#   COV_BLOCKS += <block>
#   <block>_COV_SV          cover modules bound into its units (instances named u_cov_*)
#   <block>_COV_POINTS      the test plan's cover points, "pattern | cover point"
#   <block>_COV_VLT         exclusions (coverage_off lines, each group after its reason)
#   <block>_COV_MODULES     files of the modules measured (default: <block>_RTL_F's)
#   <block>_COV_LINE_GOAL, <block>_COV_BRANCH_GOAL  per module, in % (default 90)
# The tests of a block are the simulation tests of its benches (<bench>_BLOCK), but
# for those of a bench with <bench>_NOCOV set, which the report lists as not measured.

COV_BLOCKS := volley_sync $(filter-out volley_sync,$(COV_BLOCKS))
volley_sync_COV_SV := $(sort $(wildcard tests/coverage/vs_cov_*.sv))
volley_sync_COV_POINTS := tests/coverage/cover_points.txt
volley_sync_COV_VLT := tests/coverage/exclusions.vlt

COV_OUT := $(BUILD)/coverage
COV_MAIN := tests/coverage/cov_main.cpp
# Coverage slows a run; the time-out of a covered test grows by this factor.
COV_TIMEOUT_SCALE := 4
COV_VFLAGS := $(filter-out --binary,$(VFLAGS_BASE)) --cc --exe --build --timing \
	--coverage-line --coverage-user
cov_tests = $(foreach t,$(SIM_TESTS),$(if $(filter $(1),$(call bench_block,$($(t)_BENCH))),$(if \
  $(call bench_cov,$($(t)_BENCH)),$(t))))
cov_plain_tests = $(foreach t,$(SIM_TESTS),$(if $(filter $(1),$(call bench_block,$($(t)_BENCH))),$(if \
  $(call bench_cov,$($(t)_BENCH)),,$(t))))
COV_TESTS := $(foreach b,$(COV_BLOCKS),$(call cov_tests,$(b)))

.PHONY: $(addprefix coverage-,$(COV_BLOCKS))

# Runs the tests (unless make test just did), then reports every block; a failing
# test is decided by its block's report.
do-coverage:
	@rm -rf $(COV_OUT)
	@mkdir -p $(COV_OUT)
ifeq ($(TEST_RAN),)
	@rm -f $(foreach t,$(COV_TESTS),$(BUILD)/$(t)/$(t).result $(BUILD)/$(t)/$(t).dat)
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix test-,$(COV_TESTS)) || true
else
	@echo "coverage: the data of make test's runs"
endif
	@fail=0; for b in $(COV_BLOCKS); do \
	  $(MAKE) --no-print-directory coverage-$$b || fail=$$((fail + 1)); done; \
	echo "coverage: $$(( $(words $(COV_BLOCKS)) - fail )) blocks passed, $$fail failed"; \
	test $$fail -eq 0

# One block's report from the data its tests left; a missing data file fails in the
# report.
define COV_BLOCK_RULE
coverage-$(1):
	@rm -rf $(COV_OUT)/$(1)
	@mkdir -p $(COV_OUT)/$(1)
	@dats=$$$$(for t in $(call cov_tests,$(1)); do f=$(BUILD)/$$$$t/$$$$t.dat; \
	  [ ! -f $$$$f ] || echo $$$$f; done); \
	  test -n "$$$$dats" || { echo "coverage $(1): no coverage data written"; exit 1; }; \
	  verilator_coverage -write $(COV_OUT)/$(1)/merged.dat $$$$dats > $(COV_OUT)/$(1)/merge.log 2>&1 \
	  && verilator_coverage -write-info $(COV_OUT)/$(1)/merged.info $(COV_OUT)/$(1)/merged.dat \
	  >> $(COV_OUT)/$(1)/merge.log 2>&1 || { cat $(COV_OUT)/$(1)/merge.log; exit 1; }
	@$(PYTHON) tests/coverage/cov_report.py --block $(1) --out $(COV_OUT)/$(1) --runs $(BUILD) \
	  --tests "$(call cov_tests,$(1))" --plain-tests "$(call cov_plain_tests,$(1))" \
	  --known tests/known_issues.txt \
	  --modules "$(or $($(1)_COV_MODULES),$(call flist,$($(1)_RTL_F)))" \
	  --cover-sv "$($(1)_COV_SV)" --points $($(1)_COV_POINTS) --exclusions $($(1)_COV_VLT) \
	  --line-goal $(or $($(1)_COV_LINE_GOAL),90) --branch-goal $(or $($(1)_COV_BRANCH_GOAL),90)
endef
$(foreach b,$(COV_BLOCKS),$(eval $(call COV_BLOCK_RULE,$(b))))
