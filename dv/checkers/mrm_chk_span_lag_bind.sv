// Span lag datapath checker bind

bind mrm_chk_span_lag mrm_chk_span_lag_checker #(
    .WIDE_W(WIDE_W),
    .U_W   (MRM_SPAN_U_W)
) lag_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .limit_valid(valid_pipe_q[AT_LIMIT]),
    .u_final    (u_final),
    .limit_value(limit_value)
);
