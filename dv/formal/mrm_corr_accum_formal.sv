// Correlator accumulation proof harness

// One job at LANES = 2 and WMAX = 8. The harness picks a symbolic pulse and
// a symbolic lag, keeps the lag's last written sum, and checks that the
// pulse lands on the lag exactly once, adding exactly s_p * y[t_p + lag].
module mrm_corr_accum_formal (
    input logic        clk,
    input logic        ev_valid,
    input logic        ev_neg,
    input logic        ev_last,
    input logic [ 3:0] ev_step,
    input logic        mf_valid,
    input logic [11:0] mf_i0,
    input logic [11:0] mf_q0,
    input logic [11:0] mf_i1,
    input logic [11:0] mf_q1,
    input logic        fp_rd_req,
    input logic [ 1:0] fp_rd_row,
    input logic        dma_rd_req,
    input logic [ 1:0] dma_rd_row,
    input logic [ 3:0] rows_in,
    input logic        place_in,
    input logic [ 2:0] seg2_in,
    input logic [ 2:0] pulse_in,
    input logic [ 2:0] lag_in
);

  `include "mrm_defs.vh"

  localparam int Lanes = 2;
  localparam int Wmax = 8;
  localparam int Rows = Wmax / Lanes;
  localparam int Swin = 16;
  localparam int Open = 4;
  localparam int IdxW = 7;
  localparam int SumW = 2 * MRM_CIR_W;

  logic                       rst_n;
  logic [     MRM_DESC_W-1:0] seq_desc;
  logic                       seq_arm;
  logic                       sch_c_ready;
  logic [       MRM_EV_W-1:0] sch_c_event;
  logic [      MRM_IDX_W-1:0] mf_idx;
  logic                       cor_done;
  logic                       cor_overrun;
  logic                       cor_wb_valid;
  logic [                1:0] cor_wb_row;
  logic [Lanes*MRM_CIR_W-1:0] cor_wb_i;
  logic [Lanes*MRM_CIR_W-1:0] cor_wb_q;
  logic                       cor_rd_valid;
  logic                       cor_rd_tag;
  logic [                1:0] cor_rd_row;
  logic [Lanes*MRM_CIR_W-1:0] cor_rd_i;
  logic [Lanes*MRM_CIR_W-1:0] cor_rd_q;

  // Symbolic job, pulse and lag, held from the first cycle on
  logic [                3:0] step_q = 4'd0;
  logic [                3:0] rows_q;
  logic                       place_q;
  logic [                2:0] seg2_q;
  logic [                2:0] pulse_q;
  logic [                2:0] lag_q;
  logic [                3:0] rows_held_q;
  logic                       place_held_q;
  logic [                2:0] seg2_held_q;
  logic [                2:0] pulse_held_q;
  logic [                2:0] lag_held_q;

  assign rows_q  = rows_in;
  assign place_q = place_in;
  assign seg2_q  = seg2_in;
  assign pulse_q = pulse_in;
  assign lag_q   = lag_in;

  always_ff @(posedge clk) begin
    rows_held_q  <= rows_in;
    place_held_q <= place_in;
    seg2_held_q  <= seg2_in;
    pulse_held_q <= pulse_in;
    lag_held_q   <= lag_in;
  end

  always_comb begin
    if (step_q != 4'd0) begin
      assume (rows_in == rows_held_q && place_in == place_held_q && seg2_in == seg2_held_q);
      assume (pulse_in == pulse_held_q && lag_in == lag_held_q);
    end
  end

  always_comb begin
    assume (rows_q >= 4'd1 && rows_q <= 4'd4);
    assume (lag_q < rows_q * Lanes);
    assume (seg2_q >= 3'd1);
  end

  // Reset in the first cycle, arm in the second
  always_ff @(posedge clk) if (step_q != 4'd15) step_q <= step_q + 4'd1;

  assign rst_n   = step_q != 4'd0;
  assign seq_arm = step_q >= 4'd1;

  always_comb begin
    seq_desc = '0;
    seq_desc[MRM_D_WINDOW_LSB+:MRM_D_WINDOW_W] = {rows_q, 1'b0};
    seq_desc[MRM_D_PLACE_LSB] = place_q;
  end

  // Events in order, at least one window's worth of tasks apart
  logic [    IdxW-1:0] pos_q = '0;
  logic [         2:0] index_q = '0;
  logic                last_taken_q = 1'b0;
  logic                wait_q = 1'b0;
  logic [MRM_EV_W-1:0] held_q;
  logic [    IdxW-1:0] ev_pos;
  logic                accept;

  assign ev_pos = (index_q == 3'd0) ? IdxW'(ev_step) : pos_q + IdxW'(ev_step);
  assign accept = ev_valid && sch_c_ready;

  always_comb begin
    sch_c_event = '0;
    sch_c_event[MRM_EV_PULSE_LSB+:3] = index_q;
    sch_c_event[MRM_EV_POS_LSB+:IdxW] = ev_pos;
    sch_c_event[MRM_EV_NEG_LSB] = ev_neg;
    sch_c_event[MRM_EV_CIR_FIRST_LSB] = (index_q == 3'd0) || (place_q && index_q == seg2_q);
    sch_c_event[MRM_EV_SEG1_LAST_LSB] = place_q && (index_q + 3'd1 == seg2_q);
    sch_c_event[MRM_EV_LAST_LSB] = ev_last;
  end

  always_comb begin
    assume (!ev_valid || seq_arm);
    assume (!ev_valid || !last_taken_q);
    assume (!ev_valid || index_q != 3'd7 || ev_last);
    assume (!ev_valid || index_q == 3'd0 || ev_step >= 4'(2 * rows_q));
    assume (!ev_valid || index_q == 3'd0 || ev_step <= 4'(2 * rows_q + 2));
    assume (!ev_valid || index_q != 3'd0 || ev_step <= 4'd3);
    assume (!wait_q || (ev_valid && sch_c_event == held_q));
  end

  always_ff @(posedge clk) begin
    wait_q <= ev_valid && !sch_c_ready && rst_n;
    held_q <= sch_c_event;
    if (accept) begin
      pos_q   <= ev_pos;
      index_q <= index_q + 3'd1;
      if (ev_last) last_taken_q <= 1'b1;
    end
  end

  // Sample pairs in order, inside the MF clamp
  logic [IdxW-1:0] count_q = '0;
  assign mf_idx = MRM_IDX_W'(count_q);

  always_comb begin
    assume (mf_valid == (step_q >= 4'd2));
    assume (!mf_valid || count_q < IdxW'(2 ** IdxW - 2));
    assume ($signed(mf_i0) >= -2047 && $signed(mf_q0) >= -2047);
    assume ($signed(mf_i1) >= -2047 && $signed(mf_q1) >= -2047);
  end

  always_ff @(posedge clk) if (mf_valid && rst_n) count_q <= count_q + IdxW'(2);

  mrm_corr #(
      .LANES(Lanes),
      .WMAX (Wmax),
      .SWIN (Swin),
      .OPEN (Open),
      .IDX_W(IdxW)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .seq_desc    (seq_desc),
      .seq_arm     (seq_arm),
      .seq_end     (1'b0),
      .mf_valid    (mf_valid),
      .mf_sof      (mf_valid && count_q == '0),
      .mf_idx      (mf_idx),
      .mf_i0       (mf_i0),
      .mf_q0       (mf_q0),
      .mf_i1       (mf_i1),
      .mf_q1       (mf_q1),
      .sch_c_valid (ev_valid),
      .sch_c_ready (sch_c_ready),
      .sch_c_event (sch_c_event),
      .cor_done    (cor_done),
      .cor_overrun (cor_overrun),
      .cor_wb_valid(cor_wb_valid),
      .cor_wb_row  (cor_wb_row),
      .cor_wb_i    (cor_wb_i),
      .cor_wb_q    (cor_wb_q),
      .fp_rd_req   (fp_rd_req),
      .fp_rd_row   (fp_rd_row),
      .dma_rd_req  (dma_rd_req),
      .dma_rd_row  (dma_rd_row),
      .cor_rd_valid(cor_rd_valid),
      .cor_rd_tag  (cor_rd_tag),
      .cor_rd_row  (cor_rd_row),
      .cor_rd_i    (cor_rd_i),
      .cor_rd_q    (cor_rd_q)
  );

  // Reads come after the frame and are covered in simulation
  always_comb begin
    assume (!fp_rd_req && !dma_rd_req);
  end

  // Capture the symbolic pulse and its sample at the symbolic lag
  logic                        seen_q = 1'b0;
  logic                        sample_q = 1'b0;
  logic                        overrun_q = 1'b0;
  logic        [     IdxW-1:0] target_q;
  logic                        neg_q;
  logic signed [         11:0] value_i_q;
  logic signed [         11:0] value_q_q;
  logic                        shadow_valid_q = 1'b0;
  logic signed [MRM_CIR_W-1:0] shadow_i_q;
  logic signed [MRM_CIR_W-1:0] shadow_q_q;
  logic        [          1:0] landings_q = 2'd0;

  logic                        seen_now;
  logic        [     IdxW-1:0] target_now;

  assign seen_now   = seen_q || (accept && index_q == pulse_q);
  assign target_now = seen_q ? target_q : ev_pos + IdxW'(lag_q);

  always_ff @(posedge clk) begin
    if (cor_overrun) overrun_q <= 1'b1;
    if (accept && index_q == pulse_q) begin
      seen_q   <= 1'b1;
      target_q <= target_now;
      neg_q    <= ev_neg;
    end
    if (mf_valid && seen_now && !sample_q) begin
      if (count_q == target_now) begin
        sample_q  <= 1'b1;
        value_i_q <= mf_i0;
        value_q_q <= mf_q0;
      end else if (count_q + IdxW'(1) == target_now) begin
        sample_q  <= 1'b1;
        value_i_q <= mf_i1;
        value_q_q <= mf_q1;
      end
    end
  end

  // Landings on the lag's row, as the bank sees them
  logic                        land;
  logic                        land_pulse;
  logic                        land_first;
  logic signed [MRM_CIR_W-1:0] land_i;
  logic signed [MRM_CIR_W-1:0] land_q;
  logic signed [MRM_CIR_W-1:0] prior_i;
  logic signed [MRM_CIR_W-1:0] prior_q;
  logic signed [         11:0] lane_i;
  logic signed [         11:0] lane_q;

  // Split the sum into the running value and the sample, which keeps the
  // solver away from comparing two chains of 26-bit adds.
  assign prior_i = lag_q[0] ? dut.u_lanes.g_lane[1].prior_i : dut.u_lanes.g_lane[0].prior_i;
  assign prior_q = lag_q[0] ? dut.u_lanes.g_lane[1].prior_q : dut.u_lanes.g_lane[0].prior_q;
  assign lane_i  = dut.lanes_s4[24*lag_q[0]+:12];
  assign lane_q  = dut.lanes_s4[24*lag_q[0]+12+:12];

  // Carry the task's pulse and first flag to the landing
  logic [2:0] task_pulse_s4;
  logic       task_first_s4;
  always_ff @(posedge clk) begin
    task_pulse_s4 <= dut.task_info_s3[3+:3];
    task_first_s4 <= dut.task_info_s3[1];
  end

  assign land = dut.task_valid_s4 && (dut.task_row_s4 == lag_q[2:1]);
  assign land_pulse = task_pulse_s4 == pulse_q;
  assign land_first = task_first_s4;
  assign land_i = dut.u_lanes.sum_s4[SumW*lag_q[0]+:MRM_CIR_W];
  assign land_q = dut.u_lanes.sum_s4[SumW*lag_q[0]+MRM_CIR_W+:MRM_CIR_W];

  always_ff @(posedge clk) begin
    if (land) begin
      shadow_valid_q <= 1'b1;
      shadow_i_q     <= land_i;
      shadow_q_q     <= land_q;
      if (land_pulse && landings_q != 2'd3) landings_q <= landings_q + 2'd1;
    end
  end

  // Every sample updates exactly the right accumulators once
  always_ff @(posedge clk) begin
    if (rst_n && !overrun_q && !cor_overrun) begin
      if (land && land_pulse) begin
        assert (sample_q);
        assert (land_first || shadow_valid_q);
        assert (prior_i == (land_first ? '0 : shadow_i_q));
        assert (prior_q == (land_first ? '0 : shadow_q_q));
        assert (lane_i == (neg_q ? -value_i_q : value_i_q));
        assert (lane_q == (neg_q ? -value_q_q : value_q_q));
        assert (land_i == prior_i + MRM_CIR_W'(lane_i) && land_q == prior_q + MRM_CIR_W'(lane_q));
        assert (landings_q == 2'd0);
      end
      if (cor_done && seen_q) begin
        assert (landings_q == 2'd1);
      end
      assert (!dut.task_valid_s4 || dut.task_row_s4 < rows_q);
    end
  end

  // Reachability of a full update and of a finished frame
  always_ff @(posedge clk) begin
    cover (rst_n && land && land_pulse && !land_first && pulse_q == 3'd2 && !overrun_q);
    cover (rst_n && cor_done && landings_q == 2'd1 && pulse_q == 3'd3 && !overrun_q);
    cover (rst_n && land && land_pulse && !land_first && rows_q == 4'd4 && !overrun_q);
  end

endmodule
