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

# The framer with its loader, ring and derotator, at the default cp_len, at 0 and at
# the largest legal value (one build each).
FF_FRAMER_SRC := $(FF_TB_PKG) tests/fft_framer/unit/tb_ff_framer.sv
BENCHES += ff_unit_framer ff_unit_framer_cp0 ff_unit_framer_cp496
ff_unit_framer_BLOCK := fft_framer
ff_unit_framer_TOP := tb_ff_framer
ff_unit_framer_SRC := $(FF_FRAMER_SRC)
ff_unit_framer_cp0_BLOCK := fft_framer
ff_unit_framer_cp0_TOP := tb_ff_framer
ff_unit_framer_cp0_SRC := $(FF_FRAMER_SRC)
ff_unit_framer_cp0_FLAGS := -GCP_LEN=0
ff_unit_framer_cp496_BLOCK := fft_framer
ff_unit_framer_cp496_TOP := tb_ff_framer
ff_unit_framer_cp496_SRC := $(FF_FRAMER_SRC)
ff_unit_framer_cp496_FLAGS := -GCP_LEN=496
SIM_TESTS += ff_unit_framer ff_unit_framer_cp0 ff_unit_framer_cp496
ff_unit_framer_BENCH := ff_unit_framer
ff_unit_framer_cp0_BENCH := ff_unit_framer_cp0
ff_unit_framer_cp0_ARGS := +list=ff_unit_framer_cp0
ff_unit_framer_cp496_BENCH := ff_unit_framer_cp496
ff_unit_framer_cp496_ARGS := +list=ff_unit_framer_cp496
TESTS += ff_unit_framer ff_unit_framer_cp0 ff_unit_framer_cp496
# The back-off at its edges: cp_len + b = 488 + 8 = 496 puts reference 0 exactly at the
# deadline D = 2032 at the pulse (sent; one sample more and it is dropped, as at 496),
# and cp_len 5 below cp_backoff 16 gives b = min(16, 5) = 5.
BENCHES += ff_unit_framer_cp488 ff_unit_framer_cp5_bo16
ff_unit_framer_cp488_BLOCK := fft_framer
ff_unit_framer_cp488_TOP := tb_ff_framer
ff_unit_framer_cp488_SRC := $(FF_FRAMER_SRC)
ff_unit_framer_cp488_FLAGS := -GCP_LEN=488
ff_unit_framer_cp5_bo16_BLOCK := fft_framer
ff_unit_framer_cp5_bo16_TOP := tb_ff_framer
ff_unit_framer_cp5_bo16_SRC := $(FF_FRAMER_SRC)
ff_unit_framer_cp5_bo16_FLAGS := -GCP_LEN=5 -GCP_BACKOFF=16
SIM_TESTS += ff_unit_framer_cp488 ff_unit_framer_cp5_bo16
ff_unit_framer_cp488_BENCH := ff_unit_framer_cp488
ff_unit_framer_cp488_ARGS := +list=ff_unit_framer_cp488
ff_unit_framer_cp5_bo16_BENCH := ff_unit_framer_cp5_bo16
ff_unit_framer_cp5_bo16_ARGS := +list=ff_unit_framer_cp5_bo16
TESTS += ff_unit_framer_cp488 ff_unit_framer_cp5_bo16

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
