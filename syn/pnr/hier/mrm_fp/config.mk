# First-path unit with its reader, energy lanes, floor, peak, edge and fit as hard blocks

export DESIGN_NAME = mrm_fp
export BLOCKS = mrm_fp_reader mrm_fp_energy mrm_fp_floor mrm_fp_peak mrm_fp_edge mrm_fp_fit
include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
