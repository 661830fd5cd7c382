# chan_est: registration of the block (lint, elab, flow) and of its benches and tests.
# The block's file lists, lint waivers, elaboration check and flow settings; the
# Makefile's lint-chan_est, elab-chan_est and pnr-chan_est targets read them.
BLOCKS += chan_est
chan_est_TOP := chan_est
chan_est_RTL_F := rtl/chan_est/chan_est.f
chan_est_SIM_F := rtl/chan_est/chan_est_sim.f
chan_est_VLT := lint/chan_est.vlt
# slang waivers, each with its reason: none.
chan_est_SLANG_WAIVE :=
chan_est_ELAB := lint/chan_est_elab.tcl
chan_est_FLOW := flow/chan_est/config.mk

# ---------------------------------------------------------------- model and benches
# The C reference model (tests/chan_est/model/, prefix cem_), its DPI-C package, the
# benches (<bench>_BLOCK := chan_est) and the tests of the specification's verification
# plan (chan_est, section "Verification").
chan_est_CSRC := $(sort $(wildcard tests/chan_est/model/cem_*.c))
chan_est_CHDR := $(wildcard tests/chan_est/model/*.h)
chan_est_CINC := tests/chan_est/model
chan_est_COMMON_SV := tests/chan_est/common/cem_dpi_pkg.sv

# The model's programs, built with warnings as errors in build/ce_model/.
$(BUILD)/ce_model/%: tests/chan_est/model/%.c $(chan_est_CSRC) $(chan_est_CHDR)
	@mkdir -p $(@D)
	gcc -O2 -std=c11 -Wall -Wextra -Werror -Itests/chan_est/model -o $@ $< $(chan_est_CSRC) -lm
$(eval $(call MODEL_TEST_RULE,ce_model_self,$(BUILD)/ce_model/selftest,\
  $(BUILD)/ce_model/selftest tests/cases/ce_model_self.txt))
TESTS += ce_model_self

# Top level against the clock-by-clock model: one bench, one test per scenario.
CE_TB_PKG := tests/chan_est/common/ce_tb_pkg.sv
BENCHES += ce_top
ce_top_BLOCK := chan_est
ce_top_TOP := tb_ce_top
ce_top_SRC := $(CE_TB_PKG) tests/chan_est/top/tb_ce_top.sv
# Its C++ takes minutes to compile and each of its runs about a second.
ce_top_COPT := -O1
$(foreach t,frames errors stall reset load rate random clear offset,\
  $(eval SIM_TESTS += ce_top_$(t))$(eval ce_top_$(t)_BENCH := ce_top)\
  $(eval ce_top_$(t)_ARGS := +test=$(t))$(eval TESTS += ce_top_$(t)))

# Unit benches; the bench's name is the test's name.
$(foreach u,div log ram out,\
  $(eval BENCHES += ce_unit_$(u))$(eval ce_unit_$(u)_BLOCK := chan_est)\
  $(eval ce_unit_$(u)_TOP := tb_ce_$(u))\
  $(eval ce_unit_$(u)_SRC := $(CE_TB_PKG) tests/chan_est/unit/tb_ce_$(u).sv)\
  $(eval SIM_TESTS += ce_unit_$(u))$(eval ce_unit_$(u)_BENCH := ce_unit_$(u))\
  $(eval TESTS += ce_unit_$(u)))
# The estimator datapath: ce_est and ce_qual with the RAM wrapper.
BENCHES += ce_unit_est
ce_unit_est_BLOCK := chan_est
ce_unit_est_TOP := tb_ce_est
ce_unit_est_SRC := $(CE_TB_PKG) tests/chan_est/unit/tb_ce_est.sv
SIM_TESTS += ce_unit_est
ce_unit_est_BENCH := ce_unit_est
TESTS += ce_unit_est

# The receive chain volley_sync -> fft_framer -> chan_est: their simulation sources,
# volley_sync's DPI-C package and C model join the block's own (recursive, since
# fft_framer registers its file lists after this file).
BENCHES += ce_joint
ce_joint_BLOCK := chan_est
ce_joint_TOP := tb_ce_joint
ce_joint_SRC = $(call flist,$(volley_sync_RTL_F)) $(call flist,$(volley_sync_SIM_F)) \
  $(call flist,$(fft_framer_RTL_F)) $(call flist,$(fft_framer_SIM_F)) \
  tests/common/vsm_dpi_pkg.sv tests/chan_est/top/ce_vsm_pkg.sv $(volley_sync_CSRC) \
  $(CE_TB_PKG) tests/chan_est/top/tb_ce_joint.sv
ce_joint_FLAGS := -CFLAGS -I$(CURDIR)/$(volley_sync_CINC)
# 50 scored frames at 30 dB with volley_sync's pulse and offset, in two halves (the
# second with chan_est's consumer ready in 90 % of the clocks); the accuracy targets
# with the pulse and offset from the truth.
$(foreach h,a b,$(eval SIM_TESTS += ce_joint_$(h))$(eval ce_joint_$(h)_BENCH := ce_joint)\
  $(eval ce_joint_$(h)_ARGS := +test=joint +list=ce_joint_$(h))$(eval TESTS += ce_joint_$(h)))
ce_joint_b_ARGS += +ready=90
SIM_TESTS += ce_acc_nmse ce_acc_snr
ce_acc_nmse_BENCH := ce_joint
ce_acc_nmse_ARGS := +test=nmse +pulse=truth +list=ce_acc_nmse
ce_acc_snr_BENCH := ce_joint
ce_acc_snr_ARGS := +test=snr +pulse=truth +list=ce_acc_snr
TESTS += ce_acc_nmse ce_acc_snr

# The double-precision estimator against fft_framer's bit-true model on volley_sync's
# frames (both models' sources, by wildcard: fft_framer registers after this file).
CE_TRUTH_CSRC := $(chan_est_CSRC) $(wildcard tests/model/vsm_*.c) \
  $(sort $(wildcard tests/fft_framer/model/ffm_*.c))
$(BUILD)/ce_model/truthchk: tests/chan_est/model/truthchk.c $(CE_TRUTH_CSRC) $(chan_est_CHDR)
	@mkdir -p $(@D)
	gcc -O2 -std=c11 -Wall -Wextra -Werror -Itests/chan_est/model -Itests/model \
	  -Itests/fft_framer/model -o $@ $< $(CE_TRUTH_CSRC) -lm
$(eval $(call MODEL_TEST_RULE,ce_model_truth,$(BUILD)/ce_model/truthchk,\
  $(BUILD)/ce_model/truthchk tests/cases/ce_model_truth.txt))
TESTS += ce_model_truth
