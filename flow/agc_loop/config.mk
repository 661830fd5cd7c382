# OpenROAD flow settings for agc_loop on IHP SG13G2 (standard cells only, no macro).
# Use: make -f $FLOW_HOME/Makefile DESIGN_CONFIG=flow/agc_loop/config.mk
export DESIGN_NAME = agc_loop
export DESIGN_NICKNAME = agc_loop
export PLATFORM = ihp-sg13g2

FLOW_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export VERILOG_FILES = $(addprefix $(FLOW_DIR)../../,$(shell grep -v '^\s*\(//\|$$\)' $(FLOW_DIR)../../rtl/agc_loop/agc_loop.f))
export SDC_FILE = $(FLOW_DIR)constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

# About 43,500 um2 of cells after synthesis (the multiplier is about a quarter of
# it); a 270 um core holds them at about 60 % utilization. The power ring wants
# the core 20 um inside the die.
export DIE_AREA = 0 0 310 310
export CORE_AREA = 20 20 290 290
export PLACE_DENSITY = 0.60
export USE_FILL = 1
export TNS_END_PERCENT = 100
# Same hold margin as volley_sync: the routed, extracted netlist loses about
# 0.13 ns of hold at the fast corner against the global-route estimate.
export HOLD_SLACK_MARGIN = 0.2
