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
      .ing_frame_ts     (ing_frame_ts),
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
    if (first_q) assume (!rst_n);
    else assume (rst_n);
  end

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
    end
  end

  // Reach a record handed off after a whole job, with another job queued
  always_ff @(posedge clk) begin
    if (rst_n && !first_q) begin
      c_frozen_job : cover (handed && frozen_q && seq_queue_count == 3'd4);
    end
  end

endmodule
