// Frozen job descriptor checker bind

bind mrm_seq mrm_seq_desc_checker seq_desc_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .seq_key_req  (seq_key_req),
    .seq_rec_valid(seq_rec_valid),
    .dma_rec_ready(dma_rec_ready),
    .seq_desc     (seq_desc),
    .seq_mf_gen   (seq_mf_gen),
    .seq_fp_gen   (seq_fp_gen)
);
