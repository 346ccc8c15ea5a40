// Checker bind

bind mrm_chk mrm_chk_checker #(
    .WINDOW_SAMPLES(WINDOW_SAMPLES),
    .WINDOW_ROWS   (WINDOW_ROWS)
) chk_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_arm        (seq_arm),
    .seq_end        (seq_end),
    .sch_k_valid    (sch_k_valid),
    .sch_k_ready    (sch_k_ready),
    .sch_k_event    (sch_k_event),
    .dma_met_req    (dma_met_req),
    .dma_met_idx    (dma_met_idx),
    .chk_met_valid  (chk_met_valid),
    .chk_done       (chk_done),
    .chk_overrun    (chk_overrun),
    .chk_reason     (chk_reason),
    .running_q      (running_q),
    .job_start      (job_start),
    .task_issue     (task_issue),
    .task_overrun   (task_overrun),
    .task_group_q   (task_group_q),
    .task_start_q   (task_start_q),
    .written_q      (written_q),
    .base_ready_q   (base_ready_q),
    .eval_start     (eval_start),
    .tasks_done_q   (tasks_done_q),
    .blk_wr_en      (blk_wr_en),
    .blk_rd_en      (blk_rd_en),
    .lane_valid     (lane_valid),
    .window_wr_en   (sample_window.bank_wr_en),
    .window_wr_row  (sample_window.wr_row),
    .window_rd_en   (sample_window.rd_en),
    .window_rd_valid(sample_window.rd_valid),
    .window_rd_row  (sample_window.bank_rd_row)
);
