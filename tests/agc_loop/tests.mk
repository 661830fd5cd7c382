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

$(foreach b,agc_unit_front agc_unit_meter agc_unit_ctrl,$(eval SIM_TESTS += $(b))$(eval $(b)_BENCH := $(b))$(eval TESTS += $(b)))

# Top-level bench: open loop bit for bit and closed through the analog stage's model.
BENCHES += agc_top
agc_top_BLOCK := agc_loop
agc_top_TOP := tb_agc_top
agc_top_SRC := tests/agc_loop/top/tb_agc_top.sv

SIM_TESTS += agc_top_bittrue
agc_top_bittrue_BENCH := agc_top
agc_top_bittrue_ARGS := +test=bittrue
TESTS += agc_top_bittrue

# The closed-loop tests of the specification's targets (T1 .. T5) and the loop's corners.
$(foreach t,settle steady hold clip fade enable reset early,\
  $(eval SIM_TESTS += agc_loop_$(t))$(eval agc_loop_$(t)_BENCH := agc_top)\
  $(eval agc_loop_$(t)_ARGS := +test=$(t))$(eval TESTS += agc_loop_$(t)))
# T2, T4: the 201 levels 0 .. 100 dB (steps 0 .. 200 of 0.5 dB, each of 129,600 samples at
# 16 clocks, about 420 million clocks in all) in four quarters that run in parallel;
# together they are the whole sweep: steps 0-50, 51-100, 101-150, 151-200.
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
