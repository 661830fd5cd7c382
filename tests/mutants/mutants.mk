# make mutants: the deliberate test bugs of every registered block's table, each
# applied to its own copy of the tree and run against the test named for it, or proved
# equivalent by its eqy config (tests/mutants/run_mutant.sh). Every test named also
# runs once unmutated: a kill counts only while that passes (after make test in the
# same invocation, make test's result of that test is the unmutated run). A block
# passes when all its rows (MUTANT_COUNT, half of them control) are killed or proved
# equivalent but for at most two waived ones, and nothing errs. A block registers in
# its tests.mk:
#   MUTANT_BLOCKS += <block>
#   <block>_MUTANTS := <its table>   (the columns of tests/mutants/mutants.tsv)
MUTANT_BLOCKS := volley_sync $(filter-out volley_sync,$(MUTANT_BLOCKS))
volley_sync_MUTANTS := tests/mutants/mutants.tsv
MUTANT_COUNT := 30
MUTANT_OUT := $(BUILD)/mutants
mutant_ids = $(shell awk -F'\t' '!/^\#/ && NF {print $$1}' $($(1)_MUTANTS))
mutant_bases = $(shell awk -F'\t' '!/^\#/ && NF && $$8 !~ /^equivalent/ {print "base:" $$7}' \
  $($(1)_MUTANTS) | sort -u)
# One job a line: block, table, id.
mutant_jobs = $(foreach b,$(MUTANT_BLOCKS),$(foreach i,$(call mutant_bases,$(b)),$(b) $($(b)_MUTANTS) $(i))) \
  $(foreach b,$(MUTANT_BLOCKS),$(foreach i,$(call mutant_ids,$(b)),$(b) $($(b)_MUTANTS) $(i)))

do-mutants:
	@rm -rf $(MUTANT_OUT)/results.txt $(addprefix $(MUTANT_OUT)/,$(MUTANT_BLOCKS))
	@mkdir -p $(MUTANT_OUT)
	@start=$$(date +%s); \
	printf '%s %s %s\n' $(call mutant_jobs) | MUTANT_WORK=$(MUTANT_OUT) PYTHON=$(PYTHON) \
	  MUTANT_BASE_RESULTS=$(if $(TEST_RAN),$(abspath $(BUILD))) \
	  xargs -P $(JOBS) -L 1 bash tests/mutants/run_mutant.sh > $(MUTANT_OUT)/results.txt || true; \
	fail=0; \
	summary() { b=$$1 table=$$2 count=$$3; \
	  mkdir -p $(MUTANT_OUT)/$$b; r=$(MUTANT_OUT)/$$b/results.sorted; \
	  { grep "^$$b " $(MUTANT_OUT)/results.txt || true; } | cut -d' ' -f2- | sort -V | tee $$r; \
	  total=$$(grep -c '^M' $$r || true); \
	  killed=$$(grep -cE '^M[^ ]+ killed ' $$r || true); \
	  equiv=$$(grep -cE '^M[^ ]+ equivalent:' $$r || true); \
	  waived=$$(grep -cE '^M[^ ]+ waived:' $$r || true); \
	  survived=$$(grep -cE '^M[^ ]+ survived ' $$r || true); \
	  errors=$$(grep -cE '^[^ ]+ error:' $$r || true); \
	  control=$$(awk -F'\t' '!/^#/ && $$2 == "control"' $$table | wc -l); \
	  echo "mutants $$b: $$killed killed, $$equiv equivalent, $$survived survived, $$waived waived," \
	    "$$errors errors of $$total ($$control control)"; \
	  test "$$total" -eq "$$count" && test "$$control" -eq $$(( count / 2 )) \
	    && test "$$survived" -eq 0 && test "$$errors" -eq 0 && test "$$waived" -le 2 \
	    || fail=$$((fail + 1)); }; \
	$(foreach b,$(MUTANT_BLOCKS),summary $(b) $($(b)_MUTANTS) $(or $($(b)_MUTANT_COUNT),$(MUTANT_COUNT));) \
	echo "mutants: run time $$(( $$(date +%s) - start )) s"; \
	echo "mutants: $$(( $(words $(MUTANT_BLOCKS)) - fail )) blocks passed, $$fail failed"; \
	test $$fail -eq 0
