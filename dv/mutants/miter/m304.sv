// Row count reset value
// top: mrm_fp
// parameters: LANES=8
// cut: mrm_fp_energy mrm_ram_1r1w mrm_fp_floor mrm_fp_peak mrm_fp_edge mrm_fp_fit mrm_fp_tpl
// free: window_rows_q

// Allow the row counts to differ only while idle, before a start loads them
assert (gold_window_rows_q == gate_window_rows_q || gold_state_q == 3'd0);
