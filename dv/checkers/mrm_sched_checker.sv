// Scheduler checker

module mrm_sched_checker #(
    parameter int EV_W = 52,
    parameter int PULSE_W = 14,
    parameter int DEPTH = 256
) (
    input logic            clk,
    input logic            rst_n,
    input logic            seq_arm,
    input logic            seq_end,
    input logic            sts_blk_valid,
    input logic            sts_blk_ready,
    input logic            sch_c_valid,
    input logic            sch_c_ready,
    input logic [EV_W-1:0] sch_c_event,
    input logic            sch_k_valid,
    input logic            sch_k_ready,
    input logic [EV_W-1:0] sch_k_event,
    input logic            sch_span_valid,
    input logic            sch_resid_valid,
    input logic [    15:0] sch_resid_q10,
    input logic            wr_en,
    input logic [     1:0] inflight,
    input logic [     1:0] queue_ready,
    input logic [   127:0] blk,
    input logic            neg_s1,
    input logic [EV_W-1:0] event_s2,
    input logic            sch_jit_valid,
    input logic [    30:0] sch_jit_s1,
    input logic [    44:0] sch_jit_s2,
    input logic            jit_clear,
    input logic [    14:0] n_checked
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

  logic               c_take;
  logic               k_take;
  logic [PULSE_W-1:0] c_next_q;
  logic [PULSE_W-1:0] k_next_q;
  int                 written_q;
  int                 c_taken_q;
  int                 k_taken_q;

  assign c_take = sch_c_valid && sch_c_ready;
  assign k_take = sch_k_valid && sch_k_ready;

  // Track the next pulse index and the buffer fill per reader
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_next_q  <= '0;
      k_next_q  <= '0;
      written_q <= 0;
      c_taken_q <= 0;
      k_taken_q <= 0;
    end else if (seq_end) begin
      c_next_q  <= '0;
      k_next_q  <= '0;
      written_q <= 0;
      c_taken_q <= 0;
      k_taken_q <= 0;
    end else begin
      if (c_take) c_next_q <= c_next_q + 1'b1;
      if (k_take) k_next_q <= k_next_q + 1'b1;
      written_q <= written_q + int'(wr_en);
      c_taken_q <= c_taken_q + int'(c_take);
      k_taken_q <= k_taken_q + int'(k_take);
    end
  end

  // Reset closes every handshake
  a_reset_closed :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !sch_c_valid && !sch_k_valid && !sts_blk_ready)
  else $error("mrm_sched %m: handshake open in reset");

  // Events hold while stalled
  a_c_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      sch_c_valid && !sch_c_ready && !seq_end |=> sch_c_valid && $stable(
      sch_c_event
  ))
  else $error("mrm_sched %m: correlator event changed while stalled");

  a_k_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      sch_k_valid && !sch_k_ready && !seq_end |=> sch_k_valid && $stable(
      sch_k_event
  ))
  else $error("mrm_sched %m: checker event changed while stalled");

  // Every pulse in order on both streams
  a_c_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      c_take |-> sch_c_event[PULSE_W-1:0] == c_next_q)
  else
    $error(
        "mrm_sched %m: correlator got pulse %0d, expected %0d", sch_c_event[PULSE_W-1:0], c_next_q
    );

  a_k_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      k_take |-> sch_k_event[PULSE_W-1:0] == k_next_q)
  else
    $error("mrm_sched %m: checker got pulse %0d, expected %0d", sch_k_event[PULSE_W-1:0], k_next_q);

  // No reader falls more than a buffer behind
  a_fill_c :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) written_q - c_taken_q <= DEPTH)
  else $error("mrm_sched %m: correlator %0d events behind", written_q - c_taken_q);

  a_fill_k :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) written_q - k_taken_q <= DEPTH)
  else $error("mrm_sched %m: checker %0d events behind", written_q - k_taken_q);

  // A fetched event always has room in its queue
  a_queue_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (inflight & ~queue_ready) == 2'b00 || seq_end)
  else $error("mrm_sched %m: fetched event found its queue full");

  // Nothing is produced between jobs. An armed job that ends unbound drops
  // seq_arm one cycle before seq_end, and that cycle still belongs to it.
  logic arm_past_q;
  logic ending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arm_past_q <= 1'b0;
    else arm_past_q <= seq_arm;
  end

  assign ending = arm_past_q && !seq_arm && !seq_end;

  // A keystream block may still be taken in the seq_end cycle, because both
  // sides drop it there (a_end_clear)
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      !seq_arm && !ending |-> !wr_en && (!sts_blk_ready || seq_end))
  else $error("mrm_sched %m: activity without an armed job");

  // No polarity stays in the pipeline after a job end or reset
  logic cleared_q;

  always @(posedge clk) cleared_q <= seq_end || !rst_n;

  a_end_clear :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      cleared_q |-> blk == '0 && !neg_s1 && event_s2 == '0)
  else $error("mrm_sched %m: keystream or event data kept after the job end");

  // The mean residual stays in its range
  a_resid_range :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sch_resid_valid |-> $signed(
      sch_resid_q10
  ) >= -512 && $signed(
      sch_resid_q10
  ) <= 512)
  else $error("mrm_sched %m: RESID_Q10 %0d out of range", $signed(sch_resid_q10));

  // The residual sums hold once final, and stay inside the bounds that N
  // residuals of at most half a sample allow
  a_jit_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      sch_jit_valid && !jit_clear |=> sch_jit_valid && $stable(sch_jit_s1) && $stable(sch_jit_s2))
  else $error("mrm_sched %m: residual sums changed after they were final");

  a_jit_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sch_jit_valid |->
      longint'($signed(sch_jit_s1)) <= (longint'(n_checked) <<< 15) &&
      longint'($signed(sch_jit_s1)) >= -(longint'(n_checked) <<< 15) &&
      longint'(sch_jit_s2) <= (longint'(n_checked) <<< 30))
  else $error("mrm_sched %m: residual sums %0d and %0d past the bound of %0d pulses",
              $signed(sch_jit_s1), sch_jit_s2, n_checked);

  a_jit_spread :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sch_jit_valid |->
      longint'($signed(sch_jit_s1)) * longint'($signed(sch_jit_s1)) <=
      longint'(n_checked) * longint'(sch_jit_s2))
  else $error("mrm_sched %m: S1 squared exceeds N times S2");

  // Keystream blocks are taken only when offered
  c_block_taken :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) sts_blk_valid && sts_blk_ready);

  c_buffer_full :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) written_q - k_taken_q == DEPTH);

endmodule
