# make formal: the SymbiYosys proofs of the specification, section "Proofs".
# Each proof runs in $(BUILD)/formal/<name>/ and prints one
# line (name, engine, result, time); the last line is "formal: N proved, N failed".
# A proof that fails, is undecided, times out or crashes fails the target.

FORMAL_OUT := $(BUILD)/formal
FORMAL_LIMIT ?= 300

# <proof>_SBY: the sby file in tests/formal; <proof>_TASK: its task, if any.
# The longest first, so that a parallel run ends soonest.
# Bounded checks (specification, "Proofs": the engine invariant did not close
# by induction); they pass at their depth but are not proofs.
FORMAL_BOUNDED := engine
FORMAL_PROOFS := engine slot_sched readout detect front_cps16 front_cps255 cordic sync mul ring_ram
engine_SBY := engine
engine_TASK := bounded
engine_LIMIT := 480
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

# The unbounded attempt at the engine invariant, outside make formal: it did not
# decide within the target's time (specification, "Proofs").
engine_induction_SBY := engine
engine_induction_TASK := induction
engine_induction_LIMIT := 3600

define FORMAL_RULE
formal-$(1):
	@tests/formal/run_proof.sh $(1) tests/formal/$($(1)_SBY).sby $(or $($(1)_TASK),-) \
	  $(FORMAL_OUT) $(or $($(1)_LIMIT),$(FORMAL_LIMIT))
endef
$(foreach p,$(FORMAL_PROOFS) engine_induction,$(eval $(call FORMAL_RULE,$(p))))
.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS) engine_induction)

formal:
	@mkdir -p $(FORMAL_OUT)
	@rm -f $(foreach p,$(FORMAL_PROOFS),$(FORMAL_OUT)/$(p).result)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix formal-,$(FORMAL_PROOFS)) || true; \
	pass=0; bounded=0; fail=0; \
	for p in $(FORMAL_PROOFS); do \
	  r=$$(cat $(FORMAL_OUT)/$$p.result 2>/dev/null || echo FAIL); \
	  if [ "$$r" = PASS ] && echo " $(FORMAL_BOUNDED) " | grep -q " $$p "; then bounded=$$((bounded+1)); \
	  elif [ "$$r" = PASS ]; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "FAILED: $$p (log: $(FORMAL_OUT)/$$p/logfile.txt)"; fi; \
	done; \
	echo "formal: run time $$(( $$(date +%s) - start )) s"; \
	echo "formal: $$pass proved, $$fail failed; bounded checks passed: $$bounded"; \
	test $$fail -eq 0
