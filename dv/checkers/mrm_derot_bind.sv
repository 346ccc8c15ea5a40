// Derotator checker bind

bind mrm_derot mrm_derot_checker #(
    .LATENCY(LATENCY)
) derot_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .ing_valid(ing_valid),
    .ing_sof  (ing_sof),
    .rot_valid(rot_valid),
    .rot_sof  (rot_sof),
    .rot_idx  (rot_idx)
);
