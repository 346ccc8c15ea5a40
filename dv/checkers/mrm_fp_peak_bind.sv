// Peak finder checker bind

bind mrm_fp_peak mrm_fp_peak_checker #(
    .LAG_W    (LAG_W),
    .ENERGY_W (ENERGY_W),
    .BLOCKS   (BLOCKS),
    .BLOCK_LSB(MRM_FP_BLOCK_LSB),
    .SLOT_LSB (MRM_FP_SLOT_LSB),
    .SLOT_W   (MRM_FP_SLOT_W)
) peak_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .max_energy_0(max_energy_q[0]),
    .max_energy_1(max_energy_q[1]),
    .max_lag_0   (max_lag_q[0]),
    .max_lag_1   (max_lag_q[1]),
    .valid_s5    (valid_q[STAGES-1]),
    .lag_s5      (best_lag_s5),
    .block_max   (block_max)
);
