# Correlator task issue as a hard block

override export DESIGN_NAME = mrm_corr_issue
BLOCK_UNIT = mrm_corr
include $(dir $(lastword $(MAKEFILE_LIST)))../../block.mk

# Give the issue logic one start copy per 16 lanes, as the correlator does
LANES := $(call unit_param,LANES,128)
WMAX := $(call unit_param,WMAX,1024)
SWIN := $(call unit_param,SWIN,256)
OPEN := $(call unit_param,OPEN,128)
COPIES := $(shell echo $$(($(LANES) >= 16 ? $(LANES) / 16 : 1)))
override export VERILOG_TOP_PARAMS = LANES $(LANES) ROWS $(shell echo $$(($(WMAX) / $(LANES)))) \
	OPEN $(OPEN) SWIN $(SWIN) COPIES $(COPIES)
