// Span path checker bind

bind mrm_chk_span_path mrm_chk_span_path_checker span_path_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (job_start || abort),
    .result_valid (result_valid),
    .queue_ready  (held_in_ready),
    .alias_valid  (alias_valid),
    .alias_start  (alias_start),
    .started_q    (started),
    .fp_span_valid(fp_span_valid),
    .fp_span_ready(fp_span_ready),
    .sink_q       (sink)
);
