# First-path template fit as a hard block

override export DESIGN_NAME = mrm_fp_fit
BLOCK_UNIT = mrm_fp
include $(dir $(lastword $(MAKEFILE_LIST)))../../block.mk

# Address the energy RAM by words of four lags, as the unit does
WMAX := $(call unit_param,WMAX,1024)
WORD_W := $(call clog2,$(shell echo $$(($(WMAX) / 4))))
override export VERILOG_TOP_PARAMS = WORD_W $(WORD_W)
