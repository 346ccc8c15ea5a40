// First-path checker bind

bind mrm_fp mrm_fp_checker #(
    .ROW_W   (ROW_W),
    .GEN_W   (MRM_GEN_W),
    .TPL_BITS(TPL_BITS)
) fp_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .seq_arm         (seq_arm),
    .seq_end         (seq_end),
    .seq_fp_gen      (seq_fp_gen),
    .ing_bind        (ing_bind),
    .cor_done        (cor_done),
    .cor_wb_valid    (cor_wb_valid),
    .cor_wb_row      (cor_wb_row),
    .fp_rd_req       (fp_rd_req),
    .fp_done         (fp_done),
    .fp_place_valid  (fp_place_valid),
    .fp_busy         (fp_busy),
    .reader_busy     (reader_busy && !span_scanning),
    .reader_rd_req   (reader_rd_req),
    .span_rd_req     (span_rd_req),
    .fp_tpl          (fp_tpl),
    .fp_gen_active   (fp_gen_active),
    .fp_gen_committed(fp_gen_committed),
    .fp_pending      (fp_pending),
    .fp_building     (fp_building),
    .tap_used        (tap_used_q),
    .scan_read       (edge_rd_en),
    .fit_read        (fit_rd_en),
    .scanning        (state_q == ST_EDGE),
    .pass_clear      (pass_clear)
);
