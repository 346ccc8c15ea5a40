# Bounded proof that the MF tables swap only at a frame boundary, 30 cycles
# deep from reset, which covers a commit, a whole build and a swap
[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 30
reach: mode cover
reach: depth 30

[engines]
smtbmc boolector

[script]
read_slang -Iinclude --top mrm_mf_swap_formal mrm_mf_tables.v mrm_mf_swap_formal.sv
prep -top mrm_mf_swap_formal

[files]
include/mrm_defs.vh ../../rtl/include/mrm_defs.vh
../../rtl/mf/mrm_mf_tables.v
mrm_mf_swap_formal.sv
