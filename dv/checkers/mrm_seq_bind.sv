// Sequencer checker bind

bind mrm_seq mrm_seq_checker seq_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .reg_push       (reg_push),
    .reg_abort      (reg_abort),
    .seq_queue_count(seq_queue_count),
    .seq_next_seq   (seq_next_seq),
    .seq_arm        (seq_arm),
    .seq_bound      (seq_bound),
    .seq_end        (seq_end),
    .ing_bind       (ing_bind),
    .state_q        (state_q),
    .state_armed    (state_q == ST_ARMED),
    .end_now        (end_now),
    .seq_key_req    (seq_key_req),
    .sts_key_ack    (sts_key_ack),
    .seq_rec_valid  (seq_rec_valid),
    .dma_rec_ready  (dma_rec_ready),
    .seq_rec_data   (seq_rec_data),
    .seq_rec_snap   (seq_rec_snap),
    .seq_rec_met    (seq_rec_met),
    .seq_rec_met_beats(seq_rec_met_beats),
    .dma_src_busy   (dma_src_busy),
    .fp_busy        (fp_busy),
    .dma_ring_free  (dma_ring_free)
);
