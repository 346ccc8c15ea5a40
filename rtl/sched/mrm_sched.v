// Pulse scheduler

module mrm_sched (
    clk,
    rst_n,
    seq_desc,
    seq_arm,
    seq_end,
    sts_blk_valid,
    sts_blk_ready,
    sts_blk_data,
    sch_c_valid,
    sch_c_ready,
    sch_c_event,
    sch_k_valid,
    sch_k_ready,
    sch_k_event,
    sch_span_valid,
    sch_span_end,
    sch_resid_valid,
    sch_resid_q10,
    sch_n_checked,
    sch_jit_valid,
    sch_jit_s1,
    sch_jit_s2
);

  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"

  localparam integer BLK_W = 128;
  localparam integer BLK_BIT_W = 7;
  localparam integer SLICE_W = MRM_POS_W / 2;
  localparam integer RATIO_W = 31;
  localparam integer SEGS = 4;
  localparam integer SEG_W = 2;
  localparam integer COUNT_W = 15;
  localparam integer IN_BLOCK_W = 9;
  localparam integer PTR_W = 9;
  localparam integer RESID_W = 16;
  localparam integer DRIFT_HIGH_W = RATIO_W - 17;
  localparam [DRIFT_HIGH_W-1:0] ONE_HIGH = 14'h2000;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SETUP = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [MRM_DESC_W-1:0] seq_desc;
  input wire seq_arm;
  input wire seq_end;
  input wire sts_blk_valid;
  output wire sts_blk_ready;
  input wire [BLK_W-1:0] sts_blk_data;
  output wire sch_c_valid;
  input wire sch_c_ready;
  output wire [MRM_EV_W-1:0] sch_c_event;
  output wire sch_k_valid;
  input wire sch_k_ready;
  output wire [MRM_EV_W-1:0] sch_k_event;
  output wire sch_span_valid;
  output wire [MRM_IDX_W-1:0] sch_span_end;
  output wire sch_resid_valid;
  output wire [RESID_W-1:0] sch_resid_q10;
  output wire [RESID_W-1:0] sch_n_checked;
  output wire sch_jit_valid;
  output wire [MRM_JIT_S1_W-1:0] sch_jit_s1;
  output wire [MRM_JIT_S2_W-1:0] sch_jit_s2;

  // Descriptor fields
  wire [   MRM_D_SPACING_W-1:0] desc_spacing;
  wire [      MRM_D_NSEG_W-1:0] desc_nseg;
  wire                          desc_place;
  wire [    MRM_D_WINDOW_W-1:0] desc_window;
  wire [MRM_D_STS_OFFSET_W-1:0] desc_sts_offset;
  wire [   MRM_D_SEG_LEN_W-1:0] desc_seg_len    [0:SEGS-1];
  wire [       MRM_D_GAP_W-1:0] desc_gap        [0:SEGS-2];
  wire [           RATIO_W-1:0] desc_drift;

  reg  [                   1:0] state_q;
  reg                           started_q;
  reg  [                   1:0] setup_step_q;
  wire                          start;

  // Job constants
  reg  [           RATIO_W-1:0] ratio_q;
  reg  [         MRM_POS_W-1:0] step_q;
  reg  [   MRM_D_SEG_LEN_W-1:0] seg_last_idx_q  [0:SEGS-1];
  reg  [           COUNT_W-1:0] pair_sum_q      [     0:1];
  reg  [           COUNT_W-1:0] n_checked_q;
  reg  [        IN_BLOCK_W-1:0] block_size_m1_q;
  reg                           gapmul_start_q;
  wire                          gap_ready;
  wire [         MRM_POS_W-1:0] gap_step        [0:SEGS-2];

  // Issue state
  reg                           phase_q;
  reg  [           SLICE_W-1:0] acc_low_q;
  reg  [           SLICE_W-1:0] acc_high_q;
  reg                           acc_carry_q;
  reg  [           SLICE_W-1:0] step_high_q;
  reg  [    MRM_EV_PULSE_W-1:0] pulse_q;
  reg  [             SEG_W-1:0] seg_q;
  reg  [   MRM_D_SEG_LEN_W-1:0] in_seg_q;
  reg  [    MRM_EV_BLOCK_W-1:0] block_q;
  reg  [        IN_BLOCK_W-1:0] in_block_q;
  reg  [             BLK_W-1:0] blk_q;
  reg                           blk_full_q;
  wire                          room;
  wire                          seg_first;
  wire                          seg_last;
  wire                          frame_last;
  wire                          checked;
  wire                          block_last;
  wire                          gap_next;
  wire                          issue;
  wire [         MRM_POS_W-1:0] step_sel;
  wire [             SLICE_W:0] low_sum;

  // Event pipeline
  reg                           valid_s1;
  reg  [         MRM_POS_W-1:0] pos_s1;
  reg  [    MRM_EV_PULSE_W-1:0] pulse_s1;
  reg                           neg_s1;
  reg  [             SEG_W-1:0] seg_s1;
  reg  [    MRM_EV_BLOCK_W-1:0] block_s1;
  reg                           cir_s1;
  reg                           cir_first_s1;
  reg                           chk_first_s1;
  reg                           block_last_s1;
  reg                           seg1_last_s1;
  reg                           last_s1;
  reg                           seg_first_s1;
  reg                           valid_s2;
  reg  [          MRM_EV_W-1:0] event_s2;
  reg  [        MRM_FRAC_W-1:0] resid_s2;
  reg                           cir_s2;
  reg                           last_s2;
  reg  [         MRM_IDX_W-1:0] pos_s2;
  wire [         MRM_IDX_W-1:0] pos_round;

  // Span end
  reg                           span_valid_q;
  reg  [         MRM_IDX_W-1:0] span_end_q;

  wire                          resid_valid;
  wire                          resid_clear;
  wire                          jit_valid;
  wire                          jit_clear;

  assign desc_spacing = seq_desc[MRM_D_SPACING_LSB+:MRM_D_SPACING_W];
  assign desc_nseg = seq_desc[MRM_D_NSEG_LSB+:MRM_D_NSEG_W];
  assign desc_place = seq_desc[MRM_D_PLACE_LSB];
  assign desc_window = seq_desc[MRM_D_WINDOW_LSB+:MRM_D_WINDOW_W];
  assign desc_sts_offset = seq_desc[MRM_D_STS_OFFSET_LSB+:MRM_D_STS_OFFSET_W];
  assign desc_seg_len[0] = seq_desc[MRM_D_SEG_LEN0_LSB+:MRM_D_SEG_LEN_W];
  assign desc_seg_len[1] = seq_desc[MRM_D_SEG_LEN1_LSB+:MRM_D_SEG_LEN_W];
  assign desc_seg_len[2] = seq_desc[MRM_D_SEG_LEN2_LSB+:MRM_D_SEG_LEN_W];
  assign desc_seg_len[3] = seq_desc[MRM_D_SEG_LEN3_LSB+:MRM_D_SEG_LEN_W];
  assign desc_gap[0] = seq_desc[MRM_D_GAP0_LSB+:MRM_D_GAP_W];
  assign desc_gap[1] = seq_desc[MRM_D_GAP1_LSB+:MRM_D_GAP_W];
  assign desc_gap[2] = seq_desc[MRM_D_GAP2_LSB+:MRM_D_GAP_W];
  assign desc_drift = seq_desc[MRM_D_DRIFT_LSB+:RATIO_W];

  // Start once per arm
  assign start = seq_arm && !started_q && !seq_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (!seq_arm) begin
      started_q <= 1'b0;
    end else if (start) begin
      started_q <= 1'b1;
    end
  end

  // Job setup over three cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      setup_step_q   <= 2'd0;
      gapmul_start_q <= 1'b0;
    end else begin
      gapmul_start_q <= 1'b0;
      if (seq_end) begin
        state_q <= ST_IDLE;
      end else if (start) begin
        state_q      <= ST_SETUP;
        setup_step_q <= 2'd0;
      end else if (state_q == ST_SETUP) begin
        setup_step_q <= setup_step_q + 1'b1;
        if (setup_step_q == 2'd2) begin
          state_q        <= ST_RUN;
          gapmul_start_q <= 1'b1;
        end
      end else if (state_q == ST_RUN && issue && frame_last) begin
        state_q <= ST_DONE;
      end
    end
  end

  // Drift ratio, step and pulse counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ratio_q           <= {RATIO_W{1'b0}};
      step_q            <= {MRM_POS_W{1'b0}};
      seg_last_idx_q[0] <= {MRM_D_SEG_LEN_W{1'b0}};
      seg_last_idx_q[1] <= {MRM_D_SEG_LEN_W{1'b0}};
      seg_last_idx_q[2] <= {MRM_D_SEG_LEN_W{1'b0}};
      seg_last_idx_q[3] <= {MRM_D_SEG_LEN_W{1'b0}};
      pair_sum_q[0]     <= {COUNT_W{1'b0}};
      pair_sum_q[1]     <= {COUNT_W{1'b0}};
      n_checked_q       <= {COUNT_W{1'b0}};
      block_size_m1_q   <= {IN_BLOCK_W{1'b0}};
    end else if (state_q == ST_SETUP) begin
      case (setup_step_q)
        2'd0: begin
          ratio_q <= {desc_drift[RATIO_W-1:17] + ONE_HIGH, desc_drift[16:0]};
          seg_last_idx_q[0] <= desc_seg_len[0] - 1'b1;
          seg_last_idx_q[1] <= desc_seg_len[1] - 1'b1;
          seg_last_idx_q[2] <= desc_seg_len[2] - 1'b1;
          seg_last_idx_q[3] <= desc_seg_len[3] - 1'b1;
          pair_sum_q[0] <= (desc_place ? {COUNT_W{1'b0}} : {2'b00, desc_seg_len[0]}) +
              ((desc_nseg >= 2'd1) ? {2'b00, desc_seg_len[1]} : {COUNT_W{1'b0}});
          pair_sum_q[1] <= ((desc_nseg >= 2'd2) ? {2'b00, desc_seg_len[2]} : {COUNT_W{1'b0}}) +
              ((desc_nseg == 2'd3) ? {2'b00, desc_seg_len[3]} : {COUNT_W{1'b0}});
        end
        2'd1: begin
          case (desc_spacing)
            MRM_SPACING_4: step_q <= {{(MRM_POS_W - RATIO_W - 3) {1'b0}}, ratio_q, 3'd0};
            MRM_SPACING_8: step_q <= {{(MRM_POS_W - RATIO_W - 4) {1'b0}}, ratio_q, 4'd0};
            default: step_q <= {{(MRM_POS_W - RATIO_W - 5) {1'b0}}, ratio_q, 5'd0};
          endcase
          n_checked_q <= pair_sum_q[0] + pair_sum_q[1];
        end
        default: begin
          block_size_m1_q <= n_checked_q[COUNT_W-1:6] - 1'b1;
        end
      endcase
    end
  end

  mrm_sched_gapmul gapmul (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (gapmul_start_q),
      .ratio    (ratio_q),
      .base_step(step_q),
      .gap0     (desc_gap[0]),
      .gap1     (desc_gap[1]),
      .gap2     (desc_gap[2]),
      .ready    (gap_ready),
      .gap_step0(gap_step[0]),
      .gap_step1(gap_step[1]),
      .gap_step2(gap_step[2])
  );

  // Pulse flags from the counters
  assign seg_first = (in_seg_q == {MRM_D_SEG_LEN_W{1'b0}});
  assign seg_last = (in_seg_q == seg_last_idx_q[seg_q]);
  assign frame_last = seg_last && (seg_q == desc_nseg);
  assign gap_next = seg_last && !frame_last;
  assign checked = !desc_place || (seg_q != 2'd0);
  assign block_last = checked &&
      (in_block_q == block_size_m1_q + {{(IN_BLOCK_W - 1) {1'b0}}, (block_q < n_checked_q[5:0])});

  // Issue from the first phase only
  assign issue = (state_q == ST_RUN) && !phase_q && !seq_end && room && blk_full_q &&
      (!gap_next || gap_ready);
  assign step_sel = !gap_next ? step_q : (seg_q == 2'd0) ? gap_step[0] :
      (seg_q == 2'd1) ? gap_step[1] : gap_step[2];
  assign low_sum = {1'b0, acc_low_q} + {1'b0, step_sel[SLICE_W-1:0]};

  // Advance the position accumulator over two cycles, the low slice when an
  // event issues and the high slice with the registered carry in the next.
  // Events issue only from the first phase, so the issue decision always
  // sees a settled position.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q     <= 1'b0;
      acc_low_q   <= {SLICE_W{1'b0}};
      acc_high_q  <= {SLICE_W{1'b0}};
      acc_carry_q <= 1'b0;
      step_high_q <= {SLICE_W{1'b0}};
    end else if (start || seq_end) begin
      phase_q <= 1'b0;
      acc_low_q <= {SLICE_W{1'b0}};
      acc_high_q <= {
        {(MRM_POS_W - MRM_FRAC_W - MRM_D_STS_OFFSET_W) {1'b0}},
        desc_sts_offset,
        {(MRM_FRAC_W - SLICE_W) {1'b0}}
      };
      acc_carry_q <= 1'b0;
    end else if (issue) begin
      phase_q     <= 1'b1;
      acc_low_q   <= low_sum[SLICE_W-1:0];
      acc_carry_q <= low_sum[SLICE_W];
      step_high_q <= step_sel[MRM_POS_W-1:SLICE_W];
    end else if (phase_q) begin
      phase_q    <= 1'b0;
      acc_high_q <= acc_high_q + step_high_q + {{(SLICE_W - 1) {1'b0}}, acc_carry_q};
    end
  end

  // Advance pulse, segment and block counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_q    <= {MRM_EV_PULSE_W{1'b0}};
      seg_q      <= {SEG_W{1'b0}};
      in_seg_q   <= {MRM_D_SEG_LEN_W{1'b0}};
      block_q    <= {MRM_EV_BLOCK_W{1'b0}};
      in_block_q <= {IN_BLOCK_W{1'b0}};
    end else if (start || seq_end) begin
      pulse_q    <= {MRM_EV_PULSE_W{1'b0}};
      seg_q      <= {SEG_W{1'b0}};
      in_seg_q   <= {MRM_D_SEG_LEN_W{1'b0}};
      block_q    <= {MRM_EV_BLOCK_W{1'b0}};
      in_block_q <= {IN_BLOCK_W{1'b0}};
    end else if (issue) begin
      pulse_q <= pulse_q + 1'b1;
      if (seg_last) begin
        seg_q    <= seg_q + 1'b1;
        in_seg_q <= {MRM_D_SEG_LEN_W{1'b0}};
      end else begin
        in_seg_q <= in_seg_q + 1'b1;
      end
      if (block_last) begin
        block_q    <= block_q + 1'b1;
        in_block_q <= {IN_BLOCK_W{1'b0}};
      end else if (checked) begin
        in_block_q <= in_block_q + 1'b1;
      end
    end
  end

  // Take a keystream block when the previous one is spent. A block taken
  // in the seq_end cycle is cleared here and in the keystream buffer, so the
  // ready leaves seq_end out and has no path from an input port.
  assign sts_blk_ready = (state_q == ST_RUN) && !blk_full_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_q      <= {BLK_W{1'b0}};
      blk_full_q <= 1'b0;
    end else if (start || seq_end) begin
      blk_q      <= {BLK_W{1'b0}};
      blk_full_q <= 1'b0;
    end else if (sts_blk_valid && sts_blk_ready) begin
      blk_q      <= sts_blk_data;
      blk_full_q <= 1'b1;
    end else if (issue) begin
      blk_q <= {blk_q[BLK_W-2:0], 1'b0};
      if (pulse_q[BLK_BIT_W-1:0] == {BLK_BIT_W{1'b1}} || frame_last) begin
        blk_full_q <= 1'b0;
      end
    end
  end

  // Capture the issued pulse
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= issue;
    end
  end

  // Keep a polarity no longer than its job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neg_s1 <= 1'b0;
    end else if (seq_end) begin
      neg_s1 <= 1'b0;
    end else if (issue) begin
      neg_s1 <= blk_q[BLK_W-1];
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      pos_s1 <= {acc_high_q, acc_low_q};
      pulse_s1 <= pulse_q;
      seg_s1 <= seg_q;
      block_s1 <= checked ? block_q : {MRM_EV_BLOCK_W{1'b0}};
      cir_s1 <= checked;
      cir_first_s1  <= (pulse_q == {MRM_EV_PULSE_W{1'b0}}) ||
          (desc_place && seg_q == 2'd1 && seg_first);
      chk_first_s1  <= desc_place ? (seg_q == 2'd1 && seg_first) :
          (pulse_q == {MRM_EV_PULSE_W{1'b0}});
      block_last_s1 <= block_last;
      seg1_last_s1 <= seg_last && (seg_q == 2'd0);
      last_s1 <= frame_last;
      seg_first_s1 <= seg_first;
    end
  end

  // Round the position and pack the event
  assign pos_round = pos_s1[MRM_POS_W-1:MRM_FRAC_W] +
      {{(MRM_IDX_W - 1) {1'b0}}, pos_s1[MRM_FRAC_W-1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && !seq_end;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_s2 <= {MRM_EV_W{1'b0}};
    end else if (seq_end) begin
      event_s2 <= {MRM_EV_W{1'b0}};
    end else if (valid_s1) begin
      event_s2                                   <= {MRM_EV_W{1'b0}};
      event_s2[MRM_EV_PULSE_LSB+:MRM_EV_PULSE_W] <= pulse_s1;
      event_s2[MRM_EV_POS_LSB+:MRM_IDX_W]        <= pos_round;
      event_s2[MRM_EV_NEG_LSB]                   <= neg_s1;
      event_s2[MRM_EV_SEG_LSB+:SEG_W]            <= seg_s1;
      event_s2[MRM_EV_BLOCK_LSB+:MRM_EV_BLOCK_W] <= block_s1;
      event_s2[MRM_EV_CIR_LSB]                   <= cir_s1;
      event_s2[MRM_EV_CIR_FIRST_LSB]             <= cir_first_s1;
      event_s2[MRM_EV_CHECKED_LSB]               <= cir_s1;
      event_s2[MRM_EV_CHK_FIRST_LSB]             <= chk_first_s1;
      event_s2[MRM_EV_BLOCK_LAST_LSB]            <= block_last_s1;
      event_s2[MRM_EV_SEG1_LAST_LSB]             <= seg1_last_s1;
      event_s2[MRM_EV_LAST_LSB]                  <= last_s1;
      event_s2[MRM_EV_SEG_FIRST_LSB]             <= seg_first_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      resid_s2 <= pos_s1[MRM_FRAC_W-1:0];
      cir_s2   <= cir_s1;
      last_s2  <= last_s1;
      pos_s2   <= pos_round;
    end
  end

  // Drop an event that reaches the buffer in the cycle of seq_end, which has
  // already lowered seq_arm and flushes the buffer
  wire event_write;

  assign event_write = valid_s2 && !seq_end;

  mrm_sched_evbuf evbuf (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (seq_end),
      .issue_ptr(pulse_q[PTR_W-1:0]),
      .room     (room),
      .wr_en    (event_write),
      .wr_data  (event_s2),
      .c_valid  (sch_c_valid),
      .c_ready  (sch_c_ready),
      .c_event  (sch_c_event),
      .k_valid  (sch_k_valid),
      .k_ready  (sch_k_ready),
      .k_event  (sch_k_event)
  );

  // Publish the span end with the last event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_valid_q <= 1'b0;
      span_end_q   <= {MRM_IDX_W{1'b0}};
    end else if (start || seq_end) begin
      span_valid_q <= 1'b0;
    end else if (valid_s2 && last_s2) begin
      span_valid_q <= 1'b1;
      span_end_q   <= pos_s2 + {{(MRM_IDX_W - MRM_D_WINDOW_W) {1'b0}}, desc_window};
    end
  end

  assign sch_span_valid = span_valid_q;
  assign sch_span_end = span_end_q;

  // Keep a finished mean until the next arm and drop one still in progress
  assign resid_clear = start || (seq_end && !resid_valid);

  mrm_sched_resid resid (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (resid_clear),
      .in_valid   (event_write),
      .in_add     (cir_s2),
      .in_last    (last_s2),
      .in_resid   (resid_s2),
      .n_cir      (n_checked_q),
      .resid_valid(resid_valid),
      .resid_q10  (sch_resid_q10)
  );

  // Sum the residual spread over the checked pulses, kept like the mean
  assign jit_clear = start || (seq_end && !jit_valid);

  mrm_sched_jitter jitter (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (jit_clear),
      .in_valid (event_write),
      .in_add   (cir_s2),
      .in_last  (last_s2),
      .in_resid (resid_s2),
      .jit_valid(jit_valid),
      .jit_s1   (sch_jit_s1),
      .jit_s2   (sch_jit_s2)
  );

  assign sch_jit_valid   = jit_valid;
  assign sch_resid_valid = resid_valid;
  assign sch_n_checked   = {{(RESID_W - COUNT_W) {1'b0}}, n_checked_q};

endmodule
