# The MF tables swap only at a frame boundary, the taps hold while a
# committed set waits, and a build ends within 16 cycles.
# prove: k-induction at depth 4, so the result holds at any depth
# reach: a commit, the whole 12-cycle build and a swap, found at step 16
[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 20

[engines]
smtbmc boolector

[script]
read_slang -Iinclude --top mrm_mf_swap_formal mrm_mf_tables.v mrm_mf_swap_formal.sv
prep -top mrm_mf_swap_formal

[files]
include/mrm_defs.vh ../../rtl/include/mrm_defs.vh
../../rtl/mf/mrm_mf_tables.v
mrm_mf_swap_formal.sv
