# Correlator CIR bank as a hard block
#
# The bank is the repeated slice of mrm_corr_lanes, one per 16 lanes, but the
# lanes' adders and forward register sit outside it. It is not one of the
# unit's BLOCKS and runs alone with PNR_BLOCKS=mrm_corr_bank.

override export DESIGN_NAME = mrm_corr_bank
BLOCK_UNIT = mrm_corr
include $(dir $(lastword $(MAKEFILE_LIST)))../../block.mk

# Hold one row of 16 lanes, or of every lane below 16, per word
LANES := $(call unit_param,LANES,128)
WMAX := $(call unit_param,WMAX,1024)
BANK_LANES := $(shell echo $$(($(LANES) < 16 ? $(LANES) : 16)))
override export VERILOG_TOP_PARAMS = ROWS $(shell echo $$(($(WMAX) / $(LANES)))) \
	WIDTH $(shell echo $$(($(BANK_LANES) * 52)))
