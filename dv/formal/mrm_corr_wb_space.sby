# Two write-back rows of the correlator are never closer than LANES /
# MRM_FP_PAR cycles. Every input, the event stream among them, and every
# reset after the first cycle is free. The sample window and the CIR banks
# are cut from the design, so their outputs are free too. OPEN = 4 and the
# sample indices are 10 bits wide.
# prove: LANES = 16, WMAX = 64 (four rows, 4 cycles), SWIN = 32, PDR,
#   unbounded
# prove_l128: LANES = 128, WMAX = 256 (two rows, the full 32 cycles),
#   SWIN = 256, PDR, unbounded. Eight rows at LANES = 128 (WMAX = 1,024)
#   did not finish, and PDR was stopped at frame 39 after 15 minutes.
# reach: at the size of prove, the hold meeting a ready write-back task,
#   and a held row written back exactly 4 cycles after the row before
[tasks]
prove
prove_l128
reach

[options]
prove: mode prove
prove_l128: mode prove
reach: mode cover
reach: depth 30

[engines]
prove: abc pdr
prove_l128: abc pdr
reach: smtbmc yices

[script]
prove: read_slang -Iinclude --top mrm_corr_wb_space_formal --blackboxed-module mrm_corr_window --blackboxed-module mrm_corr_bank fakeram7_128x64.v fakeram7_2048x39.v fakeram7_256x256.v fakeram7_256x32.v fakeram7_256x34.v fakeram7_64x21.v fakeram7_64x25.v fakeram7_64x256.v fakeram7_64x28.v fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v mrm_sim_regfile.v mrm_sim_sram.v mrm_ram_tiles.v mrm_ram_1r1w.v mrm_corr_issue.v mrm_corr_window.v mrm_corr_bank.v mrm_corr_lanes.v mrm_corr.v mrm_corr_wb_space_formal.sv
reach: read_slang -Iinclude --top mrm_corr_wb_space_formal --blackboxed-module mrm_corr_window --blackboxed-module mrm_corr_bank fakeram7_128x64.v fakeram7_2048x39.v fakeram7_256x256.v fakeram7_256x32.v fakeram7_256x34.v fakeram7_64x21.v fakeram7_64x25.v fakeram7_64x256.v fakeram7_64x28.v fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v mrm_sim_regfile.v mrm_sim_sram.v mrm_ram_tiles.v mrm_ram_1r1w.v mrm_corr_issue.v mrm_corr_window.v mrm_corr_bank.v mrm_corr_lanes.v mrm_corr.v mrm_corr_wb_space_formal.sv
prove_l128: read_slang -Iinclude -G Lanes=128 -G Wmax=256 -G Swin=256 --top mrm_corr_wb_space_formal --blackboxed-module mrm_corr_window --blackboxed-module mrm_corr_bank fakeram7_128x64.v fakeram7_2048x39.v fakeram7_256x256.v fakeram7_256x32.v fakeram7_256x34.v fakeram7_64x21.v fakeram7_64x25.v fakeram7_64x256.v fakeram7_64x28.v fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v mrm_sim_regfile.v mrm_sim_sram.v mrm_ram_tiles.v mrm_ram_1r1w.v mrm_corr_issue.v mrm_corr_window.v mrm_corr_bank.v mrm_corr_lanes.v mrm_corr.v mrm_corr_wb_space_formal.sv
cutpoint -blackbox
prep -top mrm_corr_wb_space_formal
memory_map
opt -fast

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
../../rtl/corr/mrm_corr_issue.v
../../rtl/corr/mrm_corr_window.v
../../rtl/corr/mrm_corr_bank.v
../../rtl/corr/mrm_corr_lanes.v
../../rtl/corr/mrm_corr.v
mrm_corr_wb_space_formal.sv
