// Keystream checker

module mrm_stsgen_checker #(
    parameter int SLOTS = 8,
    parameter int BUFFER_DEPTH = 2,
    parameter int COUNT_W = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        reg_key_cmd_we,
    input logic [                10:0] reg_key_cmd,
    input logic                        sts_busy,
    input logic                        seq_key_req,
    input logic                        sts_key_ack,
    input logic                        sts_key_ok,
    input logic                        seq_end,
    input logic                        sts_zeroize_job,
    input logic                        sts_blk_valid,
    input logic                        sts_blk_ready,
    input logic [               127:0] sts_blk_data,
    input logic                        check_busy,
    input logic                        job_start,
    input logic                        job_hit,
    input logic                        job_stop,
    input logic                        job_active,
    input logic [               128:0] select_mark,
    input logic [               128:0] check_end,
    input logic [                 7:0] check_blocks,
    input logic                        aes_start,
    input logic                        aes_done,
    input logic [               127:0] counter,
    input logic [                 2:0] inc_step,
    input logic                        inc_carry_top,
    input logic [         COUNT_W-1:0] buffer_count,
    input logic [               127:0] stage,
    input logic [       SLOTS*128-1:0] slot_key,
    input logic [       SLOTS*129-1:0] slot_mark,
    input logic [           SLOTS-1:0] slot_loaded,
    input logic [               127:0] aes_state,
    input logic [               127:0] aes_round_key,
    input logic [               127:0] aes_cipher_key,
    input logic [BUFFER_DEPTH*128-1:0] buffer_entries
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

  localparam int Bound = 16;
  localparam int CheckLatency = 9;

  logic         cmd_zeroize;
  logic         cmd_zeroize_all;
  logic [  2:0] cmd_slot;
  logic         pop;

  // Counter shadow of the current job
  logic [128:0] job_low_q;
  logic [128:0] job_high_q;
  logic [  7:0] job_blocks_q;
  logic [  8:0] delivered_q;
  logic [127:0] last_start_q;
  logic         started_q;
  logic [127:0] last_delivered_q;
  logic         any_delivered_q;
  logic [127:0] inflight_tag_q;
  logic [127:0] tag_queue_q      [$];
  logic [127:0] head_tag;

  assign cmd_slot = reg_key_cmd[2:0];
  assign cmd_zeroize = reg_key_cmd_we && reg_key_cmd[9];
  assign cmd_zeroize_all = reg_key_cmd_we && reg_key_cmd[10];
  assign pop = sts_blk_valid && sts_blk_ready;
  assign head_tag = (tag_queue_q.size() > 0) ? tag_queue_q[0] : '0;

  // Follow every block from its start to its delivery
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_low_q <= '0;
      job_high_q <= '0;
      job_blocks_q <= '0;
      delivered_q <= '0;
      last_start_q <= '0;
      started_q <= 1'b0;
      last_delivered_q <= '0;
      any_delivered_q <= 1'b0;
      inflight_tag_q <= '0;
      tag_queue_q.delete();
    end else if (job_stop) begin
      started_q <= 1'b0;
      any_delivered_q <= 1'b0;
      delivered_q <= '0;
      tag_queue_q.delete();
    end else begin
      if (job_start) begin
        job_low_q <= select_mark;
        job_high_q <= check_end;
        job_blocks_q <= check_blocks;
        delivered_q <= '0;
        started_q <= 1'b0;
        any_delivered_q <= 1'b0;
      end
      if (aes_start) begin
        inflight_tag_q <= counter;
        last_start_q <= counter;
        started_q <= 1'b1;
      end
      if (pop) begin
        last_delivered_q <= head_tag;
        any_delivered_q <= 1'b1;
        delivered_q <= delivered_q + 1'b1;
        void'(tag_queue_q.pop_front());
      end
      if (aes_done) tag_queue_q.push_back(inflight_tag_q);
    end
  end

  // Block stream handshake
  a_blk_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      sts_blk_valid && !sts_blk_ready && !job_stop |=> sts_blk_valid && $stable(
      sts_blk_data
  ))
  else $error("mrm_stsgen %m: block changed while stalled");

  a_blk_data_zero_when_idle :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !sts_blk_valid |-> sts_blk_data == '0)
  else $error("mrm_stsgen %m: keystream on the bus with valid low");

  a_blk_only_in_job :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sts_blk_valid |-> job_active)
  else $error("mrm_stsgen %m: block offered outside a job");

  a_end_flushes :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) seq_end |=> !sts_blk_valid && !job_active)
  else $error("mrm_stsgen %m: seq_end left keystream behind");

  // Key check answers
  a_req_when_idle :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      seq_key_req |-> !check_busy && (!job_active || seq_end))
  else $error("mrm_stsgen %m: key request while a check or job is open");

  a_ack_latency :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) seq_key_req |-> ##CheckLatency sts_key_ack)
  else $error("mrm_stsgen %m: key check not answered in %0d cycles", CheckLatency);

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sts_key_ack |=> !sts_key_ack)
  else $error("mrm_stsgen %m: sts_key_ack longer than one cycle");

  a_ok_with_ack :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sts_key_ok |-> sts_key_ack)
  else $error("mrm_stsgen %m: sts_key_ok without sts_key_ack");

  // Counter values are fresh, in order and inside the reserved range
  a_start_in_range :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      aes_start |-> {1'b0, counter} >= job_low_q && {1'b0, counter} < job_high_q)
  else $error("mrm_stsgen %m: counter %h outside [%h, %h)", counter, job_low_q, job_high_q);

  a_start_increasing :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      aes_start && started_q |-> counter > last_start_q)
  else $error("mrm_stsgen %m: counter %h not above %h", counter, last_start_q);

  a_delivered_in_range :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      pop |-> {1'b0, head_tag} >= job_low_q && {1'b0, head_tag} < job_high_q)
  else $error("mrm_stsgen %m: delivered counter %h outside the job range", head_tag);

  a_delivered_increasing :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      pop && any_delivered_q |-> head_tag > last_delivered_q)
  else $error("mrm_stsgen %m: delivered counter %h not above %h", head_tag, last_delivered_q);

  a_delivered_count :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pop |-> delivered_q < {1'b0, job_blocks_q})
  else $error("mrm_stsgen %m: more than NB blocks delivered");

  a_tag_queue_matches :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) tag_queue_q.size() == buffer_count)
  else $error("mrm_stsgen %m: buffer holds a block that was never started");

  a_counter_no_wrap :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) inc_step == 3'd5 |-> !inc_carry_top)
  else $error("mrm_stsgen %m: counter wrapped past 2^128");

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) aes_done |-> buffer_count < BUFFER_DEPTH)
  else $error("mrm_stsgen %m: block finished into a full buffer");

  // Zeroization
  a_busy_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      cmd_zeroize || cmd_zeroize_all |-> ##[1:Bound] !sts_busy)
  else $error("mrm_stsgen %m: sts_busy past the zeroize bound");

  a_staging_cleared :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      cmd_zeroize || cmd_zeroize_all |-> ##[1:Bound] stage == '0)
  else $error("mrm_stsgen %m: staging words not cleared");

  a_job_zeroize_pulse :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) job_hit |=> sts_zeroize_job)
  else $error("mrm_stsgen %m: zeroize of the job's slot not reported");

  a_job_zeroize_clears :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      job_hit |-> ##[1:Bound] (aes_state == '0 && aes_round_key == '0 && aes_cipher_key == '0 &&
      buffer_count == '0 && buffer_entries == '0 && !sts_blk_valid))
  else $error("mrm_stsgen %m: job state not cleared within the bound");

  a_zeroize_job_only_on_hit :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sts_zeroize_job |-> $past(
      job_hit
  ))
  else $error("mrm_stsgen %m: sts_zeroize_job without a hit");

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_slot_cleared :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        cmd_zeroize_all || (cmd_zeroize && cmd_slot == slot) |-> ##[1:Bound]
        (slot_key[slot*128+:128] == '0 && slot_mark[slot*129+:129] == '0 && !slot_loaded[slot]))
    else $error("mrm_stsgen %m: slot %0d not cleared within the bound", slot);
  end

  // Reset closes the block stream
  a_reset_closed :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !sts_blk_valid && !sts_key_ack && !sts_zeroize_job)
  else $error("mrm_stsgen %m: output active in reset");

endmodule
