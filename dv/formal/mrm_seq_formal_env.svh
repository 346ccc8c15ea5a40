// Sequencer proof environment

  // The including harness declares every input of mrm_seq that is not tied
  // off here, reg_desc and ing_frame_ts among them.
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
  logic [   4:0] seq_rec_met_beats;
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
      .mf_taps          (128'd0),
      .seq_key_req      (seq_key_req),
      .sts_key_ack      (sts_key_ack),
      .sts_key_ok       (sts_key_ok),
      .sts_zeroize_job  (sts_zeroize_job),
      .ing_edge         (ing_edge),
      .ing_bind         (ing_bind),
      .ing_frame_ts     (ing_frame_ts),
      .ing_gap          (ing_gap),
      .ing_sat_count    (16'd0),
      .cor_overrun      (cor_overrun),
      .fp_done          (fp_done),
      .fp_no_path       (fp_no_path),
      .fp_q10           (22'd0),
      .fp_peak_lag      (11'd0),
      .fp_floor         (32'd0),
      .fp_thr           (32'd0),
      .fp_busy          (fp_busy),
      .chk_done         (chk_done),
      .chk_overrun      (chk_overrun),
      .chk_reason       (6'd0),
      .chk_span_reason  (3'd0),
      .chk_span_beats   (5'd0),
      .chk_n            (16'd0),
      .chk_e_fp         (32'd0),
      .chk_early        (32'd0),
      .chk_agree        (7'd0),
      .chk_disp         (7'd0),
      .chk_cnt          (16'd0),
      .chk_t_i          (26'd0),
      .chk_t_q          (26'd0),
      .sch_resid_valid  (sch_resid_valid),
      .sch_resid_q10    (16'd0),
      .seq_rec_valid    (seq_rec_valid),
      .dma_rec_ready    (dma_rec_ready),
      .seq_rec_data     (seq_rec_data),
      .seq_rec_snap     (seq_rec_snap),
      .seq_rec_met      (seq_rec_met),
      .seq_rec_met_beats(seq_rec_met_beats),
      .seq_rec_window   (seq_rec_window),
      .seq_rec_snap_addr(seq_rec_snap_addr),
      .seq_rec_met_addr (seq_rec_met_addr),
      .dma_src_busy     (dma_src_busy),
      .dma_ring_free    (dma_ring_free)
  );

  // The ingress binds while seq_arm is high, once per job, and reports the
  // binding in the next cycle
  logic arm_past_q;
  logic ingress_bound_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_past_q      <= 1'b0;
      ingress_bound_q <= 1'b0;
    end else begin
      arm_past_q <= seq_arm;
      if (seq_end) ingress_bound_q <= 1'b0;
      else if (ing_bind) ingress_bound_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) assume (!ing_bind || (arm_past_q && !ingress_bound_q));
  end

  // Start in reset, then stay out of it
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q) assume (!rst_n);
    else assume (rst_n);
  end
