// Register slave checker bind

bind mrm_regs mrm_regs_checker regs_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_wvalid      (s_axil_wvalid),
    .s_axil_wready      (s_axil_wready),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_arvalid     (s_axil_arvalid),
    .s_axil_arready     (s_axil_arready),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rresp       (s_axil_rresp),
    .irq                (irq),
    .irq_status         (irq_status),
    .irq_enable         (irq_enable),
    .ar_held_q          (ar_held_q),
    .ar_word_q          (ar_word_q),
    .reg_push           (reg_push),
    .seq_queue_count    (seq_queue_count),
    .reg_key_stage_we   (reg_key_stage_we),
    .reg_key_stage_wdata(reg_key_stage_wdata)
);
