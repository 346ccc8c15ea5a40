// Fit template table checker bind

bind mrm_fp_tpl mrm_fp_tpl_checker #(
    .GEN_W   (MRM_GEN_W),
    .SHADOW_W(SHADOW_W),
    .WORD_W  (WORD_W),
    .ADDR_W  (ADDR_W)
) tpl_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .swap            (swap),
    .active_bank     (active_bank_q),
    .ram_wr_en       (ram_wr_en),
    .ram_wr_addr     (ram_wr_addr),
    .lookup_en       (lookup_en),
    .lookup_addr     (lookup_addr),
    .lookup_num      (lookup_num),
    .lookup_den      (lookup_den),
    .q0_num          (q0_num),
    .q0_den          (q0_den),
    .fp_tpl          (fp_tpl),
    .fp_gen_active   (fp_gen_active),
    .fp_gen_committed(fp_gen_committed),
    .fp_pending      (fp_pending),
    .fp_building     (fp_building)
);
