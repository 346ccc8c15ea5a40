// Job order proof harness

module mrm_seq_order_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       desc_broken,
    input logic       reg_push,
    input logic       reg_abort,
    input logic [3:0] mf_gen_committed,
    input logic       mf_building,
    input logic [3:0] fp_gen_committed,
    input logic       fp_building,
    input logic       sts_key_ack,
    input logic       sts_key_ok,
    input logic       sts_zeroize_job,
    input logic       ing_edge,
    input logic       ing_bind,
    input logic       ing_gap,
    input logic       cor_overrun,
    input logic       fp_done,
    input logic       fp_no_path,
    input logic       fp_busy,
    input logic       chk_done,
    input logic       chk_overrun,
    input logic       sch_resid_valid,
    input logic       dma_rec_ready,
    input logic       dma_src_busy,
    input logic       dma_ring_free
);

  // Environment response limits and the proved bound, in cycles
  localparam int KeyLimit = 3;
  localparam int BindLimit = 3;
  localparam int RunLimit = 4;
  localparam int BlockLimit = 3;
  localparam int ReadyLimit = 2;
  localparam int HeadBound = 32;

  // A valid descriptor (spacing 8 chips, one segment of 64 pulses, 256
  // lags), or the same with spacing code 3, which fails validation. Data
  // fields stay constant so the proof sees only the control.
  logic [1023:0] reg_desc;
  assign reg_desc = {
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'd0,
    32'h0000_0040,
    32'h0010_0100,
    {30'h00C0_0000, desc_broken, 1'b1}
  };

  logic [47:0] ing_frame_ts;
  assign ing_frame_ts = 48'd0;

  `include "mrm_seq_formal_env.svh"

  // Helper state for the one-expression properties
  logic       handed;
  logic       pushed;
  logic [7:0] handed_count_q;
  logic [7:0] pushed_count_q;
  logic       key_open_q;
  logic [3:0] key_age_q;
  logic [3:0] bind_age_q;
  logic [3:0] run_age_q;
  logic [3:0] block_age_q;
  logic [3:0] ready_age_q;
  logic [7:0] head_age_q;
  logic       blocking;

  assign handed   = seq_rec_valid && dma_rec_ready;
  assign pushed   = reg_push && (seq_queue_count != 3'd4);
  assign blocking = dma_src_busy || fp_busy || !dma_ring_free || mf_building || fp_building;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed_count_q <= 8'd0;
      pushed_count_q <= 8'd0;
      key_open_q     <= 1'b0;
      key_age_q      <= 4'd0;
      bind_age_q     <= 4'd0;
      run_age_q      <= 4'd0;
      block_age_q    <= 4'd0;
      ready_age_q    <= 4'd0;
      head_age_q     <= 8'd0;
    end else begin
      handed_count_q <= handed_count_q + 8'(handed);
      pushed_count_q <= pushed_count_q + 8'(pushed);
      key_open_q     <= seq_key_req || (key_open_q && !sts_key_ack);
      key_age_q      <= (key_open_q && !sts_key_ack) ? key_age_q + 4'd1 : 4'd0;
      bind_age_q     <= seq_armed ? bind_age_q + 4'd1 : 4'd0;
      run_age_q      <= seq_running ? run_age_q + 4'd1 : 4'd0;
      block_age_q    <= blocking ? block_age_q + 4'd1 : 4'd0;
      ready_age_q    <= (seq_rec_valid && !dma_rec_ready) ? ready_age_q + 4'd1 : 4'd0;
      head_age_q     <= (seq_queue_count == 3'd0 || handed) ? 8'd0 : head_age_q + 8'd1;
    end
  end

  // Units answer within their limits
  always_comb begin
    if (rst_n) begin
      assume (!sts_key_ack || key_open_q);
      assume (key_age_q < KeyLimit || sts_key_ack);
      assume (bind_age_q < BindLimit || ing_bind);
      assume (run_age_q < RunLimit || (fp_done && chk_done && sch_resid_valid));
      assume (block_age_q < BlockLimit || !blocking);
      assume (ready_age_q < ReadyLimit || dma_rec_ready);
      assume (pushed_count_q < 8'd200);
    end
  end

  // Every job yields one record, in push order, within the bound
  always_ff @(posedge clk) begin
    if (rst_n && !first_q) begin
      assert (!handed || seq_rec_data[15:0] == {8'd0, handed_count_q});
      assert (handed_count_q <= pushed_count_q);
      assert ({5'd0, seq_queue_count} == pushed_count_q - handed_count_q);
      assert (seq_next_seq == {8'd0, pushed_count_q});
      assert (!seq_end || !seq_arm);
      assert (!ing_bind || dut.state_q == dut.ST_ARMED);
      assert (!dut.end_now || dut.state_q != dut.ST_ARMED || ing_bind || !seq_arm);
      assert (head_age_q < HeadBound);
    end
  end

endmodule
