// Pulse position proof harness

module mrm_sched_pos_formal #(
    parameter int SegLenMax = 2,
    parameter int GapLimit = 16,
    parameter int DriftLimit = 1 << 25
) (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_arm,
    input logic        seq_end,
    input logic [ 1:0] spacing,
    input logic [ 1:0] nseg,
    input logic        place,
    input logic [15:0] sts_offset,
    input logic [12:0] seg_len0,
    input logic [12:0] seg_len1,
    input logic [12:0] seg_len2,
    input logic [12:0] seg_len3,
    input logic [15:0] gap0,
    input logic [15:0] gap1,
    input logic [15:0] gap2,
    input logic [31:0] drift,
    input logic        sts_blk_valid,
    input logic        c_ready,
    input logic        k_ready
);

  `include "mrm_defs.vh"

  localparam int AccW = MRM_POS_W;
  localparam int StepW = 18;
  localparam int RatioW = 31;
  localparam int DiffW = AccW + 2;
  localparam int GapW = $clog2(GapLimit);
  localparam logic [RatioW-1:0] Unity = RatioW'(1) << MRM_FRAC_W;

  // Descriptor of the job, only the fields the scheduler reads
  logic [MRM_DESC_W-1:0] seq_desc;

  always_comb begin
    seq_desc                                                 = '0;
    seq_desc[MRM_D_SPACING_LSB+:MRM_D_SPACING_W]             = spacing;
    seq_desc[MRM_D_NSEG_LSB+:MRM_D_NSEG_W]                   = nseg;
    seq_desc[MRM_D_PLACE_LSB]                                = place;
    seq_desc[MRM_D_STS_OFFSET_LSB+:MRM_D_STS_OFFSET_W]       = sts_offset;
    seq_desc[MRM_D_SEG_LEN0_LSB+:MRM_D_SEG_LEN_W]            = seg_len0;
    seq_desc[MRM_D_SEG_LEN1_LSB+:MRM_D_SEG_LEN_W]            = seg_len1;
    seq_desc[MRM_D_SEG_LEN2_LSB+:MRM_D_SEG_LEN_W]            = seg_len2;
    seq_desc[MRM_D_SEG_LEN3_LSB+:MRM_D_SEG_LEN_W]            = seg_len3;
    seq_desc[MRM_D_GAP0_LSB+:MRM_D_GAP_W]                    = gap0;
    seq_desc[MRM_D_GAP1_LSB+:MRM_D_GAP_W]                    = gap1;
    seq_desc[MRM_D_GAP2_LSB+:MRM_D_GAP_W]                    = gap2;
    seq_desc[MRM_D_DRIFT_LSB+:MRM_D_DRIFT_W]                 = drift;
  end

  logic                 sts_blk_ready;
  logic                 sch_c_valid;
  logic [ MRM_EV_W-1:0] sch_c_event;
  logic                 sch_k_valid;
  logic [ MRM_EV_W-1:0] sch_k_event;
  logic                 sch_span_valid;
  logic [MRM_IDX_W-1:0] sch_span_end;
  logic                 sch_resid_valid;
  logic [         15:0] sch_resid_q10;
  logic [         15:0] sch_n_checked;
  logic                 sch_jit_valid;
  logic [         30:0] sch_jit_s1;
  logic [         44:0] sch_jit_s2;

  mrm_sched dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_desc       (seq_desc),
      .seq_arm        (seq_arm),
      .seq_end        (seq_end),
      .sts_blk_valid  (sts_blk_valid),
      .sts_blk_ready  (sts_blk_ready),
      .sts_blk_data   ('0),
      .sch_c_valid    (sch_c_valid),
      .sch_c_ready    (c_ready),
      .sch_c_event    (sch_c_event),
      .sch_k_valid    (sch_k_valid),
      .sch_k_ready    (k_ready),
      .sch_k_event    (sch_k_event),
      .sch_span_valid (sch_span_valid),
      .sch_span_end   (sch_span_end),
      .sch_resid_valid(sch_resid_valid),
      .sch_resid_q10  (sch_resid_q10),
      .sch_n_checked  (sch_n_checked),
      .sch_jit_valid  (sch_jit_valid),
      .sch_jit_s1     (sch_jit_s1),
      .sch_jit_s2     (sch_jit_s2)
  );

  // Start in reset, then stay out of it
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q) assume (!rst_n);
    else assume (rst_n);
  end

  // Sequencer protocol: no job is armed in the first cycle after reset,
  // seq_arm falls only with the seq_end pulse, and the descriptor changes
  // only while no job is armed
  logic                  arm_q;
  logic                  settled_q;
  logic [MRM_DESC_W-1:0] desc_q;

  always_ff @(posedge clk) begin
    arm_q      <= seq_arm && rst_n;
    settled_q  <= rst_n;
    desc_q     <= seq_desc;
  end

  always_comb begin
    if (!settled_q) assume (!seq_arm);
    if (!first_q) begin
      assume (!(seq_arm && seq_end));
      assume (!arm_q || seq_arm || seq_end);
      assume (!(seq_arm || arm_q) || seq_desc == desc_q);
    end
  end

  // Short segments and gaps, with the drift scaled up to 2^25 (3.1%) so
  // that a slip falls within the short frame
  always_comb begin
    assume (spacing != 2'd3);
    assume (seg_len0 >= 13'd1 && seg_len0 <= 13'(SegLenMax));
    assume (seg_len1 >= 13'd1 && seg_len1 <= 13'(SegLenMax));
    assume (seg_len2 >= 13'd1 && seg_len2 <= 13'(SegLenMax));
    assume (seg_len3 >= 13'd1 && seg_len3 <= 13'(SegLenMax));
    assume (gap0 < 16'(GapLimit) && gap1 < 16'(GapLimit) && gap2 < 16'(GapLimit));
    assume ($signed(drift) >= -DriftLimit && $signed(drift) <= DriftLimit);
  end

  // Reference accumulator of the specification, one step per written event
  logic                  write;
  logic [ MRM_EV_W-1:0] event_s2;
  logic [MRM_IDX_W-1:0] ev_pos;
  logic [   RatioW-1:0] ratio;
  logic [          5:0] spacing_samples;
  logic [     AccW-1:0] ratio_twice;
  logic [     AccW-1:0] base_step;
  logic [     GapW-1:0] gap_value       [3];
  logic [     AccW-1:0] gap_chain       [3][GapW+1];
  logic [     AccW-1:0] gap_step_now;
  logic [         12:0] seg_len_now;
  logic [         15:0] gap_now;
  logic                 seg_end;
  logic [    StepW-1:0] step_samples;
  logic [     AccW-1:0] increment;
  logic [     AccW-1:0] acc_q;
  logic [MRM_EV_PULSE_W-1:0] pulse_q;
  logic [          2:0] seg_q;
  logic [         12:0] in_seg_q;
  logic [MRM_IDX_W-1:0] prev_pos_q;
  logic [     AccW-1:0] prev_increment_q;
  logic                 have_prev_q;
  logic [    StepW-1:0] prev_step_q;
  logic                 prev_gap_q;
  logic                 gap_slip_q;
  logic                 gap_slip;
  logic [MRM_IDX_W-1:0] ref_pos;
  logic                 at_gap;
  logic [     AccW-1:0] acc_next;
  logic [          2:0] seg_next;
  logic [         12:0] in_seg_next;
  logic [MRM_IDX_W-1:0] pos_step;
  logic [    DiffW-1:0] step_error;

  assign write = dut.valid_s2 && !seq_end;
  assign event_s2 = dut.event_s2;
  assign ev_pos = event_s2[MRM_EV_POS_LSB+:MRM_IDX_W];
  assign ratio = Unity + drift[RatioW-1:0];
  assign spacing_samples = (spacing == MRM_SPACING_4) ? 6'd8 :
      (spacing == MRM_SPACING_8) ? 6'd16 : 6'd32;

  always_comb begin
    case (seg_q)
      3'd0: seg_len_now = seg_len0;
      3'd1: seg_len_now = seg_len1;
      3'd2: seg_len_now = seg_len2;
      default: seg_len_now = seg_len3;
    endcase
    case (seg_q)
      3'd0: gap_now = gap0;
      3'd1: gap_now = gap1;
      default: gap_now = gap2;
    endcase
  end

  // Form S * R and 2 * GAP * R as sums of shifted R, with S a power of two
  assign ratio_twice = {ratio, 1'b0};
  assign base_step = (spacing == MRM_SPACING_4) ? AccW'(ratio) << 3 :
      (spacing == MRM_SPACING_8) ? AccW'(ratio) << 4 : AccW'(ratio) << 5;
  assign gap_value[0] = gap0[GapW-1:0];
  assign gap_value[1] = gap1[GapW-1:0];
  assign gap_value[2] = gap2[GapW-1:0];

  for (genvar g = 0; g < 3; g++) begin : g_product
    always_comb begin
      gap_chain[g][0] = base_step;
      for (int bit_index = 0; bit_index < GapW; bit_index++) begin
        gap_chain[g][bit_index+1] = gap_chain[g][bit_index] +
            (gap_value[g][bit_index] ? ratio_twice << bit_index : '0);
      end
    end
  end

  assign gap_step_now = (seg_q == 3'd0) ? gap_chain[0][GapW] :
      (seg_q == 3'd1) ? gap_chain[1][GapW] : gap_chain[2][GapW];

  assign seg_end = in_seg_q == seg_len_now - 13'd1;
  assign at_gap = seg_end && seg_q < {1'b0, nseg};
  assign step_samples = StepW'(spacing_samples) + (at_gap ? {1'b0, gap_now, 1'b0} : '0);
  assign increment = at_gap ? gap_step_now : base_step;
  assign acc_next = acc_q + increment;
  assign seg_next = seg_end ? seg_q + 3'd1 : seg_q;
  assign in_seg_next = seg_end ? 13'd0 : in_seg_q + 13'd1;
  assign ref_pos = acc_q[AccW-1:MRM_FRAC_W] + MRM_IDX_W'(acc_q[MRM_FRAC_W-1]);
  assign pos_step = ev_pos - prev_pos_q;
  assign step_error = {2'b00, pos_step, MRM_FRAC_W'(0)} - {2'b00, prev_increment_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q            <= '0;
      pulse_q          <= '0;
      seg_q            <= '0;
      in_seg_q         <= '0;
      prev_pos_q       <= '0;
      prev_increment_q <= '0;
      have_prev_q      <= 1'b0;
      prev_step_q      <= '0;
      prev_gap_q       <= 1'b0;
      gap_slip_q       <= 1'b0;
    end else if (!seq_arm) begin
      acc_q       <= {sts_offset, MRM_FRAC_W'(0)};
      pulse_q     <= '0;
      seg_q       <= '0;
      in_seg_q    <= '0;
      have_prev_q <= 1'b0;
      gap_slip_q  <= 1'b0;
    end else if (write) begin
      acc_q            <= acc_next;
      pulse_q          <= pulse_q + 1'b1;
      seg_q            <= seg_next;
      in_seg_q         <= in_seg_next;
      prev_pos_q       <= ev_pos;
      prev_increment_q <= increment;
      have_prev_q      <= 1'b1;
      prev_step_q      <= step_samples;
      prev_gap_q       <= at_gap;
      if (gap_slip) gap_slip_q <= 1'b1;
    end
  end

  // Reach the end of the second segment after a slip at the gap before it
  assign gap_slip = have_prev_q && prev_gap_q && StepW'(pos_step) != prev_step_q;

  always_comb begin
    if (rst_n && !first_q && seq_arm && write) begin
      c_gap_slip : cover (gap_slip);
      c_second_segment : cover (seg_q == 3'd1 && seg_end && (gap_slip_q || gap_slip));
    end
  end

  // Events in order, inside the frame, at the reference positions
  logic check;
  assign check = rst_n && !first_q && seq_arm && write;

  always_comb begin
    if (check) begin
      a_pulse_order : assert (event_s2[MRM_EV_PULSE_LSB+:MRM_EV_PULSE_W] == pulse_q);
      a_in_frame : assert (seg_q <= {1'b0, nseg});
      a_position : assert (ev_pos == ref_pos);
      a_step : assert (!have_prev_q || ($signed(step_error) < $signed(DiffW'(Unity)) &&
          $signed(step_error) > -$signed(DiffW'(Unity))));
    end
  end

  // Gap step multiplier, cut from the design for this proof. Its steps
  // equal S * R + 2 * GAP * R whenever it is ready within a job, which
  // mrm_sched_gapmul proves from the operands taken at its start, and ready
  // may rise at any time, which covers its real 32-cycle run. The operands
  // are checked here to be the job's.
  logic running;
  logic gaps_own;

  assign running = dut.state_q == dut.ST_RUN || dut.state_q == dut.ST_DONE;
  assign gaps_own = running && !dut.gapmul_start_q;

  always_comb begin
    if (rst_n && !first_q && running) begin
      a_gap_operands : assert (dut.ratio_q == ratio && dut.step_q == base_step);
    end
  end

  always_comb begin
    if (rst_n && !first_q && gaps_own && dut.gapmul.ready) begin
      assume (dut.gapmul.gap_step0 == gap_chain[0][GapW]);
      assume (dut.gapmul.gap_step1 == gap_chain[1][GapW]);
      assume (dut.gapmul.gap_step2 == gap_chain[2][GapW]);
    end
  end

endmodule
