# Pulse positions follow the specification's Q.30 accumulator, events come
# in pulse order inside the frame, and each step is the drifted spacing plus
# gap within one sample. Reduced size: segments of one or two pulses, gaps
# below 16 chips and a drift of up to 2^25 so that slips fall within the
# short frame. The event buffer is cut from the design, so its room is free
# in every cycle, and so is the gap step multiplier, whose result is proved
# in mrm_sched_gapmul and assumed here whenever it is ready.
# prove: bounded at 13 cycles from reset. The reach task finds a slip at a
#   gap at step 11 and the end of a second segment after that slip at step
#   11, with segments of one pulse. Step 13 did not finish within two
#   minutes with either yices or abc bmc3, so the bound stops at 13.
# reach: the two cover points, within 13 cycles
[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 13
reach: mode cover
reach: depth 13

[engines]
prove: smtbmc yices
reach: smtbmc yices

[script]
read_slang -Iinclude --top mrm_sched_pos_formal fakeram7_128x64.v fakeram7_2048x39.v fakeram7_256x256.v fakeram7_256x32.v fakeram7_256x34.v fakeram7_64x21.v fakeram7_64x25.v fakeram7_64x256.v fakeram7_64x28.v fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v mrm_sim_regfile.v mrm_sim_sram.v mrm_ram_tiles.v mrm_ram_1r1w.v mrm_fifo.v mrm_sched_evbuf.v mrm_sched_gapmul.v mrm_sched_resid.v mrm_sched_jitter.v mrm_sched.v mrm_sched_pos_formal.sv
cutpoint mrm_sched_pos_formal/w:dut.room
cutpoint mrm_sched_pos_formal/w:dut.gapmul.ready mrm_sched_pos_formal/w:dut.gapmul.gap_step0 mrm_sched_pos_formal/w:dut.gapmul.gap_step1 mrm_sched_pos_formal/w:dut.gapmul.gap_step2
prep -top mrm_sched_pos_formal

[files]
include/mrm_defs.vh ../../rtl/include/mrm_defs.vh
include/mrm_span_defs.vh ../../rtl/include/mrm_span_defs.vh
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
../../rtl/sched/mrm_sched_gapmul.v
../../rtl/sched/mrm_sched_resid.v
../../rtl/sched/mrm_sched_jitter.v
../../rtl/sched/mrm_sched.v
mrm_sched_pos_formal.sv
