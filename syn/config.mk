# Serenje-PKA on IHP SG13G2 in the OpenROAD flow scripts
# DESIGN picks the top module (a unit can be built alone) and SIZE the build.

SJP_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))..)
SJP_RTL := $(SJP_ROOT)/rtl

DESIGN ?= sjp_top
SIZE ?= large

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = $(DESIGN)
export DESIGN_NICKNAME = $(DESIGN)_$(SIZE)

# sources and build parameters from the file lists
# The SRAM tiles are used by the RAM wrappers under SYNTHESIS only.
SJP_FILES = $(addprefix $(SJP_RTL)/,$(shell grep -E '\.s?v$$' $(SJP_RTL)/sjp.f))
export VERILOG_FILES = $(sort $(wildcard $(SJP_FILES) $(SJP_RTL)/mem/sjp_sram_*.v))
export VERILOG_INCLUDE_DIRS = $(SJP_RTL)/include
export VERILOG_TOP_PARAMS = $(shell sed -n 's/^-G\([A-Z_]*\)=\([0-9]*\)$$/\1 \2/p' $(SJP_RTL)/sjp_$(SIZE).f)
export SDC_FILE = $(SJP_ROOT)/syn/sjp.sdc

# synthesis
# We skip the generic ABC pass because it turns wide adders into ripple chains.
# The flow still maps through ABC against the cell library afterwards.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Read-only tables are mapped to logic before the RAM size check.
export SYNTH_CANONICALIZE_TCL = $(SJP_ROOT)/syn/canonicalize.tcl

# Every module over about 10,000 gates (the multiply-accumulate and reducer
# of a lane, a converter engine) keeps its own hierarchy, so ABC maps it
# alone. We map for area, because the speed script takes several times longer
# on the lane and converter arrays and the whole block would not finish within
# the hour.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 10000
export ABC_AREA = 1

# timing corners (1.08 V, 125 C and 1.32 V, -40 C)
export CORNERS = slow fast

# SRAM macros
# The RAM wrappers in rtl/mem tile every array over 4,096 bits from these
# under SYNTHESIS. The list holds every tile shape, used or not.
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS ?= \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_256x32_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist \
  RM_IHPSG13_2P_512x32_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_64x32_c2

export ADDITIONAL_LEFS += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_LIBS += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_TYP_LIBS += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_SLOW_LIBS += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# layout of one unit
# Each unit is laid out alone with the large build's parameters, so its
# settings are keyed by DESIGN here and every run shares this file and the SDC.
export PDN_TCL = $(SJP_ROOT)/syn/pdn.tcl
export MACRO_PLACE_HALO = 20 20
export MACRO_ROWS_HALO_X = 4
export MACRO_ROWS_HALO_Y = 4

# The macro placer puts the lane's SRAM macros along the bottom and left
# edges. Pins there would have to route around the macros, because Metal2 to
# Metal4 are blocked over them, so the pins are kept to the free edges.
ifeq ($(DESIGN),sjp_lane)
  export CORE_UTILIZATION = 45
  export PLACE_DENSITY = 0.62
  export PLACE_PINS_ARGS = -exclude bottom:* -exclude left:* -exclude top:0-760 \
    -exclude right:0-800
endif

# floorplan, placement and repair
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export HOLD_SLACK_MARGIN ?= 0.2
export SJP_MAX_BUFFER_PERCENT ?= 60
export PRE_CTS_TCL = $(SJP_ROOT)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SJP_ROOT)/syn/repair.tcl
export TNS_END_PERCENT ?= 100
