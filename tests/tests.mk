# Registry of benches (one Verilator build each) and tests (one run of a bench).
# A test passes when its bench exits 0 and prints a line starting "TEST PASSED".

BENCHES :=
SIM_TESTS :=
TESTS :=

BENCHES += unit_sync
unit_sync_TOP := tb_vs_sync
unit_sync_SRC := tests/unit/tb_vs_sync.sv

BENCHES += unit_front
unit_front_TOP := tb_vs_front
unit_front_SRC := tests/unit/tb_vs_front.sv

BENCHES += unit_ring_ram
unit_ring_ram_TOP := tb_vs_ring_ram
unit_ring_ram_SRC := tests/unit/tb_vs_ring_ram.sv

BENCHES += unit_engine
unit_engine_TOP := tb_vs_engine
unit_engine_SRC := tests/unit/tb_vs_engine.sv

BENCHES += unit_cordic
unit_cordic_TOP := tb_vs_cordic
unit_cordic_SRC := tests/unit/tb_vs_cordic.sv

BENCHES += unit_readout
unit_readout_TOP := tb_vs_readout
unit_readout_SRC := tests/unit/tb_vs_readout.sv

BENCHES += unit_detect
unit_detect_TOP := tb_vs_detect
unit_detect_SRC := tests/unit/tb_vs_detect.sv

BENCHES += top
top_TOP := tb_top
top_SRC := $(sort $(wildcard tests/top/*_pkg.sv)) $(filter-out %_pkg.sv,$(sort $(wildcard tests/top/*.sv)))

# Benches whose build costs far more than their runs are compiled at -O1 (measured
# at -O2: unit_readout's build 488 s of CPU against a 6 s run, the others 35 to 107 s
# against runs of 2 s or less).
$(foreach b,unit_sync unit_front unit_ring_ram unit_cordic unit_readout,$(eval $(b)_COPT := -O1))

# Unit tests: the bench's name is the test's name.
$(foreach b,unit_sync unit_front unit_ring_ram unit_engine unit_cordic unit_readout unit_detect,\
  $(eval SIM_TESTS += $(b))$(eval $(b)_BENCH := $(b)))

SIM_TESTS += top_e2e
top_e2e_BENCH := top
top_e2e_ARGS := +test=e2e

SIM_TESTS += top_corners
top_corners_BENCH := top
top_corners_ARGS := +test=corners

SIM_TESTS += top_arm
top_arm_BENCH := top
top_arm_ARGS := +test=arm

SIM_TESTS += top_stream
top_stream_BENCH := top
top_stream_ARGS := +test=stream

SIM_TESTS += top_targets
top_targets_BENCH := top
top_targets_ARGS := +test=targets

# Transient targets, one run per transient class so that they run in parallel;
# bursts run with the same number of samples of plain noise, their reference.
SIM_TESTS += top_transients
top_transients_BENCH := top
top_transients_ARGS := +test=transients +classes=burst,noise

SIM_TESTS += top_transients_impulse
top_transients_impulse_BENCH := top
top_transients_impulse_ARGS := +test=transients +classes=impulse

SIM_TESTS += top_transients_ringing
top_transients_ringing_BENCH := top
top_transients_ringing_ARGS := +test=transients +classes=ringing

SIM_TESTS += top_after_transient
top_after_transient_BENCH := top
top_after_transient_ARGS := +test=after_transient

MODEL_TESTS := model_self model_numpy model_false_alarm model_transients
$(eval $(call MODEL_TEST_RULE,model_self,$(BUILD)/model/selftest,$(BUILD)/model/selftest))
$(eval $(call MODEL_TEST_RULE,model_numpy,$(BUILD)/model/dump,\
  $(PYTHON) tests/model/numpy_xcheck.py $(BUILD)/model/dump))
$(eval $(call MODEL_TEST_RULE,model_false_alarm,$(BUILD)/model/false_alarm,\
  $(BUILD)/model/false_alarm tests/cases/model_false_alarm.txt))
$(eval $(call MODEL_TEST_RULE,model_transients,$(BUILD)/model/transients,\
  $(BUILD)/model/transients tests/cases/model_transients.txt))

# The longest runs, longest first (CPU time of their coverage runs: top_transients
# 335 s, top_transients_impulse 170 s, unit_detect 165 s, top_transients_ringing 155 s,
# top_stream 113 s, top_after_transient 97 s, top_targets 86 s); make test starts them
# first. Companion blocks append theirs.
SLOW_TESTS := top_transients top_transients_impulse unit_detect top_transients_ringing top_stream \
  top_after_transient top_targets $(SLOW_TESTS)

# Companion blocks append their tests to TESTS in their own tests.mk.
TESTS += $(MODEL_TESTS) $(SIM_TESTS)
