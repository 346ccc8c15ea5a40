# Fit templates swap only at a frame boundary. The solver watches one table
# word at an address of its choice, so every word is covered.
# prove: k-induction at depth 4, so the result holds at any depth
# reach: a commit, the whole 130-cycle build, a swap and the new read data,
#   found within 140 cycles from reset
[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 140

[engines]
smtbmc yices

[script]
read_slang -Iinclude --top mrm_fp_swap_formal fakeram7_128x64.v fakeram7_2048x39.v fakeram7_256x256.v fakeram7_256x32.v fakeram7_256x34.v fakeram7_64x21.v fakeram7_64x25.v fakeram7_64x256.v fakeram7_64x28.v fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v mrm_sim_regfile.v mrm_sim_sram.v mrm_ram_tiles.v mrm_ram_1r1w.v mrm_fp_tpl.v mrm_fp_swap_formal.sv
prep -top mrm_fp_swap_formal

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
../../rtl/fp/mrm_fp_tpl.v
mrm_fp_swap_formal.sv
