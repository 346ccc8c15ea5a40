# Matched filter with its four lanes as hard blocks

export DESIGN_NAME = mrm_mf
export BLOCKS = mrm_mf_lane
include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
