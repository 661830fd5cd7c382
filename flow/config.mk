# OpenROAD flow settings for volley_sync on IHP SG13G2 with its SRAM macro.
# Use: make pnr (the flow's Makefile with DESIGN_CONFIG set to this file).
export DESIGN_NAME = volley_sync
export DESIGN_NICKNAME = volley_sync
export PLATFORM = ihp-sg13g2

FLOW_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export VERILOG_FILES = $(addprefix $(FLOW_DIR)../,$(shell grep -v '^\s*\(//\|$$\)' $(FLOW_DIR)../rtl/volley_sync.f))
export SDC_FILE = $(FLOW_DIR)constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

# The ring: one RM_IHPSG13_1P_2048x64_c2_bm_bist (784.48 um wide, 626.70 um tall).
SRAM_NAME = RM_IHPSG13_1P_2048x64_c2_bm_bist
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/$(SRAM_NAME).lef
# Liberty from the PDK: the platform's copies give A_DOUT a max_capacitance of
# 6.4e-14 pF (farads written in a pF library), which stops the resizer
# (RSZ-0169); the PDK's give 0.064 pF and are otherwise the same.
SRAM_LIB_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
export ADDITIONAL_SLOW_LIBS = $(SRAM_LIB_DIR)/$(SRAM_NAME)_slow_1p08V_125C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_LIB_DIR)/$(SRAM_NAME)_fast_1p32V_m55C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_LIB_DIR)/$(SRAM_NAME)_typ_1p20V_25C.lib
export ADDITIONAL_GDS = $(PLATFORM_DIR)/gds/$(SRAM_NAME).gds
# The platform grid plus Metal5 stripes joining the macro's Metal4 supply pins.
export PDN_TCL = $(FLOW_DIR)pdn.tcl

# The macro (784 x 627 um) and about 200,000 um2 of standard cells; the power
# ring wants 20 um inside the die. The macro sits in the core's top-left corner
# (flow/macro_place.tcl), the logic in the band below and beside it.
export DIE_AREA = 0 0 1000 1000
export CORE_AREA = 20 20 980 980
export MACRO_PLACEMENT_TCL = $(FLOW_DIR)macro_place.tcl
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 20 20
export USE_FILL = 1
export TNS_END_PERCENT = 100
# Hold is repaired on placement and global-route parasitics; the routed,
# extracted netlist loses about 0.13 ns at the fast corner (macro A_DIN/A_ADDR
# and short flop-to-flop paths), so repair with that much margin and more.
export HOLD_SLACK_MARGIN = 0.2
# The macro's A_DOUT pins have a max_capacitance of 0.064 pF; detailed routing
# lengthened one of their nets past it (0.076 pF) after the global-route repair,
# so that repair aims 20 % below each limit.
export CAP_MARGIN = 20
