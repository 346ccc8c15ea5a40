# Correlator sample window as a hard block

override export DESIGN_NAME = mrm_corr_window
BLOCK_UNIT = mrm_corr
include $(dir $(lastword $(MAKEFILE_LIST)))../../block.mk

# Give the window one start copy per 16 lanes, as the correlator does
LANES := $(call unit_param,LANES,128)
SWIN := $(call unit_param,SWIN,256)
COPIES := $(shell echo $$(($(LANES) >= 16 ? $(LANES) / 16 : 1)))
override export VERILOG_TOP_PARAMS = LANES $(LANES) SWIN $(SWIN) COPIES $(COPIES)
