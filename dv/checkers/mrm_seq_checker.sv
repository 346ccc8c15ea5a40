// Sequencer checker

module mrm_seq_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         reg_push,
    input logic         reg_abort,
    input logic [  2:0] seq_queue_count,
    input logic [ 15:0] seq_next_seq,
    input logic         seq_arm,
    input logic         seq_bound,
    input logic         seq_end,
    input logic         ing_bind,
    input logic [  3:0] state_q,
    input logic         state_armed,
    input logic         end_now,
    input logic         seq_key_req,
    input logic         sts_key_ack,
    input logic         seq_rec_valid,
    input logic         dma_rec_ready,
    input logic [511:0] seq_rec_data,
    input logic         seq_rec_snap,
    input logic         seq_rec_met,
    input logic [  4:0] seq_rec_met_beats,
    input logic         dma_src_busy,
    input logic         fp_busy,
    input logic         dma_ring_free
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

  logic [15:0] offered_seq;
  logic [15:0] jobs_open;
  logic        pushed;
  logic        handed;
  logic        in_job;
  logic        key_open;

  assign pushed = reg_push && (seq_queue_count != 3'd4);
  assign handed = seq_rec_valid && dma_rec_ready;

  // Track sequence numbers and open jobs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_seq <= 16'd0;
      jobs_open   <= 16'd0;
      in_job      <= 1'b0;
      key_open    <= 1'b0;
    end else begin
      if (handed) offered_seq <= offered_seq + 16'd1;
      jobs_open <= jobs_open + 16'(pushed) - 16'(handed);
      if ($rose(seq_arm)) in_job <= 1'b1;
      else if (seq_end) in_job <= 1'b0;
      if (seq_key_req) key_open <= 1'b1;
      else if (sts_key_ack) key_open <= 1'b0;
    end
  end

  // One record per pushed job, in push order
  a_record_in_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) handed |-> seq_rec_data[15:0] == offered_seq)
  else $error("mrm_seq: record %0d handed off, expected %0d", seq_rec_data[15:0], offered_seq);

  a_no_record_without_job :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) seq_rec_valid |-> jobs_open != 16'd0)
  else $error("mrm_seq: record offered with no job open");

  a_count_matches :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) seq_queue_count == jobs_open[2:0] &&
                   jobs_open <= 16'd4)
  else $error("mrm_seq: queue count does not follow pushes and hand-offs");

  a_next_seq :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) seq_next_seq == 16'(offered_seq + jobs_open))
  else $error("mrm_seq: next sequence number skips");

  // Record offer holds until taken
  a_record_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      seq_rec_valid && !dma_rec_ready |=> seq_rec_valid && $stable(
      seq_rec_data
  ) && $stable(
      seq_rec_snap
  ) && $stable(
      seq_rec_met
  ) && $stable(
      seq_rec_met_beats
  ))
  else $error("mrm_seq: record offer changed before it was taken");

  // Exactly one end per armed job
  a_end_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) seq_end |-> !seq_arm)
  else $error("mrm_seq: arm still high at the end pulse");

  a_armed_job_ends :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      $fell(seq_arm) && !seq_end |=> seq_end)
  else $error("mrm_seq: armed job dropped without an end pulse");

  // One binding decision. The ingress binds while seq_arm is high and
  // reports it a cycle later, so every ing_bind must find the job still in
  // ST_ARMED, and an armed job that ends unbound must already be disarmed.
  a_bind_taken :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ing_bind |-> state_armed)
  else $error("mrm_seq: ing_bind in state %0d, not taken", state_q);

  a_unbound_end_disarmed :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      end_now && state_armed && !ing_bind |-> !seq_arm)
  else $error("mrm_seq: unbound armed job ended with seq_arm high");

  // Span fields of the record: REASON bits 9:7 and the span beats only with
  // status OK, PASS only with all ten REASON bits clear
  a_span_status_ok :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      seq_rec_valid && seq_rec_data[23:16] != 8'd0 |->
      seq_rec_data[41:39] == 3'd0 && seq_rec_met_beats == 5'd0)
  else $error("mrm_seq: span reason or span beats on a record of status %0d", seq_rec_data[23:16]);

  a_span_beats_range :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      seq_rec_valid |-> seq_rec_met_beats <= 5'd16)
  else $error("mrm_seq: %0d span metrics beats", seq_rec_met_beats);

  a_pass_needs_no_reason :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      seq_rec_valid && seq_rec_data[24] |-> seq_rec_data[41:32] == 10'd0)
  else $error("mrm_seq: PASS with REASON %03h", seq_rec_data[41:32]);

  a_end_single :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) seq_end |=> !seq_end)
  else $error("mrm_seq: end pulse longer than one cycle");

  a_no_record_while_armed :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) seq_arm |-> !seq_rec_valid)
  else $error("mrm_seq: record offered while a job is armed");

  // Admission
  a_arm_sources_free :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $rose(
      seq_arm
  ) |-> !dma_src_busy && !fp_busy)
  else $error("mrm_seq: job armed while the CIR or metrics are still read");

  a_bound_inside_arm :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) seq_bound |-> seq_arm)
  else $error("mrm_seq: bound without arm");

  a_key_one_request :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) seq_key_req |-> !key_open)
  else $error("mrm_seq: key request while one is answered");

  a_arm_after_key :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $rose(
      seq_arm
  ) |-> $past(
      sts_key_ack
  ))
  else $error("mrm_seq: arm without a key answer");

endmodule
