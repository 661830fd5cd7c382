# fft_framer: registration of the block (lint, elab) and of its benches and tests.
# The block's file lists, lint waivers and elaboration check; the Makefile's
# lint-fft_framer and elab-fft_framer targets read them.
BLOCKS += fft_framer
fft_framer_TOP := fft_framer
fft_framer_RTL_F := rtl/fft_framer/fft_framer.f
fft_framer_SIM_F := rtl/fft_framer/fft_framer_sim.f
fft_framer_VLT := lint/fft_framer.vlt
# slang waivers, each with its reason: none.
fft_framer_SLANG_WAIVE :=
fft_framer_ELAB := lint/fft_framer_elab.tcl

# ---------------------------------------------------------------- model and benches
# The C reference model, the DPI-C packages, the benches (<bench>_BLOCK := fft_framer)
# and the tests of the specification's verification plan (fft_framer, section
# "Verification") go here:
# fft_framer_CSRC, fft_framer_CHDR, fft_framer_CINC, fft_framer_COMMON_SV,
# BENCHES += ..., SIM_TESTS += ..., TESTS += ...
fft_framer_CSRC := $(sort $(wildcard tests/fft_framer/model/ffm_*.c))
fft_framer_CHDR := $(wildcard tests/fft_framer/model/*.h)
fft_framer_CINC := tests/fft_framer/model
fft_framer_COMMON_SV := $(sort $(wildcard tests/fft_framer/common/*_pkg.sv))

# The model's programs, built with warnings as errors in build/ff_model/.
$(BUILD)/ff_model/%: tests/fft_framer/model/%.c $(fft_framer_CSRC) $(fft_framer_CHDR)
	@mkdir -p $(@D)
	gcc -O2 -std=c11 -Wall -Wextra -Werror -Itests/fft_framer/model -o $@ $< $(fft_framer_CSRC) -lm
$(eval $(call MODEL_TEST_RULE,ff_model_self,$(BUILD)/ff_model/selftest,$(BUILD)/ff_model/selftest))
$(eval $(call MODEL_TEST_RULE,ff_model_numpy,$(BUILD)/ff_model/dump,\
  $(PYTHON) tests/fft_framer/model/numpy_xcheck.py $(BUILD)/ff_model/dump))
TESTS += ff_model_self ff_model_numpy

# Unit bench of the transform engine; the bench's name is the test's name.
BENCHES += ff_unit_fft
ff_unit_fft_BLOCK := fft_framer
ff_unit_fft_TOP := tb_ff_fft
ff_unit_fft_SRC := tests/fft_framer/unit/tb_ff_fft.sv
SIM_TESTS += ff_unit_fft
ff_unit_fft_BENCH := ff_unit_fft
ff_unit_fft_TIMEOUT := 900
TESTS += ff_unit_fft

# Unit bench of the derotator.
BENCHES += ff_unit_derot
ff_unit_derot_BLOCK := fft_framer
ff_unit_derot_TOP := tb_ff_derot
ff_unit_derot_SRC := tests/fft_framer/unit/tb_ff_derot.sv
SIM_TESTS += ff_unit_derot
ff_unit_derot_BENCH := ff_unit_derot
TESTS += ff_unit_derot

# Unit benches of the front end, the ring and the framer with its loader; the bench's
# name is the test's name, the helper package comes first.
FF_TB_PKG := tests/fft_framer/unit/ff_tb_pkg.sv
BENCHES += ff_unit_front
ff_unit_front_BLOCK := fft_framer
ff_unit_front_TOP := tb_ff_front
ff_unit_front_SRC := $(FF_TB_PKG) tests/fft_framer/unit/tb_ff_front.sv
SIM_TESTS += ff_unit_front
ff_unit_front_BENCH := ff_unit_front
TESTS += ff_unit_front

BENCHES += ff_unit_ring
ff_unit_ring_BLOCK := fft_framer
ff_unit_ring_TOP := tb_ff_ring
ff_unit_ring_SRC := $(FF_TB_PKG) tests/fft_framer/unit/tb_ff_ring.sv
SIM_TESTS += ff_unit_ring
ff_unit_ring_BENCH := ff_unit_ring
TESTS += ff_unit_ring

# The framer with its loader, ring and derotator, at the default cp_len and at 0 (one
# build each).
FF_FRAMER_SRC := $(FF_TB_PKG) tests/fft_framer/unit/tb_ff_framer.sv
BENCHES += ff_unit_framer ff_unit_framer_cp0
ff_unit_framer_BLOCK := fft_framer
ff_unit_framer_TOP := tb_ff_framer
ff_unit_framer_SRC := $(FF_FRAMER_SRC)
ff_unit_framer_cp0_BLOCK := fft_framer
ff_unit_framer_cp0_TOP := tb_ff_framer
ff_unit_framer_cp0_SRC := $(FF_FRAMER_SRC)
ff_unit_framer_cp0_FLAGS := -GCP_LEN=0
SIM_TESTS += ff_unit_framer ff_unit_framer_cp0
ff_unit_framer_BENCH := ff_unit_framer
ff_unit_framer_cp0_BENCH := ff_unit_framer_cp0
ff_unit_framer_cp0_ARGS := +list=ff_unit_framer_cp0
TESTS += ff_unit_framer ff_unit_framer_cp0
# The largest legal cp_len + b = 495 (specification, "Configuration"): cp_len 487 at the
# default back-off and 495 without one; reference 0 is then decided at D = 2031, or at
# the deadline D = 2032 when a sample is presented in the pulse clock. cp_len 5 below
# cp_backoff 16 gives b = min(16, 5) = 5.
BENCHES += ff_unit_framer_cp487 ff_unit_framer_cp495_bo0 ff_unit_framer_cp5_bo16
ff_unit_framer_cp487_BLOCK := fft_framer
ff_unit_framer_cp487_TOP := tb_ff_framer
ff_unit_framer_cp487_SRC := $(FF_FRAMER_SRC)
ff_unit_framer_cp487_FLAGS := -GCP_LEN=487
ff_unit_framer_cp495_bo0_BLOCK := fft_framer
ff_unit_framer_cp495_bo0_TOP := tb_ff_framer
ff_unit_framer_cp495_bo0_SRC := $(FF_FRAMER_SRC)
ff_unit_framer_cp495_bo0_FLAGS := -GCP_LEN=495 -GCP_BACKOFF=0
ff_unit_framer_cp5_bo16_BLOCK := fft_framer
ff_unit_framer_cp5_bo16_TOP := tb_ff_framer
ff_unit_framer_cp5_bo16_SRC := $(FF_FRAMER_SRC)
ff_unit_framer_cp5_bo16_FLAGS := -GCP_LEN=5 -GCP_BACKOFF=16
SIM_TESTS += ff_unit_framer_cp487 ff_unit_framer_cp495_bo0 ff_unit_framer_cp5_bo16
ff_unit_framer_cp487_BENCH := ff_unit_framer_cp487
ff_unit_framer_cp487_ARGS := +list=ff_unit_framer_cp487
ff_unit_framer_cp495_bo0_BENCH := ff_unit_framer_cp495_bo0
ff_unit_framer_cp495_bo0_ARGS := +list=ff_unit_framer_cp495_bo0
ff_unit_framer_cp5_bo16_BENCH := ff_unit_framer_cp5_bo16
ff_unit_framer_cp5_bo16_ARGS := +list=ff_unit_framer_cp5_bo16
TESTS += ff_unit_framer_cp487 ff_unit_framer_cp495_bo0 ff_unit_framer_cp5_bo16

# The legal range stops elaboration beyond cp_len + b = 495: the block elaborates in
# Verilator (warnings fatal) and slang at the bound, and both stop with the framer's
# error one sample above it, at back-offs 8, 0 and 16.
FF_CFG_LIMIT_CASES := 487:8:pass 488:8:fail 495:0:pass 496:0:fail 479:16:pass 480:16:fail
FF_CFG_LIMIT_SRC := -f $(fft_framer_SIM_F) tests/fft_framer/unit/tb_ff_cfg_limit.sv
test-ff_elab_cp_limit: $(call flist,$(fft_framer_RTL_F)) $(call flist,$(fft_framer_SIM_F)) \
  tests/fft_framer/unit/tb_ff_cfg_limit.sv
	@mkdir -p $(BUILD)/ff_elab_cp_limit
	@{ bad=0; for c in $(FF_CFG_LIMIT_CASES); do \
	  IFS=: read -r cp bo want <<< "$$c"; log=$(BUILD)/ff_elab_cp_limit/cp$$cp; \
	  $(VERILATOR) --lint-only -Wno-lint -Wno-style --top-module tb_ff_cfg_limit -GCP_LEN=$$cp \
	    -GCP_BACKOFF=$$bo $(FF_CFG_LIMIT_SRC) > $$log.verilator.log 2>&1 && v=pass || v=fail; \
	  slang --top tb_ff_cfg_limit -GCP_LEN=$$cp -GCP_BACKOFF=$$bo $(FF_CFG_LIMIT_SRC) \
	    > $$log.slang.log 2>&1 && s=pass || s=fail; \
	  got=error; [ $$v = pass ] && [ $$s = pass ] && got=pass; \
	  [ $$v = fail ] && [ $$s = fail ] && grep -q "configuration outside its legal ranges" \
	    $$log.verilator.log && grep -q "configuration outside its legal ranges" $$log.slang.log \
	    && got=fail; \
	  echo "cp_len $$cp, cp_backoff $$bo: Verilator $$v, slang $$s: $$got, expected $$want"; \
	  [ "$$got" = "$$want" ] || bad=1; done; \
	  if [ $$bad = 0 ]; then echo "TEST PASSED"; else echo "TEST FAILED"; fi; } \
	  > $(BUILD)/ff_elab_cp_limit/ff_elab_cp_limit.log 2>&1
	@if grep -q '^TEST PASSED' $(BUILD)/ff_elab_cp_limit/ff_elab_cp_limit.log; \
	  then echo PASS > $(BUILD)/ff_elab_cp_limit/ff_elab_cp_limit.result; \
	  else echo FAIL > $(BUILD)/ff_elab_cp_limit/ff_elab_cp_limit.result; fi
	@echo "ff_elab_cp_limit: $$(cat $(BUILD)/ff_elab_cp_limit/ff_elab_cp_limit.result)"
TESTS += ff_elab_cp_limit

# Top level against the model: one bench at the default cp_len, one at cp_len = 0.
FF_TOP_SRC := $(FF_TB_PKG) tests/fft_framer/top/tb_ff_top.sv
BENCHES += ff_top ff_top_cp0
ff_top_BLOCK := fft_framer
ff_top_TOP := tb_ff_top
ff_top_SRC := $(FF_TOP_SRC)
ff_top_cp0_BLOCK := fft_framer
ff_top_cp0_TOP := tb_ff_top
ff_top_cp0_SRC := $(FF_TOP_SRC)
ff_top_cp0_FLAGS := -GCP_LEN=0
$(foreach t,frames stream sustain stall sqnr corners,\
  $(eval SIM_TESTS += ff_top_$(t))$(eval ff_top_$(t)_BENCH := ff_top)\
  $(eval ff_top_$(t)_ARGS := +test=$(t))$(eval TESTS += ff_top_$(t)))
$(foreach t,stream sustain,\
  $(eval SIM_TESTS += ff_top_$(t)_cp0)$(eval ff_top_$(t)_cp0_BENCH := ff_top_cp0)\
  $(eval ff_top_$(t)_cp0_ARGS := +test=$(t))$(eval TESTS += ff_top_$(t)_cp0))
ff_top_stream_TIMEOUT := 900
ff_top_stream_cp0_TIMEOUT := 900
ff_top_stall_TIMEOUT := 900
# Samples 17 to 255 clocks apart, fixed and drawn per sample; boundary errors forced
# on the pulse; the payload index wrap at 2^16 (at cp_len = 0, where a jump in time
# reaches it); and the slowest configuration, clks_per_sample = 255.
$(foreach t,gaps timing,\
  $(eval SIM_TESTS += ff_top_$(t))$(eval ff_top_$(t)_BENCH := ff_top)\
  $(eval ff_top_$(t)_ARGS := +test=$(t))$(eval TESTS += ff_top_$(t)))
SIM_TESTS += ff_top_wrap
ff_top_wrap_BENCH := ff_top_cp0
ff_top_wrap_ARGS := +test=wrap
TESTS += ff_top_wrap
# The abandon rule: a pulse in every state of the block, at the default cp_len and at the
# largest legal cp_len + b = 495 (cp_len 487 with the default back-off, 495 without).
SIM_TESTS += ff_top_abandon
ff_top_abandon_BENCH := ff_top
ff_top_abandon_ARGS := +test=abandon
TESTS += ff_top_abandon
BENCHES += ff_top_cp487 ff_top_cp495_bo0
ff_top_cp487_BLOCK := fft_framer
ff_top_cp487_TOP := tb_ff_top
ff_top_cp487_SRC := $(FF_TOP_SRC)
ff_top_cp487_FLAGS := -GCP_LEN=487
ff_top_cp495_bo0_BLOCK := fft_framer
ff_top_cp495_bo0_TOP := tb_ff_top
ff_top_cp495_bo0_SRC := $(FF_TOP_SRC)
ff_top_cp495_bo0_FLAGS := -GCP_LEN=495 -GCP_BACKOFF=0
SIM_TESTS += ff_top_abandon_cp487 ff_top_abandon_cp495_bo0
ff_top_abandon_cp487_BENCH := ff_top_cp487
ff_top_abandon_cp487_ARGS := +test=abandon
ff_top_abandon_cp495_bo0_BENCH := ff_top_cp495_bo0
ff_top_abandon_cp495_bo0_ARGS := +test=abandon
TESTS += ff_top_abandon_cp487 ff_top_abandon_cp495_bo0
BENCHES += ff_top_cps255
ff_top_cps255_BLOCK := fft_framer
ff_top_cps255_TOP := tb_ff_top
ff_top_cps255_SRC := $(FF_TOP_SRC)
ff_top_cps255_FLAGS := -GCLKS_PER_SAMPLE=255
SIM_TESTS += ff_top_gaps_cps255
ff_top_gaps_cps255_BENCH := ff_top_cps255
ff_top_gaps_cps255_ARGS := +test=gaps
TESTS += ff_top_gaps_cps255

# Joint test with volley_sync: its simulation sources, its DPI-C package and its C model
# join the block's own (volley_sync's sym_start_o, cfo_o, cfo_valid_o drive the framer).
BENCHES += ff_top_vs
ff_top_vs_BLOCK := fft_framer
ff_top_vs_TOP := tb_ff_top_vs
ff_top_vs_SRC := $(call flist,$(volley_sync_RTL_F)) $(call flist,$(volley_sync_SIM_F)) \
  tests/common/vsm_dpi_pkg.sv $(volley_sync_CSRC) tests/fft_framer/top/tb_ff_top_vs.sv
ff_top_vs_FLAGS := -CFLAGS -I$(CURDIR)/$(volley_sync_CINC)
SIM_TESTS += ff_top_vs
ff_top_vs_BENCH := ff_top_vs
TESTS += ff_top_vs

# ---------------------------------------------------------------- release checks
# Coverage (specification, fft_framer, "Verification", cover points): every bench of
# the block built with line, branch and user coverage and the cover modules bound into
# the units; the test plan's cover points and the exclusions with their reasons.
# Not yet in make coverage: the cover modules and points are written but no
# measured run of them has completed (README, known issues). Enable with
# COV_BLOCKS += fft_framer once a run passes.
fft_framer_COV_SV := $(sort $(wildcard tests/fft_framer/coverage/ff_cov_*.sv))
fft_framer_COV_POINTS := tests/fft_framer/coverage/cover_points.txt
fft_framer_COV_VLT := tests/fft_framer/coverage/exclusions.vlt
# Proofs (specification, fft_framer, "Proofs"): SymbiYosys k-induction, one per
# harness in tests/fft_framer/formal/, the framer's at four configurations.
FORMAL_PROOFS += ff_engine ff_out ff_derot ff_framer_cp128 ff_framer_cp487 \
  ff_framer_cp495_bo0 ff_framer_cp0
$(foreach p,ff_engine ff_out ff_derot ff_framer_cp128 ff_framer_cp487 ff_framer_cp495_bo0 \
  ff_framer_cp0,$(eval $(p)_BLOCK := fft_framer))
ff_engine_SBY := tests/fft_framer/formal/engine.sby
ff_out_SBY := tests/fft_framer/formal/out.sby
ff_derot_SBY := tests/fft_framer/formal/derot.sby
$(foreach t,cp128 cp487 cp495_bo0 cp0,$(eval ff_framer_$(t)_SBY := tests/fft_framer/formal/framer.sby)\
  $(eval ff_framer_$(t)_TASK := $(t)))
# Planted faults (deliberate test bugs), each run against the test named for it.
# Not yet in make mutants: 7 of the 30 rows have not been run and the two waived
# reset values are unproved (README, known issues). Enable with
# MUTANT_BLOCKS += fft_framer once every row is decided.
fft_framer_MUTANTS := tests/fft_framer/mutants/mutants.tsv
