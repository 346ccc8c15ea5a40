// Correlator row read answer proof harness

module mrm_corr_answer_formal (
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
    input logic [   1:0] fp_rd_row,
    input logic          dma_rd_req,
    input logic [   1:0] dma_rd_row,
    input logic          dma_rd_lane
);

  localparam int Lanes = 2;

  logic                cor_rd_valid;
  logic                cor_rd_tag;
  logic [         1:0] cor_rd_row;
  logic [Lanes*26-1:0] cor_rd_i;
  logic [Lanes*26-1:0] cor_rd_q;

  mrm_corr #(
      .LANES(Lanes),
      .WMAX (8),
      .SWIN (16),
      .OPEN (4),
      .IDX_W(7)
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
      .cor_wb_valid  (),
      .cor_wb_row    (),
      .cor_wb_i      (),
      .cor_wb_q      (),
      .fp_rd_req     (fp_rd_req),
      .fp_rd_row     (fp_rd_row),
      .dma_rd_req    (dma_rd_req),
      .dma_rd_row    (dma_rd_row),
      .dma_rd_lane   (dma_rd_lane),
      .cor_rd_valid  (cor_rd_valid),
      .cor_rd_tag    (cor_rd_tag),
      .cor_rd_row    (cor_rd_row),
      .cor_rd_i      (cor_rd_i),
      .cor_rd_q      (cor_rd_q),
      .cor_lane_valid(),
      .cor_lane_i    (),
      .cor_lane_q    ()
  );

  // Start in reset. Later resets are free.
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Keep fp's last two requests
  logic       req1_q = 1'b0;
  logic       req2_q = 1'b0;
  logic [1:0] req1_row_q;
  logic [1:0] req2_row_q;
  always_ff @(posedge clk) begin
    req1_q     <= fp_rd_req;
    req2_q     <= req1_q;
    req1_row_q <= fp_rd_row;
    req2_row_q <= req1_row_q;
  end

  // Answer fp only two cycles after its request, with the requested row
  always_comb begin
    if (!first_q && rst_n) begin
      a_answer_requested : assert (!(cor_rd_valid && !cor_rd_tag) || req2_q);
      a_answer_row : assert (!(cor_rd_valid && !cor_rd_tag) || cor_rd_row == req2_row_q);
    end
  end

  // Reach an answer to fp
  always_ff @(posedge clk) begin
    if (!first_q && rst_n) c_answer : cover (cor_rd_valid && !cor_rd_tag);
  end

endmodule
