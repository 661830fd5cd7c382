# make formal: the SymbiYosys proofs of every block, each in $(BUILD)/formal/<name>/,
# printing one line (name, engine, result, time); then one summary line per block and
# the last line "formal: N proved, N failed; bounded checks passed: N".
# A proof that fails, is undecided, times out or crashes fails the target.
# A block registers its proofs in its tests.mk:
#   FORMAL_PROOFS += <name>           (proof names are unique across blocks)
#   <name>_BLOCK := <block>           (default volley_sync)
#   <name>_SBY := <path of the .sby>  (a bare name is tests/formal/<name>.sby)
#   <name>_TASK := <task>             (optional)
#   <name>_LIMIT := <seconds>         (default FORMAL_LIMIT)
#   FORMAL_BOUNDED += <name>          for a bounded check: it passes at its depth but
#                                     is no proof, and is counted apart

FORMAL_OUT := $(BUILD)/formal
FORMAL_LIMIT ?= 300

# volley_sync's proofs (specification, "Proofs"), the longest first, so that a
# parallel run ends soonest. The engine invariant is proved in six tasks of
# tests/formal/engine.sby: the slide lemma of the window sums at both window lengths,
# then the harness's invariants in four groups, each assuming the other groups one
# clock earlier.
ENGINE_TASKS := sum_pim sum_pre control slide_w4 sum_r slide_w2
FORMAL_PROOFS := $(addprefix engine_,$(ENGINE_TASKS)) slot_sched readout detect front_cps16 \
  front_cps255 cordic sync mul ring_ram $(FORMAL_PROOFS)
$(foreach t,$(ENGINE_TASKS),$(eval engine_$(t)_SBY := engine)$(eval engine_$(t)_TASK := $(t)))
slot_sched_SBY := slot_sched
readout_SBY := readout
detect_SBY := detect
front_cps16_SBY := front
front_cps16_TASK := cps16
front_cps255_SBY := front
front_cps255_TASK := cps255
cordic_SBY := cordic
sync_SBY := sync
mul_SBY := mul
ring_ram_SBY := ring_ram

# The bounded check of the engine from reset (depth 40), outside make formal: the
# unbounded proof above supersedes it.
FORMAL_EXTRA += engine_bounded
engine_bounded_SBY := engine
engine_bounded_TASK := bounded
engine_bounded_LIMIT := 900

proof_block = $(or $($(1)_BLOCK),volley_sync)
proof_sby = $(if $(findstring /,$($(1)_SBY)),$($(1)_SBY),tests/formal/$($(1)_SBY).sby)
FORMAL_BLOCKS = $(firstword $(filter volley_sync,$(foreach p,$(FORMAL_PROOFS),$(call proof_block,$(p))))) \
  $(filter-out volley_sync,$(sort $(foreach p,$(FORMAL_PROOFS),$(call proof_block,$(p)))))

define FORMAL_RULE
formal-$(1):
	@tests/formal/run_proof.sh $(1) $(call proof_sby,$(1)) $(or $($(1)_TASK),-) \
	  $(FORMAL_OUT) $(or $($(1)_LIMIT),$(FORMAL_LIMIT))
endef
$(foreach p,$(FORMAL_PROOFS) $(FORMAL_EXTRA),$(eval $(call FORMAL_RULE,$(p))))
.PHONY: $(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_EXTRA))

formal_of = $(foreach p,$(FORMAL_PROOFS),$(if $(filter $(1),$(call proof_block,$(p))),$(p)))

do-formal:
	@mkdir -p $(FORMAL_OUT)
	@rm -f $(foreach p,$(FORMAL_PROOFS),$(FORMAL_OUT)/$(p).result)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix formal-,$(FORMAL_PROOFS)) || true; \
	all_pass=0; all_bounded=0; all_fail=0; \
	summary() { b=$$1; shift; pass=0; bounded=0; fail=0; \
	  for p in "$$@"; do \
	    r=$$(cat $(FORMAL_OUT)/$$p.result 2>/dev/null || echo FAIL); \
	    if [ "$$r" = PASS ] && echo " $(FORMAL_BOUNDED) " | grep -q " $$p "; then bounded=$$((bounded+1)); \
	    elif [ "$$r" = PASS ]; then pass=$$((pass+1)); \
	    else fail=$$((fail+1)); echo "FAILED: $$p (log: $(FORMAL_OUT)/$$p/logfile.txt)"; fi; \
	  done; \
	  echo "formal $$b: $$pass proved, $$fail failed; bounded checks passed: $$bounded"; \
	  all_pass=$$((all_pass+pass)); all_bounded=$$((all_bounded+bounded)); all_fail=$$((all_fail+fail)); }; \
	$(foreach b,$(FORMAL_BLOCKS),summary $(b) $(call formal_of,$(b));) \
	echo "formal: run time $$(( $$(date +%s) - start )) s"; \
	echo "formal: $$all_pass proved, $$all_fail failed; bounded checks passed: $$all_bounded"; \
	test $$all_fail -eq 0
