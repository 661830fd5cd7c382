# OpenROAD flow settings for fft_framer on IHP SG13G2 with its SRAM macros.
# Use: make -f $FLOW_HOME/Makefile DESIGN_CONFIG=flow/fft_framer/config.mk
export DESIGN_NAME = fft_framer
export DESIGN_NICKNAME = fft_framer
export PLATFORM = ihp-sg13g2

FLOW_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
ROOT_DIR := $(FLOW_DIR)../../
export VERILOG_FILES = $(addprefix $(ROOT_DIR),$(shell grep -v '^\s*\(//\|$$\)' $(ROOT_DIR)rtl/fft_framer/fft_framer.f))
export SDC_FILE = $(FLOW_DIR)constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

# The ring: one RM_IHPSG13_1P_1024x64_c2_bm_bist (784.48 x 336.46 um); the two
# window buffers: four RM_IHPSG13_1P_256x32_c2_bm_bist (416.64 x 118.78 um).
# LEF, Liberty and GDS all from the PDK (the platform has no 256x32 views, and
# its Liberty copies carry the max_capacitance unit error noted in
# flow/config.mk).
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
RING_SRAM = RM_IHPSG13_1P_1024x64_c2_bm_bist
BANK_SRAM = RM_IHPSG13_1P_256x32_c2_bm_bist
export ADDITIONAL_LEFS = $(SRAM_DIR)/lef/$(RING_SRAM).lef $(SRAM_DIR)/lef/$(BANK_SRAM).lef
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(RING_SRAM)_slow_1p08V_125C.lib \
  $(SRAM_DIR)/lib/$(BANK_SRAM)_slow_1p08V_125C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(RING_SRAM)_fast_1p32V_m55C.lib \
  $(SRAM_DIR)/lib/$(BANK_SRAM)_fast_1p32V_m55C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_DIR)/lib/$(RING_SRAM)_typ_1p20V_25C.lib \
  $(SRAM_DIR)/lib/$(BANK_SRAM)_typ_1p20V_25C.lib
export ADDITIONAL_GDS = $(SRAM_DIR)/gds/$(RING_SRAM).gds $(SRAM_DIR)/gds/$(BANK_SRAM).gds
# The platform grid plus Metal5 stripes joining the macros' Metal4 supply pins.
export PDN_TCL = $(FLOW_DIR)pdn.tcl

# Five macros (461,900 um^2) and the logic (six multipliers, the butterfly and
# rotator pipelines, about 150,000 um^2 estimated); the flow's macro placer
# places them. The power ring wants 20 um inside the die.
export DIE_AREA = 0 0 1200 1200
export CORE_AREA = 20 20 1180 1180
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 20 20
export USE_FILL = 1
export TNS_END_PERCENT = 100
# The same hold margin as volley_sync's flow: its routed netlist lost about
# 0.13 ns of hold at the fast corner on the macro pins.
export HOLD_SLACK_MARGIN = 0.2
