# Bounded proof that every sample updates exactly the right accumulators
# once, 24 cycles deep from reset, at LANES = 2 and WMAX = 8
[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 24
reach: mode cover
reach: depth 24

[engines]
smtbmc yices

[script]
read_slang -Iinclude --top mrm_corr_accum_formal mrm_ram_1r1w.v mrm_corr_issue.v mrm_corr_window.v mrm_corr_lanes.v mrm_corr.v mrm_corr_accum_formal.sv
prep -top mrm_corr_accum_formal
memory_map
opt -fast

[files]
include/mrm_defs.vh ../../rtl/include/mrm_defs.vh
../../rtl/common/mrm_ram_1r1w.v
../../rtl/corr/mrm_corr_issue.v
../../rtl/corr/mrm_corr_window.v
../../rtl/corr/mrm_corr_lanes.v
../../rtl/corr/mrm_corr.v
mrm_corr_accum_formal.sv
