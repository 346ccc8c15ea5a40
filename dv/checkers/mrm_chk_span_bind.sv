// Span check checker bind

bind mrm_chk_span mrm_chk_span_checker #(
    .STATE_W  (STATE_W),
    .PENDING_W(PENDING_W),
    .SLOTS    (SLOTS)
) span_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_start   (job_start),
    .abort       (abort),
    .go          (go),
    .busy        (busy),
    .alias_ready (alias_ready),
    .alias_valid (alias_valid),
    .item_valid  (item_valid),
    .lag_done    (lag_done),
    .pending_q   (pending_q),
    .state_q     (state_q),
    .state_idle  (state_q == ST_IDLE),
    .state_lags  (state_q == ST_LAGS),
    .state_ending(state_q == ST_DRAIN || state_q == ST_FINAL || state_q == ST_DONE),
    .recip_valid (recip_valid),
    .done        (done),
    .outside     (outside),
    .reason      (reason),
    .beats       (beats)
);
