# agc_loop: registration of the block (lint, elab) and of its benches and tests.
# The block's file lists, lint waivers and elaboration check; the Makefile's
# lint-agc_loop and elab-agc_loop targets read them.
BLOCKS += agc_loop
agc_loop_TOP := agc_loop
agc_loop_RTL_F := rtl/agc_loop/agc_loop.f
agc_loop_SIM_F := rtl/agc_loop/agc_loop_sim.f
agc_loop_VLT := lint/agc_loop.vlt
# slang waivers, each with its reason: none.
agc_loop_SLANG_WAIVE :=
agc_loop_ELAB := lint/agc_loop_elab.tcl

# ---------------------------------------------------------------- model and benches
# The C reference model, the DPI-C packages, the benches (<bench>_BLOCK := agc_loop)
# and the tests of the specification's verification plan go here:
# agc_loop_CSRC, agc_loop_CHDR, agc_loop_CINC, agc_loop_COMMON_SV,
# BENCHES += ..., SIM_TESTS += ..., TESTS += ...
agc_loop_CSRC := $(sort $(wildcard tests/agc_loop/model/agcm_*.c))
agc_loop_CHDR := $(wildcard tests/agc_loop/model/*.h)
agc_loop_CINC := tests/agc_loop/model
agc_loop_COMMON_SV := $(sort $(wildcard tests/agc_loop/common/*_pkg.sv))

# The model's self test, built with warnings as errors.
$(BUILD)/agc_model/selftest: tests/agc_loop/model/selftest.c $(agc_loop_CSRC) $(agc_loop_CHDR)
	@mkdir -p $(@D)
	gcc -O2 -std=c11 -Wall -Wextra -Werror -Itests/agc_loop/model -o $@ $< $(agc_loop_CSRC) -lm
$(eval $(call MODEL_TEST_RULE,agc_model_self,$(BUILD)/agc_model/selftest,$(BUILD)/agc_model/selftest))
TESTS += agc_model_self

# The test signals' window-energy statistics (tone, noise, OFDM-like frames, transients)
# against the specification's, printed per window size.
$(BUILD)/agc_model/noise_stats: tests/agc_loop/model/noise_stats.c $(agc_loop_CSRC) $(agc_loop_CHDR)
	@mkdir -p $(@D)
	gcc -O2 -std=c11 -Wall -Wextra -Werror -Itests/agc_loop/model -o $@ $< $(agc_loop_CSRC) -lm
$(eval $(call MODEL_TEST_RULE,agc_model_noise,$(BUILD)/agc_model/noise_stats,$(BUILD)/agc_model/noise_stats))
TESTS += agc_model_noise

# Unit benches; the bench's name is the test's name.
BENCHES += agc_unit_front
agc_unit_front_BLOCK := agc_loop
agc_unit_front_TOP := tb_agc_front
agc_unit_front_SRC := tests/agc_loop/unit/tb_agc_front.sv

BENCHES += agc_unit_meter
agc_unit_meter_BLOCK := agc_loop
agc_unit_meter_TOP := tb_agc_meter
agc_unit_meter_SRC := tests/agc_loop/unit/tb_agc_meter.sv

BENCHES += agc_unit_ctrl
agc_unit_ctrl_BLOCK := agc_loop
agc_unit_ctrl_TOP := tb_agc_ctrl
agc_unit_ctrl_SRC := tests/agc_loop/unit/tb_agc_ctrl.sv

BENCHES += agc_unit_hold
agc_unit_hold_BLOCK := agc_loop
agc_unit_hold_TOP := tb_agc_hold
agc_unit_hold_SRC := tests/agc_loop/unit/tb_agc_hold.sv

$(foreach b,agc_unit_front agc_unit_meter agc_unit_ctrl agc_unit_hold,$(eval SIM_TESTS += $(b))$(eval $(b)_BENCH := $(b))$(eval TESTS += $(b)))

# Top-level bench: open loop bit for bit and closed through the analog stage's model, at
# the shipped configuration (agc_top) and at one with a hold timeout and narrowed gain limits
# (agc_top_alt: hold_max 500, gain 8 .. 56, so that loads are clamped). The input is noise
# unless +signal= says otherwise (tone, ofdm).
BENCHES += agc_top agc_top_alt agc_top_wide
agc_top_BLOCK := agc_loop
agc_top_TOP := tb_agc_top
agc_top_SRC := tests/agc_loop/top/tb_agc_top.sv
agc_top_alt_BLOCK := agc_loop
agc_top_alt_TOP := tb_agc_top
agc_top_alt_SRC := tests/agc_loop/top/tb_agc_top.sv
agc_top_alt_FLAGS := +define+AGC_TB_ALT
# (agc_top_wide: db_per_code 64 and rssi_offset 1023, the largest gain in dB of the legal
# range, where rssi reaches the bottom of its range.)
agc_top_wide_BLOCK := agc_loop
agc_top_wide_TOP := tb_agc_top
agc_top_wide_SRC := tests/agc_loop/top/tb_agc_top.sv
agc_top_wide_FLAGS := +define+AGC_TB_WIDE

# name, bench, plusargs: the tests of the specification's targets (T1 .. T8), the loop's
# corners and the bit-true runs.
agc_top_TESTS := \
  agc_top_bittrue:agc_top:+test=bittrue \
  agc_top_bittrue_alt:agc_top_alt:+test=bittrue \
  agc_loop_settle:agc_top:+test=settle+signal=tone \
  agc_loop_settle_noise:agc_top:+test=settle \
  agc_loop_settle_ofdm:agc_top:+test=settle+signal=ofdm \
  agc_loop_steady:agc_top:+test=steady+signal=tone \
  agc_loop_steady_noise:agc_top:+test=steady \
  agc_loop_steady_ofdm:agc_top:+test=steady+signal=ofdm \
  agc_loop_hold:agc_top:+test=hold \
  agc_loop_hold_timeout:agc_top_alt:+test=hold_timeout \
  agc_loop_rssi:agc_top:+test=rssi \
  agc_loop_rssi_tone:agc_top:+test=rssi+signal=tone \
  agc_loop_rssi_floor:agc_top_wide:+test=rssi_floor \
  agc_loop_load:agc_top:+test=load \
  agc_loop_load_clamp:agc_top_alt:+test=load \
  agc_loop_clip:agc_top:+test=clip \
  agc_loop_impulses:agc_top:+test=impulses \
  agc_loop_fade:agc_top:+test=fade \
  agc_loop_enable:agc_top:+test=enable \
  agc_loop_reset:agc_top:+test=reset \
  agc_loop_early:agc_top:+test=early
$(foreach t,$(agc_top_TESTS),\
  $(eval agc_t := $(word 1,$(subst :, ,$(t))))\
  $(eval SIM_TESTS += $(agc_t))$(eval TESTS += $(agc_t))\
  $(eval $(agc_t)_BENCH := $(word 2,$(subst :, ,$(t))))\
  $(eval $(agc_t)_ARGS := $(subst +, +,$(word 3,$(subst :, ,$(t))))))
# The 10^6-sample runs take longer than the default time-out.
$(foreach t,agc_loop_steady agc_loop_steady_noise agc_loop_steady_ofdm,$(eval $(t)_TIMEOUT := 1200))
# T2, T4: the 201 levels 0 .. 100 dB (steps 0 .. 200 of 0.5 dB, each of 108,544 samples at
# 16 clocks) on noise in four quarters that run in parallel; together they are the whole
# sweep: steps 0-50, 51-100, 101-150, 151-200. On the tone every fourth level (0, 2, .. 100
# dB) in one run.
agc_loop_nocycle_a_RANGE := 0 50
agc_loop_nocycle_b_RANGE := 51 100
agc_loop_nocycle_c_RANGE := 101 150
agc_loop_nocycle_d_RANGE := 151 200
$(foreach q,a b c d,\
  $(eval SIM_TESTS += agc_loop_nocycle_$(q))$(eval agc_loop_nocycle_$(q)_BENCH := agc_top)\
  $(eval agc_loop_nocycle_$(q)_ARGS := +test=nocycle +max_clocks=140000000 \
    +nocycle_from=$(word 1,$(agc_loop_nocycle_$(q)_RANGE)) \
    +nocycle_to=$(word 2,$(agc_loop_nocycle_$(q)_RANGE)))\
  $(eval TESTS += agc_loop_nocycle_$(q)))
SIM_TESTS += agc_loop_nocycle_tone
agc_loop_nocycle_tone_BENCH := agc_top
agc_loop_nocycle_tone_ARGS := +test=nocycle +signal=tone +nocycle_stride=4 +max_clocks=140000000
TESTS += agc_loop_nocycle_tone

# Joint test with volley_sync: its simulation sources, its DPI-C package and its C model
# join the block's own (volley_sync's det_o drives hold_i).
BENCHES += agc_joint
agc_joint_BLOCK := agc_loop
agc_joint_TOP := tb_agc_joint
agc_joint_SRC := $(call flist,$(volley_sync_RTL_F)) $(call flist,$(volley_sync_SIM_F)) \
  tests/common/vsm_dpi_pkg.sv $(volley_sync_CSRC) tests/agc_loop/top/tb_agc_joint.sv
agc_joint_FLAGS := -CFLAGS -I$(CURDIR)/$(volley_sync_CINC)

SIM_TESTS += agc_joint_volley
agc_joint_volley_BENCH := agc_joint
TESTS += agc_joint_volley

# The configuration check against the legal ranges of the specification's table.
BENCHES += agc_unit_cfg
agc_unit_cfg_BLOCK := agc_loop
agc_unit_cfg_TOP := tb_agc_cfg
agc_unit_cfg_SRC := tests/agc_loop/unit/tb_agc_cfg.sv
SIM_TESTS += agc_unit_cfg
agc_unit_cfg_BENCH := agc_unit_cfg
TESTS += agc_unit_cfg

# ---------------------------------------------------------------- release checks
# Coverage (tests/coverage/coverage.mk): cover modules bound into the units, the test
# plan's cover points, exclusions with their reasons.
# Not yet in make coverage: no measured run of the cover modules and points has
# completed (README, known issues). Enable with COV_BLOCKS += agc_loop once a run passes.
agc_loop_COV_SV := $(sort $(wildcard tests/agc_loop/coverage/agc_cov_*.sv))
agc_loop_COV_POINTS := tests/agc_loop/coverage/cover_points.txt
agc_loop_COV_VLT := tests/agc_loop/coverage/exclusions.vlt

# Proofs (tests/formal/formal.mk; specification, agc_loop "Proofs"), the longest first.
FORMAL_PROOFS += agc_ctrl agc_ctrl_alt agc_ctrl_wide agc_blanking agc_hold_m0 agc_hold_m1 \
  agc_hold_m3 agc_hold_m500 agc_hold_m65535
agc_ctrl_BLOCK := agc_loop
agc_ctrl_SBY := tests/agc_loop/formal/ctrl.sby
agc_ctrl_TASK := dflt
agc_ctrl_alt_BLOCK := agc_loop
agc_ctrl_alt_SBY := tests/agc_loop/formal/ctrl.sby
agc_ctrl_alt_TASK := alt
agc_ctrl_wide_BLOCK := agc_loop
agc_ctrl_wide_SBY := tests/agc_loop/formal/ctrl.sby
agc_ctrl_wide_TASK := wide
# About 1.5 minutes of CPU each; the limit leaves room for a loaded machine.
agc_ctrl_LIMIT := 900
agc_ctrl_alt_LIMIT := 900
agc_ctrl_wide_LIMIT := 900
agc_blanking_BLOCK := agc_loop
agc_blanking_SBY := tests/agc_loop/formal/blanking.sby
$(foreach m,m0 m1 m3 m500 m65535,$(eval agc_hold_$(m)_BLOCK := agc_loop)\
  $(eval agc_hold_$(m)_SBY := tests/agc_loop/formal/hold.sby)$(eval agc_hold_$(m)_TASK := $(m)))

# Planted faults (tests/mutants/mutants.mk): the block's table.
# Not yet in make mutants: the table's rows have not all been decided (README, known
# issues). Enable with MUTANT_BLOCKS += agc_loop once every row is decided.
agc_loop_MUTANTS := tests/agc_loop/mutants/mutants.tsv
