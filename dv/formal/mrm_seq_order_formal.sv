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

  logic [   2:0] seq_queue_count;
  logic [  15:0] seq_next_seq;
  logic          seq_armed;
  logic          seq_running;
  logic          seq_slot_busy;
  logic [   2:0] seq_slot;
  logic          seq_cnt_frames;
  logic          seq_cnt_ignored;
  logic          seq_cnt_in_job;
  logic          seq_cnt_missed;
  logic          seq_irq_verdict;
  logic          seq_irq_missed;
  logic [1023:0] seq_desc;
  logic          seq_arm;
  logic          seq_bound;
  logic          seq_end;
  logic [   3:0] seq_mf_gen;
  logic [   3:0] seq_fp_gen;
  logic          seq_key_req;
  logic          seq_rec_valid;
  logic [ 511:0] seq_rec_data;
  logic          seq_rec_snap;
  logic          seq_rec_met;
  logic [  10:0] seq_rec_window;
  logic [  63:0] seq_rec_snap_addr;
  logic [  63:0] seq_rec_met_addr;

  mrm_seq #(
      .VERIFY(0)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_desc         (reg_desc),
      .reg_push         (reg_push),
      .reg_abort        (reg_abort),
      .seq_queue_count  (seq_queue_count),
      .seq_next_seq     (seq_next_seq),
      .seq_armed        (seq_armed),
      .seq_running      (seq_running),
      .seq_slot_busy    (seq_slot_busy),
      .seq_slot         (seq_slot),
      .seq_cnt_frames   (seq_cnt_frames),
      .seq_cnt_ignored  (seq_cnt_ignored),
      .seq_cnt_in_job   (seq_cnt_in_job),
      .seq_cnt_missed   (seq_cnt_missed),
      .seq_irq_verdict  (seq_irq_verdict),
      .seq_irq_missed   (seq_irq_missed),
      .seq_desc         (seq_desc),
      .seq_arm          (seq_arm),
      .seq_bound        (seq_bound),
      .seq_end          (seq_end),
      .seq_mf_gen       (seq_mf_gen),
      .seq_fp_gen       (seq_fp_gen),
      .mf_gen_committed (mf_gen_committed),
      .mf_building      (mf_building),
      .fp_gen_committed (fp_gen_committed),
      .fp_building      (fp_building),
      .seq_key_req      (seq_key_req),
      .sts_key_ack      (sts_key_ack),
      .sts_key_ok       (sts_key_ok),
      .sts_zeroize_job  (sts_zeroize_job),
      .ing_edge         (ing_edge),
      .ing_bind         (ing_bind),
      .ing_frame_ts     (48'd0),
      .ing_gap          (ing_gap),
      .ing_sat_count    (16'd0),
      .cor_overrun      (cor_overrun),
      .fp_done          (fp_done),
      .fp_no_path       (fp_no_path),
      .fp_q6            (18'd0),
      .fp_peak_lag      (11'd0),
      .fp_floor         (32'd0),
      .fp_thr           (32'd0),
      .fp_busy          (fp_busy),
      .chk_done         (chk_done),
      .chk_overrun      (chk_overrun),
      .chk_reason       (6'd0),
      .chk_n            (16'd0),
      .chk_e_fp         (32'd0),
      .chk_early        (32'd0),
      .chk_agree        (7'd0),
      .chk_disp         (7'd0),
      .chk_cnt          (16'd0),
      .chk_t_i          (26'd0),
      .chk_t_q          (26'd0),
      .sch_resid_valid  (sch_resid_valid),
      .sch_resid_q6     (16'd0),
      .seq_rec_valid    (seq_rec_valid),
      .dma_rec_ready    (dma_rec_ready),
      .seq_rec_data     (seq_rec_data),
      .seq_rec_snap     (seq_rec_snap),
      .seq_rec_met      (seq_rec_met),
      .seq_rec_window   (seq_rec_window),
      .seq_rec_snap_addr(seq_rec_snap_addr),
      .seq_rec_met_addr (seq_rec_met_addr),
      .dma_src_busy     (dma_src_busy),
      .dma_ring_free    (dma_ring_free)
  );

  // Start in reset, then stay out of it
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q)
      assume (!rst_n);
      else assume (rst_n);
  end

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
      assert (head_age_q < HeadBound);
    end
  end

endmodule
