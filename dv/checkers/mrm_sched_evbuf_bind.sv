// Pulse event buffer checker bind

bind mrm_sched_evbuf mrm_sched_evbuf_checker #(
    .DEPTH(DEPTH),
    .EV_W (MRM_EV_W)
) evbuf_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .flush  (flush),
    .wr_en  (wr_en),
    .wr_data(wr_data),
    .c_valid(c_valid),
    .c_ready(c_ready),
    .c_event(c_event),
    .k_valid(k_valid),
    .k_ready(k_ready),
    .k_event(k_event)
);
