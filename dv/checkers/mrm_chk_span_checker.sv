// Span check checker

module mrm_chk_span_checker #(
    parameter int STATE_W      = 3,
    parameter int PENDING_W    = 5,
    parameter int SLOTS        = 16,
    // Lag results come back this many cycles after their item
    parameter int ITEM_LATENCY = 30,
    // From the last lag to done: the drain, 15 final steps and done
    parameter int DONE_BOUND   = ITEM_LATENCY + 20
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 job_start,
    input logic                 abort,
    input logic                 go,
    input logic                 busy,
    input logic                 alias_ready,
    input logic                 alias_valid,
    input logic                 item_valid,
    input logic                 lag_done,
    input logic [PENDING_W-1:0] pending_q,
    input logic [  STATE_W-1:0] state_q,
    input logic                 state_idle,
    input logic                 state_lags,
    input logic                 state_ending,
    input logic                 recip_valid,
    input logic                 done,
    input logic                 outside,
    input logic [          2:0] reason,
    input logic [          4:0] beats
);

  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  final begin
    if (!reset_seen) $error("%m: reset never seen at a clock edge, so nothing was checked");
  end

  // Count cycles since the stream ended
  int since_stream_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_stream_q <= 0;
    end else if (job_start || abort || go) begin
      since_stream_q <= 0;
    end else if (state_ending) begin
      since_stream_q <= since_stream_q + 1;
    end else begin
      since_stream_q <= 0;
    end
  end

  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !done && !busy && !alias_ready)
  else $error("mrm_chk_span %m: output active in reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !$isunknown(
      {done, busy, alias_ready, outside, recip_valid}
  ))
  else $error("mrm_chk_span %m: unknown control output");

  // A result offered while the unit does not take it would be lost
  a_alias_taken :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) alias_valid |-> alias_ready)
  else $error("mrm_chk_span %m: alias result offered while the unit is not ready");

  a_go_idle :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) go |-> state_idle)
  else $error("mrm_chk_span %m: go while a span check runs");

  // Items use the lag port, which the unit holds while busy
  a_item_busy :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) item_valid |-> busy)
  else $error("mrm_chk_span %m: item issued without the lag port");

  // Every item gives one result
  a_no_extra_result :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || job_start || abort)
      lag_done |-> pending_q != '0 || item_valid)
  else $error("mrm_chk_span %m: lag result with no item in flight");

  a_pending_bounded :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pending_q <= PENDING_W'(SLOTS + 2))
  else $error("mrm_chk_span %m: %0d items in flight", pending_q);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) done |=> !done)
  else $error("mrm_chk_span %m: done held for two cycles");

  // Aborts and job starts return the unit to idle at once
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) abort || job_start |=> state_idle && !done && pending_q == '0)
  else $error("mrm_chk_span %m: still running after an abort");

  a_done_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) since_stream_q <= DONE_BOUND)
  else $error("mrm_chk_span %m: no done within %0d cycles of the last lag", DONE_BOUND);

  // Results hold until the next job
  a_results_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) state_idle && $past(
      state_idle
  ) && !$past(
      job_start || abort || go
  ) |-> $stable(
      {outside, reason, beats}
  ))
  else $error("mrm_chk_span %m: results changed while idle");

  a_beats_range :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) beats <= 5'(SLOTS))
  else $error("mrm_chk_span %m: %0d span beats", beats);

  a_outside_alone :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) done && outside |-> reason == '0 && beats == '0)
  else $error("mrm_chk_span %m: OUTSIDE with span results");

  c_outside :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) done && outside);
  c_all_reasons :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) done && reason == 3'b111);
  c_abort_busy :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) abort && busy);

endmodule
