// First-path sequencer clear checker binds

bind mrm_fp_fit mrm_fp_clear_checker fit_clear_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .start(start),
    .idle (state_q == ST_IDLE),
    .done (done_q)
);

bind mrm_fp_divider mrm_fp_clear_checker divider_clear_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .start(start),
    .idle (state_q == ST_IDLE),
    .done (done_q)
);

bind mrm_fp_search mrm_fp_clear_checker search_clear_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .start(start),
    .idle (step_q == 4'd0),
    .done (done)
);
