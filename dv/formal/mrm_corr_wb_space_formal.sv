// Correlator write-back spacing proof harness

module mrm_corr_wb_space_formal #(
    parameter int Lanes = 16,
    parameter int Wmax  = 64,
    parameter int Swin  = 32
) (
    input logic          clk,
    input logic          rst_n,
    input logic [1023:0] seq_desc,
    input logic          seq_arm,
    input logic          seq_end,
    input logic          mf_valid,
    input logic          mf_sof,
    input logic [  19:0] mf_idx,
    input logic [  11:0] mf_i0,
    input logic [  11:0] mf_q0,
    input logic [  11:0] mf_i1,
    input logic [  11:0] mf_q1,
    input logic          sch_c_valid,
    input logic [  51:0] sch_c_event,
    input logic          fp_rd_req,
    input logic [   2:0] fp_rd_row,
    input logic          dma_rd_req,
    input logic [   2:0] dma_rd_row,
    input logic [   6:0] dma_rd_lane
);

  `include "mrm_defs.vh"

  localparam int Rows = Wmax / Lanes;
  localparam int RowW = $clog2(Rows);
  localparam int Gap = Lanes / MRM_FP_PAR;
  localparam int AgeW = $clog2(Gap) + 1;

  logic cor_wb_valid;
  logic wb_held;

  mrm_corr #(
      .LANES(Lanes),
      .WMAX (Wmax),
      .SWIN (Swin),
      .OPEN (4),
      .IDX_W(10)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_desc      (seq_desc),
      .seq_arm       (seq_arm),
      .seq_end       (seq_end),
      .mf_valid      (mf_valid),
      .mf_sof        (mf_sof),
      .mf_idx        (mf_idx),
      .mf_i0         (mf_i0),
      .mf_q0         (mf_q0),
      .mf_i1         (mf_i1),
      .mf_q1         (mf_q1),
      .sch_c_valid   (sch_c_valid),
      .sch_c_ready   (),
      .sch_c_event   (sch_c_event),
      .cor_done      (),
      .cor_overrun   (),
      .cor_wb_valid  (cor_wb_valid),
      .cor_wb_row    (),
      .cor_wb_i      (),
      .cor_wb_q      (),
      .fp_rd_req     (fp_rd_req),
      .fp_rd_row     (fp_rd_row[RowW-1:0]),
      .dma_rd_req    (dma_rd_req),
      .dma_rd_row    (dma_rd_row[RowW-1:0]),
      .dma_rd_lane   (dma_rd_lane[$clog2(Lanes)-1:0]),
      .cor_rd_valid  (),
      .cor_rd_tag    (),
      .cor_rd_row    (),
      .cor_rd_i      (),
      .cor_rd_q      (),
      .cor_lane_valid(),
      .cor_lane_i    (),
      .cor_lane_q    ()
  );

  assign wb_held = dut.u_issue.wb_hold_q && |(dut.u_issue.cand_ready_q & dut.u_issue.head_wb_q);

  // Start in reset. Later resets are free.
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Count the cycles since the last write-back row. A reset frees the next
  // row, as in the fp row proof.
  logic [AgeW-1:0] wb_age_q = AgeW'(Gap);
  always_ff @(posedge clk) begin
    if (!rst_n) wb_age_q <= AgeW'(Gap);
    else if (cor_wb_valid) wb_age_q <= AgeW'(1);
    else if (wb_age_q < AgeW'(Gap)) wb_age_q <= wb_age_q + AgeW'(1);
  end

  // Keep write-back rows at least LANES / MRM_FP_PAR cycles apart
  always_comb begin
    if (!first_q && rst_n) begin
      a_wb_spaced : assert (!cor_wb_valid || wb_age_q >= AgeW'(Gap));
    end
  end

  // Keep the hold of the last six cycles. A task issued in the cycle after
  // the hold lets go writes back five cycles later.
  logic [5:0] held_q = '0;
  always_ff @(posedge clk) held_q <= {held_q[4:0], wb_held};

  // Reach the hold, and a held row written back exactly the least spacing
  // after the row before
  always_ff @(posedge clk) begin
    if (!first_q && rst_n) begin
      c_wb_held : cover (wb_held);
      c_wb_at_gap : cover (cor_wb_valid && wb_age_q == AgeW'(Gap) && held_q[5]);
    end
  end

endmodule
