# OpenROAD-flow-scripts configuration for ASAP7
#
# The project Makefile sets DESIGN_NAME, DESIGN_LIST and, for the reduced-size
# layout, VERILOG_TOP_PARAMS as "NAME value NAME value".

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME ?= mrm_inline
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export DESIGN_LIST ?= $(PROJECT_DIR)/rtl/inline.f
export VERILOG_FILES := $(shell python3 $(PROJECT_DIR)/scripts/flist.py $(DESIGN_LIST))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl/include
export SDC_FILE = $(PROJECT_DIR)/syn/pnr/constraint.sdc

# Synthesis front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Corners, slow first
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros that the RAM wrappers can place
MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 fakeram7_256x32 \
	fakeram7_256x34 fakeram7_2048x39 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 35
export PLACE_DENSITY ?= 0.55

# Hold is repaired on estimated parasitics before detailed routing, so keep
# a margin (ps) that the routed wires may take
export HOLD_SLACK_MARGIN ?= 40
export NUM_CORES ?= $(shell nproc)
