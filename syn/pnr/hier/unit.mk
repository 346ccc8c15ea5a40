# Settings shared by every unit laid out with hard blocks
#
# A unit's config.mk sets DESIGN_NAME and BLOCKS and then includes this file.
# Each block has its own folder beside the unit's config.mk.

HIER_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NICKNAME = $(DESIGN_NAME)

include $(HIER_DIR)/../config.mk

# Read the unit's own logic, which the pnr-hier target writes with
# unit_glue.py before the unit runs. Its block instances carry no
# parameters, because Yosys checks every parameter that slang puts on a
# black-box instance against the block's Liberty model, which has none. The
# unit's parameters are applied there, so none are given here.
export VERILOG_FILES = $(WORK_HOME)/glue/$(DESIGN_NAME).v
override export VERILOG_TOP_PARAMS =

# Leave room outside the core for the M5 and M6 ring of the platform's
# BLOCKS_grid_strategy.tcl, which takes about 1.7 um and does not fit in the
# default 1 um margin (PDN-0351)
export CORE_MARGIN = 2

# Leave routing room around the blocks. Over a block only M6 and M7 are
# free, and at 35% with a 2 um halo the block pins and the unit's ports met
# there and global routing overflowed on M6 (GRT-0116).
export CORE_UTILIZATION = 20
export MACRO_PLACE_HALO = 10 10

export FASTROUTE_TCL = $(HIER_DIR)/unit_fastroute.tcl

# Let global routing end with overflow and leave the decision to detailed
# routing, whose DRC count the layout is judged by. The overflow is in the
# open M6 and M7 over the blocks, which the detailed router can use.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose \
	-allow_congestion

MACRO_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Read each block's own model at each corner. The flow adds the blocks'
# _typ models to ADDITIONAL_LIBS after this file, and synthesis reads them
# there, so the corner lists are written out here instead.
BLOCK_RESULTS = $(foreach block,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(block)/$(FLOW_VARIANT)/$(block))
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(MACRO_LIBS) $(addsuffix _WC.lib,$(BLOCK_RESULTS))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(MACRO_LIBS) $(addsuffix _BC.lib,$(BLOCK_RESULTS))
