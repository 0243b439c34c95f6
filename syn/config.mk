# OpenROAD flow set-up of bz_gnss_top for ASAP7

BZ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
# A unit or a flow top in syn/ can be synthesized alone by giving its module
# as DESIGN_NAME, in which case it takes the unit constraints, which add the
# sample clock when the design has one. The small configuration's wrapper
# (bz_gnss_small) takes the top-level constraints.
export DESIGN_NAME ?= bz_gnss_top
ifeq ($(DESIGN_NAME),bz_gnss_top)
export DESIGN_NICKNAME = bz_gnss
export SDC_FILE = $(BZ_ROOT)/syn/constraints.sdc
else ifeq ($(DESIGN_NAME),bz_gnss_small)
export DESIGN_NICKNAME = bz_gnss_small
export SDC_FILE = $(BZ_ROOT)/syn/constraints.sdc
else
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(BZ_ROOT)/syn/unit.sdc
endif

export VERILOG_FILES = $(addprefix $(BZ_ROOT)/,$(filter %.sv %.v,$(shell cat $(BZ_ROOT)/rtl/bz_gnss.f)) \
                        lint/bz_gnss_small.sv) $(wildcard $(BZ_ROOT)/syn/*_small.sv)
export VERILOG_INCLUDE_DIRS = $(BZ_ROOT)/rtl/pkg

# The flow looks for a literal -period in the SDC to set the ABC target, and
# ours names its periods, so the core period is given here.
export ABC_CLOCK_PERIOD_IN_PS = 1667

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60

# Memory macros of the RAM wrappers
BZ_MACROS = fakeram7_256x32 fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(BZ_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(BZ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
