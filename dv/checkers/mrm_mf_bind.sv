// Matched filter checker bind

bind mrm_mf mrm_mf_checker #(
    .LATENCY(LATENCY)
) mf_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .seq_mf_gen      (seq_mf_gen),
    .ing_bind        (ing_bind),
    .rot_valid       (rot_valid),
    .rot_sof         (rot_sof),
    .reg_mf_commit   (reg_mf_commit),
    .mf_taps         (mf_taps),
    .mf_gen_active   (mf_gen_active),
    .mf_gen_committed(mf_gen_committed),
    .mf_pending      (mf_pending),
    .mf_building     (mf_building),
    .mf_valid        (mf_valid),
    .mf_sof          (mf_sof),
    .mf_idx          (mf_idx)
);
