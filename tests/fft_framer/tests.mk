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
