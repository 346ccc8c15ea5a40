# Settings shared by every hard block
#
# A block's config.mk sets DESIGN_NAME and BLOCK_UNIT, includes this file and
# then sets VERILOG_TOP_PARAMS. UNIT_PARAMS holds the unit's parameter
# overrides as "NAME value ...", from which the block's own are derived.

HIER_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Look up one of the unit's parameters, or its default
unit_param = $(or $(shell echo '$(UNIT_PARAMS)' | \
	awk '{for (i = 1; i < NF; i += 2) if ($$i == "$(1)") print $$(i + 1)}'),$(2))

# Ceiling of the base-2 logarithm, as $clog2 gives it
clog2 = $(shell awk 'BEGIN {w = 0; while (2 ^ w < $(1) + 0) w++; print w}')

# Name the work folders as the unit's BLOCKS rule expects them
override export DESIGN_NICKNAME = $(BLOCK_UNIT)_$(DESIGN_NAME)

include $(HIER_DIR)/../config.mk

export SDC_FILE = $(HIER_DIR)/block.sdc

# Bring the power grid out on M5, where the unit's grid lands on it
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# Route no higher than M5. The abstract obstructs every layer that the block
# uses, and the unit's M6 straps must reach the block's M5 grid through it,
# so a block routed on M6 or M7 stops the unit's grid (PDN-0006).
export MAX_ROUTING_LAYER = M5
