// First-path span pass checker bind

bind mrm_fp_span mrm_fp_span_checker #(
    .BEAT_W      (BEAT_W),
    .COUNT_W     (COUNT_W),
    .BEAT_COUNT_W(BEAT_COUNT_W),
    .READ_COUNT_W(READ_COUNT_W),
    .BEATS       (BEATS),
    .READS       (READS)
) span_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .abort     (abort),
    .scan_start(scan_start),
    .scanning  (scanning),
    .stream    (state_q == SP_STREAM),
    .lag_seen  (lag_seen_q),
    .rd_req    (rd_req),
    .issue     (issue),
    .push      (push),
    .side_ready(side_ready),
    .beat_ready(beat_ready),
    .reads_out (reads_out),
    .reserved  (reserved_q),
    .beats_held(beats_held),
    .beats_last(beats_last),
    .lags_last (lags_last),
    .span_valid(span_valid),
    .span_ready(span_ready),
    .span_first(span_first),
    .span_last (span_last),
    .span_end  (span_end),
    .span_word (out_word)
);
