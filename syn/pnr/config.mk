# =============================================================================
# config.mk : flow settings shared by every layout unit
# =============================================================================
# usage: make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr/config.mk PNR_UNIT=unit

SX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
include $(SX_ROOT)/syn/pnr/units.mk

ifeq ($($(PNR_UNIT)_TOP),)
  $(error PNR_UNIT '$(PNR_UNIT)' is not listed in syn/pnr/units.mk)
endif

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME          = $($(PNR_UNIT)_TOP)
export DESIGN_NICKNAME      = $(PNR_UNIT)
export VERILOG_FILES        = $(addprefix $(SX_ROOT)/rtl/,$($(PNR_UNIT)_FILES))
export VERILOG_INCLUDE_DIRS = $(SX_ROOT)/rtl/include $(SX_ROOT)/rtl/tables
export VERILOG_TOP_PARAMS   = $($(PNR_UNIT)_PARAMS)
export SDC_FILE             = $(SX_ROOT)/syn/pnr/$(or $($(PNR_UNIT)_SDC),sx.sdc)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Yosys infers the GF tables of the decoder as read-only memories and maps
# them to logic. A unit that holds them sets its own limit with ROM_BITS.
ifneq ($($(PNR_UNIT)_ROM_BITS),)
  export SYNTH_MEMORY_MAX_BITS = $($(PNR_UNIT)_ROM_BITS)
endif

# -----------------------------------------------------------------------------
# Platform macros
# -----------------------------------------------------------------------------
SX_MACROS = fakeram7_64x256 fakeram7_256x256 fakeregfile_128x64 \
            fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach m,$(SX_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = $(or $($(PNR_UNIT)_HALO),2 2)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  = $($(PNR_UNIT)_UTIL)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# -----------------------------------------------------------------------------
# Timing repair and reports
# -----------------------------------------------------------------------------
export SKIP_INCREMENTAL_REPAIR ?= 0

# Timing repair stops at a share of the instance count in buffers. A unit
# whose hold repair needs more sets BUFFER_PERCENT, which is passed to
# repair_timing in the clock tree and global routing stages.
ifneq ($($(PNR_UNIT)_BUFFER_PERCENT),)
  export SX_MAX_BUFFER_PERCENT = $($(PNR_UNIT)_BUFFER_PERCENT)
  export PRE_CTS_TCL           = $(SX_ROOT)/syn/pnr/buffers.tcl
  export PRE_GLOBAL_ROUTE_TCL  = $(SX_ROOT)/syn/pnr/buffers.tcl
endif

# Hold repair aims at zero slack on estimated parasitics. A unit whose hold
# slack drops below zero once the routed parasitics are extracted sets
# HOLD_MARGIN, a positive repair target in ps, so the repair leaves room for
# that drift.
ifneq ($($(PNR_UNIT)_HOLD_MARGIN),)
  export HOLD_SLACK_MARGIN = $($(PNR_UNIT)_HOLD_MARGIN)
endif

export POST_FINAL_REPORT_TCL    = $(SX_ROOT)/syn/pnr/corners.tcl
