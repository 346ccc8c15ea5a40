// Next row reset value
// top: mrm_fp
// parameters: LANES=8
// cut: mrm_fp_energy mrm_ram_1r1w mrm_fp_floor mrm_fp_peak mrm_fp_edge mrm_fp_fit mrm_fp_tpl
// free: reader__next_row_q fp_rd_row

// Allow the next rows to differ only while idle, before a start clears them
assert (gold_reader__next_row_q == gate_reader__next_row_q || gold_state_q == 3'd0);

// Compare the row address only with a request
assert (!gold_fp_rd_req || gold_fp_rd_row == gate_fp_rd_row);
