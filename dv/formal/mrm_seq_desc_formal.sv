// Frozen descriptor proof harness

module mrm_seq_desc_formal (
    input logic          clk,
    input logic          rst_n,
    input logic [1023:0] reg_desc,
    input logic          reg_push,
    input logic          reg_abort,
    input logic [   3:0] mf_gen_committed,
    input logic          mf_building,
    input logic [   3:0] fp_gen_committed,
    input logic          fp_building,
    input logic          sts_key_ack,
    input logic          sts_key_ok,
    input logic          sts_zeroize_job,
    input logic          ing_edge,
    input logic          ing_bind,
    input logic [  47:0] ing_frame_ts,
    input logic          ing_gap,
    input logic          cor_overrun,
    input logic          fp_done,
    input logic          fp_no_path,
    input logic          fp_busy,
    input logic          chk_done,
    input logic          chk_overrun,
    input logic          sch_resid_valid,
    input logic          dma_rec_ready,
    input logic          dma_src_busy,
    input logic          dma_ring_free
);

  `include "mrm_seq_formal_env.svh"

  // Capture the job at its key request and hold it until its record is taken
  logic          handed;
  logic          frozen_q;
  logic [1023:0] frozen_desc_q;
  logic [   3:0] frozen_mf_gen_q;
  logic [   3:0] frozen_fp_gen_q;

  assign handed = seq_rec_valid && dma_rec_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frozen_q <= 1'b0;
    end else if (seq_key_req) begin
      frozen_q <= 1'b1;
    end else if (handed) begin
      frozen_q <= 1'b0;
    end
    if (seq_key_req) begin
      frozen_desc_q   <= seq_desc;
      frozen_mf_gen_q <= seq_mf_gen;
      frozen_fp_gen_q <= seq_fp_gen;
    end
  end

  // The descriptor and table generations every unit reads hold for the job
  always_ff @(posedge clk) begin
    if (rst_n && !first_q) begin
      a_desc_frozen : assert (!frozen_q || seq_desc == frozen_desc_q);
      a_gen_frozen : assert (!frozen_q || (seq_mf_gen == frozen_mf_gen_q &&
          seq_fp_gen == frozen_fp_gen_q));
      a_key_once : assert (!frozen_q || !seq_key_req);
    end
  end

  // Queue invariants for the induction
  logic in_job;
  logic keyed;
  assign keyed = dut.state_q == dut.ST_KEY || dut.state_q == dut.ST_ARMED ||
      dut.state_q == dut.ST_RUN;
  assign in_job = keyed || dut.state_q == dut.ST_RESULT || dut.state_q == dut.ST_HANDOFF;

  always_ff @(posedge clk) begin
    if (rst_n && !first_q) begin
      a_count_limit : assert (dut.count_q <= 3'd4);
      a_tail : assert (dut.tail_q == dut.head_q + dut.count_q[1:0]);
      a_head_held : assert (dut.state_q == dut.ST_IDLE || dut.count_q != 3'd0);
      a_frozen_in_job : assert (!frozen_q || (in_job && !seq_key_req));
      a_keyed_frozen : assert (!keyed || seq_key_req || frozen_q);
      a_key_state : assert (!seq_key_req || dut.state_q == dut.ST_KEY);
      a_state_legal : assert (dut.state_q <= dut.ST_HANDOFF);
      a_bind_taken : assert (!ing_bind || dut.state_q == dut.ST_ARMED);
      a_unbound_end_disarmed : assert (!dut.end_now || dut.state_q != dut.ST_ARMED || ing_bind ||
          !seq_arm);
    end
  end

  // Reach a record handed off after a whole job, with another job queued
  always_ff @(posedge clk) begin
    if (rst_n && !first_q) begin
      c_frozen_job : cover (handed && frozen_q && seq_queue_count == 3'd4);
    end
  end

endmodule
