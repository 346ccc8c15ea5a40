// Stream front end checker bind

bind mrm_ingress_stream mrm_ingress_stream_checker stream_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tlast (s_axis_tlast),
    .seq_arm      (seq_arm),
    .seq_end      (seq_end),
    .ing_bind     (ing_bind),
    .ing_gap      (ing_gap),
    .bound_q      (bound_q),
    .stop_q       (stop_q),
    .drain_q      (drain_q),
    .push_s2      (push_s2),
    .push_count_s2(push_count_s2),
    .buf_count_q  (buf_count_q),
    .buf_base     (buf_base)
);
