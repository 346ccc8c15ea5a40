// Correlator lanes and CIR banks

// The bank read for a task is issued in stage 3 and its sum is written in
// stage 4. A task that follows another on the same row reads the row before
// that write lands, so it takes the previous sum from the forward register.
module mrm_corr_lanes #(
    parameter LANES = 128,
    parameter ROWS  = 8,
    parameter ROW_W = $clog2(ROWS)
) (
    clk,
    rst_n,
    task_valid_s3,
    task_row_s3,
    task_valid_s4,
    task_row_s4,
    task_first_s4,
    task_wb_s4,
    lanes_s4,
    ext_valid,
    ext_tag,
    ext_row,
    wb_valid,
    wb_row,
    wb_i,
    wb_q,
    rd_valid,
    rd_tag,
    rd_row,
    rd_i,
    rd_q
);

  `include "mrm_defs.vh"

  localparam integer SAMPLE_W = 2 * MRM_MF_W;
  localparam integer SUM_W = 2 * MRM_CIR_W;

  input wire clk;
  input wire rst_n;
  input wire task_valid_s3;
  input wire [ROW_W-1:0] task_row_s3;
  input wire task_valid_s4;
  input wire [ROW_W-1:0] task_row_s4;
  input wire task_first_s4;
  input wire task_wb_s4;
  input wire [LANES*SAMPLE_W-1:0] lanes_s4;
  input wire ext_valid;
  input wire ext_tag;
  input wire [ROW_W-1:0] ext_row;
  output reg wb_valid;
  output reg [ROW_W-1:0] wb_row;
  output wire [LANES*MRM_CIR_W-1:0] wb_i;
  output wire [LANES*MRM_CIR_W-1:0] wb_q;
  output reg rd_valid;
  output reg rd_tag;
  output reg [ROW_W-1:0] rd_row;
  output wire [LANES*MRM_CIR_W-1:0] rd_i;
  output wire [LANES*MRM_CIR_W-1:0] rd_q;

  wire                   bank_rd_en;
  wire [      ROW_W-1:0] bank_rd_row;
  wire [LANES*SUM_W-1:0] bank_rd_data;
  wire [LANES*SUM_W-1:0] sum_s4;
  reg  [LANES*SUM_W-1:0] forward_q;
  reg                    forward_valid_q;
  reg  [      ROW_W-1:0] forward_row_q;
  wire                   forward_hit;

  // Share the read port, tasks first
  assign bank_rd_en  = task_valid_s3 || ext_valid;
  assign bank_rd_row = task_valid_s3 ? task_row_s3 : ext_row;

  assign forward_hit = forward_valid_q && (forward_row_q == task_row_s4);

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [MRM_CIR_W-1:0] stored_i;
      wire [MRM_CIR_W-1:0] stored_q;
      wire [MRM_CIR_W-1:0] prior_i;
      wire [MRM_CIR_W-1:0] prior_q;
      wire [MRM_CIR_W-1:0] base_i;
      wire [MRM_CIR_W-1:0] base_q;
      wire [MRM_CIR_W-1:0] term_i;
      wire [MRM_CIR_W-1:0] term_q;
      wire [ MRM_MF_W-1:0] sample_i;
      wire [ MRM_MF_W-1:0] sample_q;

      assign sample_i = lanes_s4[SAMPLE_W*lane+:MRM_MF_W];
      assign sample_q = lanes_s4[SAMPLE_W*lane+MRM_MF_W+:MRM_MF_W];

      // Pick the running sum
      assign stored_i = forward_hit ? forward_q[SUM_W*lane+:MRM_CIR_W] :
          bank_rd_data[SUM_W*lane+:MRM_CIR_W];
      assign stored_q = forward_hit ? forward_q[SUM_W*lane+MRM_CIR_W+:MRM_CIR_W] :
          bank_rd_data[SUM_W*lane+MRM_CIR_W+:MRM_CIR_W];
      assign prior_i = task_first_s4 ? {MRM_CIR_W{1'b0}} : stored_i;
      assign prior_q = task_first_s4 ? {MRM_CIR_W{1'b0}} : stored_q;

      // Add the signed sample, one add per component
      assign term_i = {{(MRM_CIR_W - MRM_MF_W) {sample_i[MRM_MF_W-1]}}, sample_i};
      assign term_q = {{(MRM_CIR_W - MRM_MF_W) {sample_q[MRM_MF_W-1]}}, sample_q};
      assign base_i = prior_i + term_i;
      assign base_q = prior_q + term_q;
      assign sum_s4[SUM_W*lane+:SUM_W] = {base_q, base_i};

      mrm_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(SUM_W)
      ) u_bank (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (task_valid_s4),
          .wr_addr(task_row_s4),
          .wr_data(sum_s4[SUM_W*lane+:SUM_W]),
          .rd_en  (bank_rd_en),
          .rd_addr(bank_rd_row),
          .rd_data(bank_rd_data[SUM_W*lane+:SUM_W])
      );

      assign wb_i[MRM_CIR_W*lane+:MRM_CIR_W] = forward_q[SUM_W*lane+:MRM_CIR_W];
      assign wb_q[MRM_CIR_W*lane+:MRM_CIR_W] = forward_q[SUM_W*lane+MRM_CIR_W+:MRM_CIR_W];
      assign rd_i[MRM_CIR_W*lane+:MRM_CIR_W] = bank_rd_data[SUM_W*lane+:MRM_CIR_W];
      assign rd_q[MRM_CIR_W*lane+:MRM_CIR_W] = bank_rd_data[SUM_W*lane+MRM_CIR_W+:MRM_CIR_W];
    end
  endgenerate

  // Keep the last written row for forwarding and write-back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid_q <= 1'b0;
      wb_valid        <= 1'b0;
    end else begin
      forward_valid_q <= task_valid_s4;
      wb_valid        <= task_valid_s4 && task_wb_s4;
    end
  end

  always @(posedge clk) begin
    if (task_valid_s4) begin
      forward_q     <= sum_s4;
      forward_row_q <= task_row_s4;
      wb_row        <= task_row_s4;
    end
  end

  // Answer reads in the cycle after the bank read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
    end else begin
      rd_valid <= ext_valid && !task_valid_s3;
    end
  end

  always @(posedge clk) begin
    rd_tag <= ext_tag;
    rd_row <= ext_row;
  end

endmodule
