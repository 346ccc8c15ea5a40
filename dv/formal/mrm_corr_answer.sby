# The correlator answers an fp row read only two cycles after fp's request,
# with the requested row, at LANES = 2 and WMAX = 8. Every input and every
# reset after the first cycle is free.
# prove: k-induction at depth 5, so the result holds at any depth
# reach: an answer to fp
[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 5
reach: mode cover
reach: depth 6

[engines]
smtbmc yices

[script]
read_slang -Iinclude --top mrm_corr_answer_formal mrm_ram_1r1w.v mrm_corr_issue.v mrm_corr_window.v mrm_corr_bank.v mrm_corr_lanes.v mrm_corr.v mrm_corr_answer_formal.sv
prep -top mrm_corr_answer_formal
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
mrm_corr_answer_formal.sv
