# =============================================================================
# config.mk : OpenROAD flow settings for ASAP7
# =============================================================================

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

# =============================================================================
# Design
# =============================================================================

export PLATFORM            = asap7
# The layout of one unit sets DESIGN_NAME and VERILOG_TOP_PARAMS from make
export DESIGN_NAME        ?= csw_top
export DESIGN_NICKNAME    ?= $(DESIGN_NAME)

export VERILOG_FILES       = $(addprefix $(RTL_DIR)/,$(filter %.sv,$(file < $(RTL_DIR)/csw.f)))
export VERILOG_DEFINES    += -DCSW_ASAP7_MACROS
export SDC_FILE            = $(SYN_DIR)/constraints.sdc

# =============================================================================
# Synthesis
# =============================================================================

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc

# The platform adder map is left out, so Yosys maps adders itself
export ADDER_MAP_FILE      =

# =============================================================================
# Macros and corners
# =============================================================================

export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                             $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export GDS_ALLOW_EMPTY     = fake.*

# =============================================================================
# Floorplan
# =============================================================================

export CORE_UTILIZATION    = 40
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.60
# A halo of 2 um left a channel between macros that the power grid could not
# strap (PDN-0179) in the default build, so the macros are kept 5 um apart
export MACRO_PLACE_HALO    = 5 5

# A unit laid out alone has far more ports for its area than the whole
# design (csw_err needs 1,686 pins on a 144 um edge), so pins use two layer
# pairs
export IO_PLACER_H         = M4 M6
export IO_PLACER_V         = M5 M7

# A unit whose port paths need its pins kept together has its own pin
# constraints (pins_<unit>.tcl)
export IO_CONSTRAINTS      = $(wildcard $(SYN_DIR)/pins_$(DESIGN_NICKNAME).tcl)
