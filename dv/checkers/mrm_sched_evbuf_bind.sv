// Pulse event buffer checker bind

bind mrm_sched_evbuf mrm_sched_evbuf_checker #(
    .DEPTH     (DEPTH),
    .ROW_DEPTH (ROW_DEPTH),
    .EV_W      (MRM_EV_W),
    .MACRO_FORM(RAM_IN_FLOPS == 0)
) evbuf_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .wr_en         (wr_en),
    .wr_data       (wr_data),
    .c_valid       (c_valid),
    .c_ready       (c_ready),
    .c_event       (c_event),
    .k_valid       (k_valid),
    .k_ready       (k_ready),
    .k_event       (k_event),
    .ram_wr_en     (ram_wr_en),
    .ram_wr_addr   (ram_wr_addr),
    .ram_wr_data   (ram_wr_data),
    .ram_rd_en     (rd_en),
    .ram_rd_addr   (rd_addr),
    .ram_rd_data   (rd_data),
    .scrub_done    (scrub_done),
    .row_due       (row_due_q),
    .c_queue_memory(g_reader[0].queue.g_flops.memory),
    .k_queue_memory(g_reader[1].queue.g_flops.memory)
);
