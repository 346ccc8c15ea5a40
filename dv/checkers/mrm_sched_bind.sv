// Scheduler checker bind

bind mrm_sched mrm_sched_checker sched_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_arm        (seq_arm),
    .seq_end        (seq_end),
    .sts_blk_valid  (sts_blk_valid),
    .sts_blk_ready  (sts_blk_ready),
    .sch_c_valid    (sch_c_valid),
    .sch_c_ready    (sch_c_ready),
    .sch_c_event    (sch_c_event),
    .sch_k_valid    (sch_k_valid),
    .sch_k_ready    (sch_k_ready),
    .sch_k_event    (sch_k_event),
    .sch_span_valid (sch_span_valid),
    .sch_resid_valid(sch_resid_valid),
    .sch_resid_q10  (sch_resid_q10),
    .wr_en          (event_write),
    .inflight       (evbuf.inflight_q),
    .queue_ready    (evbuf.queue_ready),
    .blk            (blk_q),
    .neg_s1         (neg_s1),
    .event_s2       (event_s2)
);
