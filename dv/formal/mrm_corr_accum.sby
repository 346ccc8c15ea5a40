# Every sample updates exactly the right accumulators once, at LANES = 2
# and WMAX = 8.
# prove: bounded at 20 cycles from reset. The reach task finds a full
#   update of a later pulse at step 11, a four-row update at step 13 and a
#   finished frame with its one landing at step 14, so the bound leaves six
#   cycles past a whole frame. Each cycle past 20 roughly doubles the run time.
# reach: the three cover points, within 20 cycles
[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 20
reach: mode cover
reach: depth 20

[engines]
smtbmc yices

[script]
read_slang -Iinclude --top mrm_corr_accum_formal mrm_ram_1r1w.v mrm_corr_issue.v mrm_corr_window.v mrm_corr_bank.v mrm_corr_lanes.v mrm_corr.v mrm_corr_accum_formal.sv
prep -top mrm_corr_accum_formal
memory_map
opt -fast

[files]
include/mrm_defs.vh ../../rtl/include/mrm_defs.vh
include/mrm_ram_macros.vh ../../rtl/include/mrm_ram_macros.vh
../../rtl/common/mrm_ram_1r1w.v
../../rtl/corr/mrm_corr_issue.v
../../rtl/corr/mrm_corr_window.v
../../rtl/corr/mrm_corr_bank.v
../../rtl/corr/mrm_corr_lanes.v
../../rtl/corr/mrm_corr.v
mrm_corr_accum_formal.sv
