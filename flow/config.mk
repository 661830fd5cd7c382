# OpenROAD flow settings for volley_sync on IHP SG13G2 with its SRAM macro.
# Use: make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk
export DESIGN_NAME = volley_sync
export DESIGN_NICKNAME = volley_sync
export PLATFORM = ihp-sg13g2

FLOW_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export VERILOG_FILES = $(addprefix $(FLOW_DIR)../,$(shell grep -v '^\s*\(//\|$$\)' $(FLOW_DIR)../rtl/volley_sync.f))
export SDC_FILE = $(FLOW_DIR)constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

# The ring: one RM_IHPSG13_1P_2048x64_c2_bm_bist (626.70 x 784.48 um).
SRAM_NAME = RM_IHPSG13_1P_2048x64_c2_bm_bist
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/$(SRAM_NAME).lef
export ADDITIONAL_SLOW_LIBS = $(PLATFORM_DIR)/lib/$(SRAM_NAME)_slow_1p08V_125C.lib
export ADDITIONAL_FAST_LIBS = $(PLATFORM_DIR)/lib/$(SRAM_NAME)_fast_1p32V_m55C.lib
export ADDITIONAL_TYP_LIBS = $(PLATFORM_DIR)/lib/$(SRAM_NAME)_typ_1p20V_25C.lib
export ADDITIONAL_GDS = $(PLATFORM_DIR)/gds/$(SRAM_NAME).gds

# Macro plus a few thousand cells; the power ring wants 20 um inside the die.
export DIE_AREA = 0 0 1100 1100
export CORE_AREA = 20 20 1080 1080
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 20 20
export USE_FILL = 1
export TNS_END_PERCENT = 100
