# Correlator lanes and CIR banks as a hard block

override export DESIGN_NAME = mrm_corr_lanes
BLOCK_UNIT = mrm_corr
include $(dir $(lastword $(MAKEFILE_LIST)))../../block.mk

LANES := $(call unit_param,LANES,128)
WMAX := $(call unit_param,WMAX,1024)
override export VERILOG_TOP_PARAMS = LANES $(LANES) ROWS $(shell echo $$(($(WMAX) / $(LANES))))
