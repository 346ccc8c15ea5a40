// Checker assertions

module mrm_chk_checker #(
    parameter int WINDOW_SAMPLES = 256,
    parameter int WINDOW_ROWS    = 16,
    parameter int MET_LATENCY    = 2,
    parameter int EVAL_BOUND     = 192,
    parameter int LANES          = 16,
    parameter int EVENT_W        = 52,
    parameter int MET_INDEX_W    = 7,
    parameter int REASON_W       = 6,
    parameter int GROUP_W        = 2,
    parameter int COUNT_W        = 21,
    parameter int ROW_W          = $clog2(WINDOW_ROWS),
    parameter int DESC_W         = 1024
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   seq_arm,
    input logic                   seq_end,
    input logic [     DESC_W-1:0] seq_desc,
    input logic [     DESC_W-1:0] desc_q,
    input logic                   sch_k_valid,
    input logic                   sch_k_ready,
    input logic [    EVENT_W-1:0] sch_k_event,
    input logic                   dma_met_req,
    input logic [MET_INDEX_W-1:0] dma_met_idx,
    input logic                   chk_met_valid,
    input logic                   chk_done,
    input logic                   eval_done,
    input logic                   chk_overrun,
    input logic [   REASON_W-1:0] chk_reason,
    input logic                   running_q,
    input logic                   job_start,
    input logic                   event_neg,
    input logic                   task_neg_q,
    input logic                   task_issue,
    input logic                   task_overrun,
    input logic [    GROUP_W-1:0] task_group_q,
    input logic [    COUNT_W-1:0] task_start_q,
    input logic [    COUNT_W-1:0] written_q,
    input logic                   base_ready_q,
    input logic                   eval_start,
    input logic                   tasks_done_q,
    input logic                   blk_wr_en,
    input logic                   blk_rd_en,
    input logic                   lane_valid,
    input logic [      LANES-1:0] window_wr_en,
    input logic [      ROW_W-1:0] window_wr_row,
    input logic                   window_rd_en,
    input logic                   window_rd_valid,
    input logic [LANES*ROW_W-1:0] window_rd_row
);

  // Check nothing before the first clock edge that sees reset. From random
  // initial state the synchronized reset can start high with no falling edge,
  // and the design then runs one cycle from that state before it is reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  final begin
    if (!reset_seen) $error("%m: reset never seen at a clock edge, so nothing was checked");
  end

  localparam logic [GROUP_W-1:0] LAST_GROUP = '1;

  // Reset closes the event port and quiets every pulse
  a_reset_closed :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !sch_k_ready && !chk_done && !chk_overrun &&
                   !chk_met_valid)
  else $error("mrm_chk %m: output active in reset");

  // The registered descriptor is the job's own from the job start to its end
  a_desc_current :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
                   job_start || running_q |-> desc_q == seq_desc)
  else $error("mrm_chk %m: descriptor changed in the cycle before the job start or in the job");

  // Event handshake
  a_ready_only_in_job :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sch_k_ready |-> running_q)
  else $error("mrm_chk %m: event taken outside a job");

  a_event_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || seq_end)
                   sch_k_valid && !sch_k_ready |=> sch_k_valid && $stable(
      sch_k_event
  ))
  else $error("mrm_chk %m: event dropped or changed while waiting");

  // Metrics port answers a fixed number of cycles later
  a_met_answer :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) dma_met_req |-> ##MET_LATENCY chk_met_valid)
  else $error("mrm_chk %m: metrics request not answered");

  a_met_no_spurious :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) chk_met_valid |-> $past(
      dma_met_req, MET_LATENCY
  ))
  else $error("mrm_chk %m: metrics answer without request");

  a_met_index_known :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) dma_met_req |-> !$isunknown(
      dma_met_idx
  ))
  else $error("mrm_chk %m: unknown metrics index");

  // Pulses last one cycle
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) chk_done |=> !chk_done)
  else $error("mrm_chk %m: done held");

  a_overrun_pulse :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) chk_overrun |=> !chk_overrun)
  else $error("mrm_chk %m: overrun held");

  a_done_in_job :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) chk_done |-> running_q && seq_arm)
  else $error("mrm_chk %m: done outside a job");

  a_overrun_in_job :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) chk_overrun |-> running_q && seq_arm)
  else $error("mrm_chk %m: overrun outside a job");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !$isunknown(
      {sch_k_ready, chk_done, chk_overrun, chk_met_valid}
  ))
  else $error("mrm_chk %m: unknown control output");

  a_reason_known :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) chk_done |-> !$isunknown(
      chk_reason
  ))
  else $error("mrm_chk %m: unknown reason at done");

  // Tasks
  a_task_placed :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) task_issue |-> base_ready_q)
  else $error("mrm_chk %m: task issued before the base is known");

  a_task_in_window :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
                   task_issue && !task_overrun |->
                   (written_q >= task_start_q + COUNT_W'(LANES)) &&
                   (written_q - task_start_q <= COUNT_W'(WINDOW_SAMPLES)))
  else $error("mrm_chk %m: task reads outside the window");

  // Window rows written in the running job, one flag per bank and row. The
  // window macros hold undefined data after reset and stale data from earlier
  // jobs. The banks are also read while a task waits for its samples, so
  // every read that reaches the lanes must find its rows written in this job.
  logic [WINDOW_ROWS-1:0] row_written  [LANES];
  logic                   rows_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < LANES; bank++) row_written[bank] <= '0;
    end else if (job_start) begin
      for (int bank = 0; bank < LANES; bank++) row_written[bank] <= '0;
    end else begin
      for (int bank = 0; bank < LANES; bank++) begin
        if (window_wr_en[bank]) row_written[bank][window_wr_row] <= 1'b1;
      end
    end
  end

  always_comb begin
    rows_written = 1'b1;
    for (int bank = 0; bank < LANES; bank++) begin
      if (!row_written[bank][window_rd_row[bank*ROW_W+:ROW_W]]) rows_written = 1'b0;
    end
  end

  a_window_read_written :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) window_rd_valid |-> rows_written)
  else $error("mrm_chk %m: window read of a row not written in the job");

  a_window_read_enabled :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) window_rd_valid |-> window_rd_en)
  else $error("mrm_chk %m: window read taken without a bank read");

  a_window_idle_between_jobs :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) job_start |->
                   !window_rd_en && window_wr_en == '0)
  else $error("mrm_chk %m: window accessed at a job start");

  // A job end drops the rest of the pulse's lag groups
  a_group_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
                   task_issue && !seq_end && task_group_q != LAST_GROUP |=> task_group_q == $past(
      task_group_q
  ) + GROUP_W'(1))
  else $error("mrm_chk %m: lag groups out of order");

  // Evaluation
  a_eval_after_tasks :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) eval_start |-> tasks_done_q)
  else $error("mrm_chk %m: evaluation before the last task landed");

  // The evaluation is a fixed-length pass over the 64 blocks, so its length is
  // bounded whatever the early span; the verdict budget counts on it.
  int unsigned eval_cycles;
  logic        evaluating;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evaluating  <= 1'b0;
      eval_cycles <= 0;
    end else if (eval_start) begin
      evaluating  <= 1'b1;
      eval_cycles <= 0;
    end else if (eval_done || seq_end) begin
      evaluating <= 1'b0;
    end else if (evaluating) begin
      eval_cycles <= eval_cycles + 1;
    end
  end

  a_eval_bounded :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) evaluating |-> eval_cycles < EVAL_BOUND)
  else $error("mrm_chk %m: evaluation ran past %0d cycles", EVAL_BOUND);

  a_no_block_write_in_eval :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) blk_rd_en |-> !blk_wr_en && !lane_valid)
  else $error("mrm_chk %m: block RAM written during evaluation");

  // Mark a job end until the next event is taken
  logic polarity_cleared_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) polarity_cleared_q <= 1'b0;
    else if (job_start || seq_end) polarity_cleared_q <= 1'b1;
    else if (sch_k_ready && sch_k_valid) polarity_cleared_q <= 1'b0;
  end

  // A job end leaves no polarity in the event or task registers
  a_polarity_cleared :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
                   polarity_cleared_q |-> !event_neg && !task_neg_q)
  else $error("mrm_chk %m: polarity of a finished job still held");

endmodule
