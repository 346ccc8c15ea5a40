# Correlator with its lanes, sample window and task issue as hard blocks

export DESIGN_NAME = mrm_corr
export BLOCKS = mrm_corr_lanes mrm_corr_window mrm_corr_issue
include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
