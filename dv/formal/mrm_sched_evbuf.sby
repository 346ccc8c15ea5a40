# The event buffer gives every written event exactly once and in order to
# each of its two readers, never overwrites an event that a reader still
# needs, and offers a written event to each reader within four cycles. The
# scrub that zeroes the RAM after a flush never falls behind the job's writes,
# and a RAM row leaves its read-back only after a read that reaches it.
# Small configuration: the buffer is 8 events deep (DEPTH = 8), its RAM is in
# flops and split into two rows of 4 for the read-back (FLOP_ROWS = 2), jobs
# have fewer than 200 events, and the producer issues when it sees room and
# writes two cycles later, as the scheduler does. The solver watches one
# event of its choice, so every event is covered.
# prove: k-induction at depth 4, so the result holds at any depth
# reach: a full buffer with a stalled producer at step 12, and a wrap of
#   each reader at step 20
[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 24

[engines]
smtbmc yices

[script]
read_slang -Iinclude --top mrm_sched_evbuf_formal fakeram7_128x64.v fakeram7_2048x39.v fakeram7_256x256.v fakeram7_256x32.v fakeram7_256x34.v fakeram7_64x21.v fakeram7_64x25.v fakeram7_64x256.v fakeram7_64x28.v fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v mrm_sim_regfile.v mrm_sim_sram.v  mrm_ram_tiles.v mrm_ram_1r1w.v mrm_fifo.v mrm_sched_evbuf.v mrm_sched_evbuf_formal.sv
prep -top mrm_sched_evbuf_formal

[files]
include/mrm_defs.vh ../../rtl/include/mrm_defs.vh
include/mrm_ram_macros.vh ../../rtl/include/mrm_ram_macros.vh
../../rtl/common/macros_sim/fakeram7_128x64.v
../../rtl/common/macros_sim/fakeram7_2048x39.v
../../rtl/common/macros_sim/fakeram7_256x256.v
../../rtl/common/macros_sim/fakeram7_256x32.v
../../rtl/common/macros_sim/fakeram7_256x34.v
../../rtl/common/macros_sim/fakeram7_64x21.v
../../rtl/common/macros_sim/fakeram7_64x25.v
../../rtl/common/macros_sim/fakeram7_64x256.v
../../rtl/common/macros_sim/fakeram7_64x28.v
../../rtl/common/macros_sim/fakeregfile_128x64.v
../../rtl/common/macros_sim/fakeregfile_32x46.v
../../rtl/common/macros_sim/fakeregfile_64x64.v
../../rtl/common/macros_sim/mrm_sim_regfile.v
../../rtl/common/macros_sim/mrm_sim_sram.v
../../rtl/common/mrm_ram_tiles.v
../../rtl/common/mrm_ram_1r1w.v
../../rtl/common/mrm_fifo.v
../../rtl/sched/mrm_sched_evbuf.v
mrm_sched_evbuf_formal.sv
