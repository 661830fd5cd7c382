# OpenROAD flow settings for chan_est on IHP SG13G2 with its SRAM macro.
# Use: make -f $FLOW_HOME/Makefile DESIGN_CONFIG=flow/chan_est/config.mk
export DESIGN_NAME = chan_est
export DESIGN_NICKNAME = chan_est
export PLATFORM = ihp-sg13g2

FLOW_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
ROOT_DIR := $(FLOW_DIR)../../
export VERILOG_FILES = $(addprefix $(ROOT_DIR),$(shell grep -v '^\s*\(//\|$$\)' $(ROOT_DIR)rtl/chan_est/chan_est.f))
export SDC_FILE = $(FLOW_DIR)constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

# The table and the copy buffer: one RM_IHPSG13_1P_512x64_c2_bm_bist
# (784.48 x 191.34 um). LEF, Liberty and GDS from the PDK (the platform has no
# 512x64 views, and its Liberty copies carry the max_capacitance unit error noted
# in flow/config.mk).
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_NAME = RM_IHPSG13_1P_512x64_c2_bm_bist
export ADDITIONAL_LEFS = $(SRAM_DIR)/lef/$(SRAM_NAME).lef
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM_NAME)_slow_1p08V_125C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM_NAME)_fast_1p32V_m55C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_DIR)/lib/$(SRAM_NAME)_typ_1p20V_25C.lib
export ADDITIONAL_GDS = $(SRAM_DIR)/gds/$(SRAM_NAME).gds
# The platform grid plus Metal5 stripes joining the macro's Metal4 supply pins.
export PDN_TCL = $(FLOW_DIR)pdn.tcl

# The macro (150,102 um^2 with 40,633 um^2 of halo, 784 um wide) and about
# 486,000 um^2 of standard cells after synthesis (eight multipliers, the
# divider, the pipeline registers; 2,000 flops): a 1,000 x 960 um core holds
# them at 66 % utilization (a 960 x 715 um core at 91 % left the macro placer
# without a solution). The flow's macro placer places the macro; the power ring
# wants 20 um inside the die.
export DIE_AREA = 0 0 1040 1000
export CORE_AREA = 20 20 1020 980
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 20 20
export USE_FILL = 1
export TNS_END_PERCENT = 100
# The same hold margin as volley_sync's flow: its routed netlist lost about
# 0.13 ns of hold at the fast corner on the macro pins.
export HOLD_SLACK_MARGIN = 0.2
