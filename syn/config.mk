# Block layout on IHP SG13G2

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM        = ihp-sg13g2
export DESIGN_NAME     ?= mvr_top
export DESIGN_NICKNAME ?= mildura_vr

# Netlist from synthesis, constraints shared with it
export SYNTH_NETLIST_FILES ?=
export VERILOG_FILES       ?= $(SYNTH_NETLIST_FILES)
export SDC_FILE            = $(SYN_DIR)constraints.sdc

# Reset cut for synthesis and the floorplan only
export POST_FLOORPLAN_TCL  = $(SYN_DIR)reset_timing.tcl

# Slack of each corner and unrouted nets, for the layout summary
export POST_FINAL_REPORT_TCL = $(SYN_DIR)corner_report.tcl

# SRAM macros that the RAM wrapper can map to
SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = \
  RM_IHPSG13_1P_256x32_c2_bm_bist \
  RM_IHPSG13_1P_256x48_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_1P_4096x16_c3_bm_bist \
  RM_IHPSG13_1P_8192x32_c4 \
  RM_IHPSG13_2P_64x32_c2 \
  RM_IHPSG13_2P_256x16_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_512x16_c2_bm_bist \
  RM_IHPSG13_2P_512x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x16_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist

export ADDITIONAL_LEFS      += $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS += $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  += $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS       += $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)

# Timing corners, 1.08 V at 125 C and 1.32 V at -40 C
export CORNERS = slow fast
export HOLD_SLACK_MARGIN  = 0.2
export SETUP_SLACK_MARGIN = 0.0
export TNS_END_PERCENT    = 100

# Floorplan and power grid
# At 35% utilization the smallest units get a core too narrow for the TopMetal1 straps
# (42 um for rr_arb_8), so those get a fixed core. Units with more ports than a 35% core
# has pin positions (3,867 for axi_shared) get a 25% core and pins on two layers of each
# direction, two tracks apart. Pins on neighbouring tracks of one layer leave the router
# too little room at the die's edge for the vias and jogs that reach them.
SMALL_UNITS     = rr_arb_8
PIN_BOUND_UNITS = axi_shared
ifneq ($(filter $(FLOW_VARIANT),$(SMALL_UNITS)),)
export DIE_AREA  = 0 0 130 130
export CORE_AREA = 17.5 17.5 112.5 112.5
else ifneq ($(filter $(FLOW_VARIANT),$(PIN_BOUND_UNITS)),)
export CORE_UTILIZATION = 25
export IO_PLACER_H      = Metal3 Metal5
export IO_PLACER_V      = Metal2 Metal4
else
export CORE_UTILIZATION ?= 35
endif
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO ?= 40 40
export PDN_TCL          = $(SYN_DIR)pdn.tcl

# Decap cells break rule M1.b of the kit's DRC, so fill with filler cells alone
export USE_FILL   = 1
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
