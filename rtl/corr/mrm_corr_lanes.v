// Correlator lanes and CIR banks

module mrm_corr_lanes #(
    parameter LANES       = 128,
    parameter ROWS        = 8,
    parameter ROW_W       = $clog2(ROWS),
    parameter GROUP_LANES = 4,
    parameter BANK_LANES  = 16
) (
    clk,
    rst_n,
    seq_end,
    task_valid_s2,
    task_row_s2,
    task_valid_s3,
    task_row_s3,
    task_first_s3,
    task_valid_s4,
    task_row_s4,
    task_wb_s4,
    lanes_s4,
    ext_row_req,
    ext_lane_req,
    ext_req_row,
    ext_req_lane,
    ext_valid,
    ext_tag,
    ext_row,
    ext_lane,
    wb_valid,
    wb_row,
    wb_i,
    wb_q,
    rd_valid,
    rd_tag,
    rd_row,
    rd_i,
    rd_q,
    lane_valid,
    lane_i,
    lane_q
);

  `include "mrm_defs.vh"

  localparam integer LANE_W = $clog2(LANES);
  localparam integer SAMPLE_W = 2 * MRM_MF_W;
  localparam integer SUM_W = 2 * MRM_CIR_W;
  localparam integer GROUP_SIZE = (LANES < GROUP_LANES) ? LANES : GROUP_LANES;
  localparam integer GROUPS = LANES / GROUP_SIZE;
  localparam integer BANK_SIZE = (LANES < BANK_LANES) ? LANES : BANK_LANES;
  localparam integer BANKS = LANES / BANK_SIZE;
  localparam integer BANK_W = BANK_SIZE * SUM_W;
  localparam integer BANK_LANE_W = $clog2(BANK_SIZE);

  input wire clk;
  input wire rst_n;
  input wire seq_end;
  input wire task_valid_s2;
  input wire [ROW_W-1:0] task_row_s2;
  input wire task_valid_s3;
  input wire [ROW_W-1:0] task_row_s3;
  input wire task_first_s3;
  input wire task_valid_s4;
  input wire [ROW_W-1:0] task_row_s4;
  input wire task_wb_s4;
  input wire [LANES*SAMPLE_W-1:0] lanes_s4;
  input wire ext_row_req;
  input wire ext_lane_req;
  input wire [ROW_W-1:0] ext_req_row;
  input wire [LANE_W-1:0] ext_req_lane;
  input wire ext_valid;
  input wire ext_tag;
  input wire [ROW_W-1:0] ext_row;
  input wire [LANE_W-1:0] ext_lane;
  output reg wb_valid;
  output reg [ROW_W-1:0] wb_row;
  output wire [LANES*MRM_CIR_W-1:0] wb_i;
  output wire [LANES*MRM_CIR_W-1:0] wb_q;
  output reg rd_valid;
  output reg rd_tag;
  output reg [ROW_W-1:0] rd_row;
  output wire [LANES*MRM_CIR_W-1:0] rd_i;
  output wire [LANES*MRM_CIR_W-1:0] rd_q;
  output reg lane_valid;
  output reg [MRM_CIR_W-1:0] lane_i;
  output reg [MRM_CIR_W-1:0] lane_q;

  wire [LANES*SUM_W-1:0] bank_rd_data;
  wire [LANES*SUM_W-1:0] sum_s4;
  reg  [LANES*SUM_W-1:0] forward_q;
  wire                   task_keep_s2;
  wire                   task_keep_s3;
  wire                   forward_hit_s3;
  reg  [     LANE_W-1:0] rd_lane;
  wire [      SUM_W-1:0] lane_sum;
  wire [      BANKS-1:0] bank_req;

  // Sum selects, one copy per lane group
  reg  [     GROUPS-1:0] use_forward_s4;
  reg  [     GROUPS-1:0] use_bank_s4;

  assign task_keep_s2   = task_valid_s2 && !seq_end;
  assign task_keep_s3   = task_valid_s3 && !seq_end;

  // A task that follows another on the same row reads the bank at the edge
  // that writes it, so the RAM returns the old sum and the task takes the
  // previous sum from the forward register. A write one cycle older comes
  // back from the RAM wrapper's own forwarding.
  assign forward_hit_s3 = task_valid_s4 && (task_row_s4 == task_row_s3);

  // Keep each group of BANK_SIZE lanes in one RAM of one row per word. At 16
  // lanes and 8 rows the word is 832 bits, which the wrapper tiles from
  // register file macros.
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [LANE_W-1:0] BANK_ID = bank;

      wire lane_in_bank;

      // Read every bank for fp, only the lane's own bank for the DMA
      assign lane_in_bank   = (ext_req_lane >> BANK_LANE_W) == BANK_ID;
      assign bank_req[bank] = ext_row_req || (ext_lane_req && lane_in_bank);

      mrm_corr_bank #(
          .ROWS (ROWS),
          .ROW_W(ROW_W),
          .WIDTH(BANK_W)
      ) u_bank (
          .clk         (clk),
          .rst_n       (rst_n),
          .task_keep_s2(task_keep_s2),
          .task_row_s2 (task_row_s2),
          .task_keep_s3(task_keep_s3),
          .task_row_s3 (task_row_s3),
          .ext_req     (bank_req[bank]),
          .ext_req_row (ext_req_row),
          .sum_s4      (sum_s4[BANK_W*bank+:BANK_W]),
          .rd_data     (bank_rd_data[BANK_W*bank+:BANK_W])
      );
    end
  endgenerate

  // Register the sum selects a stage early
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          use_forward_s4[group] <= 1'b0;
          use_bank_s4[group]    <= 1'b0;
        end else begin
          use_forward_s4[group] <= !task_first_s3 && forward_hit_s3;
          use_bank_s4[group]    <= !task_first_s3 && !forward_hit_s3;
        end
      end
    end
  endgenerate

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam integer GROUP = lane / GROUP_SIZE;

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

      // Pick the running sum, zero for the first task of a row
      assign prior_i = ({MRM_CIR_W{use_forward_s4[GROUP]}} & forward_q[SUM_W*lane+:MRM_CIR_W]) |
          ({MRM_CIR_W{use_bank_s4[GROUP]}} & bank_rd_data[SUM_W*lane+:MRM_CIR_W]);
      assign prior_q =
          ({MRM_CIR_W{use_forward_s4[GROUP]}} & forward_q[SUM_W*lane+MRM_CIR_W+:MRM_CIR_W]) |
          ({MRM_CIR_W{use_bank_s4[GROUP]}} & bank_rd_data[SUM_W*lane+MRM_CIR_W+:MRM_CIR_W]);

      // Add the signed sample, one add per component
      assign term_i = {{(MRM_CIR_W - MRM_MF_W) {sample_i[MRM_MF_W-1]}}, sample_i};
      assign term_q = {{(MRM_CIR_W - MRM_MF_W) {sample_q[MRM_MF_W-1]}}, sample_q};
      assign base_i = prior_i + term_i;
      assign base_q = prior_q + term_q;
      assign sum_s4[SUM_W*lane+:SUM_W] = {base_q, base_i};

      assign wb_i[MRM_CIR_W*lane+:MRM_CIR_W] = forward_q[SUM_W*lane+:MRM_CIR_W];
      assign wb_q[MRM_CIR_W*lane+:MRM_CIR_W] = forward_q[SUM_W*lane+MRM_CIR_W+:MRM_CIR_W];
      assign rd_i[MRM_CIR_W*lane+:MRM_CIR_W] = bank_rd_data[SUM_W*lane+:MRM_CIR_W];
      assign rd_q[MRM_CIR_W*lane+:MRM_CIR_W] = bank_rd_data[SUM_W*lane+MRM_CIR_W+:MRM_CIR_W];
    end
  endgenerate

  // Keep the last written row for forwarding and write-back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid <= 1'b0;
    end else begin
      wb_valid <= task_valid_s4 && task_wb_s4;
    end
  end

  always @(posedge clk) begin
    if (task_valid_s4) begin
      forward_q <= sum_s4;
      wb_row    <= task_row_s4;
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
    rd_tag  <= ext_tag;
    rd_row  <= ext_row;
    rd_lane <= ext_lane;
  end

  // Register the DMA's lane of the row
  assign lane_sum = bank_rd_data[SUM_W*rd_lane+:SUM_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid <= 1'b0;
    end else begin
      lane_valid <= rd_valid && rd_tag;
    end
  end

  always @(posedge clk) begin
    if (rd_valid && rd_tag) begin
      lane_i <= lane_sum[MRM_CIR_W-1:0];
      lane_q <= lane_sum[SUM_W-1:MRM_CIR_W];
    end
  end

endmodule
