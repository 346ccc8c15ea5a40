# Matched-filter lane as a hard block

override export DESIGN_NAME = mrm_mf_lane
BLOCK_UNIT = mrm_mf
include $(dir $(lastword $(MAKEFILE_LIST)))../../block.mk

# The lane has no parameters
override export VERILOG_TOP_PARAMS =
