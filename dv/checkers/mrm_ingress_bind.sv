// Ingress checker bind

bind mrm_ingress mrm_ingress_checker #(
    .STREAM(STREAM)
) ingress_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .seq_arm      (seq_arm),
    .seq_end      (seq_end),
    .ing_edge     (ing_edge),
    .ing_bind     (ing_bind),
    .ing_gap      (ing_gap),
    .ing_span_done(ing_span_done),
    .ing_sat_count(ing_sat_count),
    .ing_sat_inc  (ing_sat_inc),
    .ing_valid    (ing_valid),
    .ing_sof      (ing_sof),
    .ing_idx      (ing_idx)
);
