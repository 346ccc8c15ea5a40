# The gap step multiplier gives base + 2 * GAP * R of the operands taken at
# its start whenever it is ready, for gaps below 16 chips (GapLimit = 16, as
# in mrm_sched_pos, which assumes this result). Every iteration's partial
# step is checked.
# lane0, lane1, lane2: k-induction at depth 1 for one gap lane each, so the
#   result holds at any depth. One task for all three lanes had not
#   finished after six minutes.
# reach: a whole multiplication by 15, within 40 cycles
[tasks]
lane0
lane1
lane2
reach

[options]
lane0: mode prove
lane0: depth 1
lane1: mode prove
lane1: depth 1
lane2: mode prove
lane2: depth 1
reach: mode cover
reach: depth 40

[engines]
smtbmc yices

[script]
lane0: read_slang -Iinclude -G Lane=0 --top mrm_sched_gapmul_formal mrm_sched_gapmul.v mrm_sched_gapmul_formal.sv
lane1: read_slang -Iinclude -G Lane=1 --top mrm_sched_gapmul_formal mrm_sched_gapmul.v mrm_sched_gapmul_formal.sv
lane2: read_slang -Iinclude -G Lane=2 --top mrm_sched_gapmul_formal mrm_sched_gapmul.v mrm_sched_gapmul_formal.sv
reach: read_slang -Iinclude --top mrm_sched_gapmul_formal mrm_sched_gapmul.v mrm_sched_gapmul_formal.sv
prep -top mrm_sched_gapmul_formal

[files]
include/mrm_defs.vh ../../rtl/include/mrm_defs.vh
../../rtl/sched/mrm_sched_gapmul.v
mrm_sched_gapmul_formal.sv
