# make mutants: every deliberate test bug of tests/mutants/mutants.tsv applied to its
# own copy of the tree and run against the test named for it, or proved equivalent
# by its eqy config (tests/mutants/run_mutant.sh); every test named also runs once
# unmutated. Passes when all 30 (15 control, 15 datapath) are killed or proved
# equivalent but for at most two waived ones, and nothing errs.
MUTANT_TABLE := tests/mutants/mutants.tsv
MUTANT_IDS = $(shell awk -F'\t' '!/^\#/ && NF {print $$1}' $(MUTANT_TABLE))
MUTANT_BASES = $(shell awk -F'\t' '!/^\#/ && NF && $$8 !~ /^equivalent/ {print "base:" $$7}' \
  $(MUTANT_TABLE) | sort -u)
MUTANT_COUNT := 30

.PHONY: mutants
mutants:
	@mkdir -p $(BUILD)/mutants
	@start=$$(date +%s); \
	printf '%s\n' $(MUTANT_BASES) $(MUTANT_IDS) | MUTANT_WORK=$(BUILD)/mutants PYTHON=$(PYTHON) \
	  xargs -P $(JOBS) -n 1 bash tests/mutants/run_mutant.sh > $(BUILD)/mutants/results.txt || true; \
	sort -V $(BUILD)/mutants/results.txt | tee $(BUILD)/mutants/results.sorted; \
	echo "mutants: run time $$(( $$(date +%s) - start )) s"
	@r=$(BUILD)/mutants/results.sorted; \
	total=$$(grep -c '^M' $$r || true); \
	killed=$$(grep -cE '^M[^ ]+ killed ' $$r || true); \
	equiv=$$(grep -cE '^M[^ ]+ equivalent:' $$r || true); \
	waived=$$(grep -cE '^M[^ ]+ waived:' $$r || true); \
	survived=$$(grep -cE '^M[^ ]+ survived ' $$r || true); \
	errors=$$(grep -cE '^[^ ]+ error:' $$r || true); \
	control=$$(awk -F'\t' '!/^#/ && $$2 == "control"' $(MUTANT_TABLE) | wc -l); \
	echo "mutants: $$killed killed, $$equiv equivalent, $$survived survived, $$waived waived," \
	  "$$errors errors of $$total ($$control control)"; \
	test "$$total" -eq $(MUTANT_COUNT) && test "$$control" -eq $$(( $(MUTANT_COUNT) / 2 )) \
	  && test "$$survived" -eq 0 && test "$$errors" -eq 0 && test "$$waived" -le 2
