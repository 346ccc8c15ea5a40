# The fp reader and the span pass share the row read port at full size
# (LANES = 128, WMAX = 1,024). A row never lands on a busy row buffer of the
# reader, no row is requested in a cycle that loads a row, and the reader
# asks for none while its own read is outstanding. The reader and the span pass never request
# in the same cycle, the reader never loads an answer to a span read, and
# the span pass never takes an answer to a reader read.
# The energy RAM, edge search, fit and templates are cut from the design,
# so their outputs are free in every cycle. The energy lanes, floor and peak
# are kept, because a free last word or a free end of pass would let the
# span scan start or end before the reader has its last row. Write-back
# rows come at least LANES / MRM_FP_PAR = 32 cycles apart
# (mrm_corr_wb_space), read answers come two cycles after fp's request or
# not at all (mrm_corr_answer), seq_arm rises only for a WINDOW that passed
# validation and the descriptor holds while a job is armed. cor_done and
# resets are free.
# prove: PDR, unbounded, with no helper invariants
# reach: a write-back row loaded in the last group cycle of the row before
#   (step 35) and a second row read in a final pass (step 41)
[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 60

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -Iinclude -Ifp --top mrm_fp_rows_formal --blackboxed-module mrm_ram_1r1w --blackboxed-module mrm_fp_edge --blackboxed-module mrm_fp_fit --blackboxed-module mrm_fp_tpl fakeram7_128x64.v fakeram7_2048x39.v fakeram7_256x256.v fakeram7_256x32.v fakeram7_256x34.v fakeram7_64x21.v fakeram7_64x25.v fakeram7_64x256.v fakeram7_64x28.v fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v mrm_sim_regfile.v mrm_sim_sram.v mrm_fp_energy.v mrm_ram_tiles.v mrm_ram_1r1w.v mrm_fp_floor.v mrm_fp_peak.v mrm_fp_search.v mrm_fp_edge.v mrm_fp_divider.v mrm_fp_fit.v mrm_fp_tpl.v mrm_fp_reader.v mrm_fifo.v mrm_fp_span.v mrm_fp.v mrm_fp_rows_formal.sv
cutpoint -blackbox
prep -top mrm_fp_rows_formal
memory_map
techmap t:$shiftx
setundef -anyseq
opt -fast

[files]
include/mrm_defs.vh ../../rtl/include/mrm_defs.vh
include/mrm_ram_macros.vh ../../rtl/include/mrm_ram_macros.vh
include/mrm_span_defs.vh ../../rtl/include/mrm_span_defs.vh
fp/mrm_fp_defs.vh ../../rtl/fp/mrm_fp_defs.vh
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
../../rtl/fp/mrm_fp_energy.v
../../rtl/common/mrm_ram_tiles.v
../../rtl/common/mrm_ram_1r1w.v
../../rtl/fp/mrm_fp_floor.v
../../rtl/fp/mrm_fp_peak.v
../../rtl/fp/mrm_fp_search.v
../../rtl/fp/mrm_fp_edge.v
../../rtl/fp/mrm_fp_divider.v
../../rtl/fp/mrm_fp_fit.v
../../rtl/fp/mrm_fp_tpl.v
../../rtl/fp/mrm_fp_reader.v
../../rtl/common/mrm_fifo.v
../../rtl/fp/mrm_fp_span.v
../../rtl/fp/mrm_fp.v
mrm_fp_rows_formal.sv
