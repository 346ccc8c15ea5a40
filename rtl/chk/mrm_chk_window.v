// Checker sample window

module mrm_chk_window #(
    parameter integer LANES     = 16,
    parameter integer ROWS      = 16,
    parameter integer SAMPLE_W  = 24,
    parameter integer TAG_WIDTH = 13,
    parameter integer INDEX_W   = $clog2(LANES * ROWS)
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      wr_valid,
    input  wire [       INDEX_W-1:1] wr_index,
    input  wire [    2*SAMPLE_W-1:0] wr_data,
    input  wire                      rd_en,
    input  wire                      rd_valid,
    input  wire [       INDEX_W-1:0] rd_start,
    input  wire [     TAG_WIDTH-1:0] rd_tag,
    output reg                       out_valid,
    output reg  [     TAG_WIDTH-1:0] out_tag,
    output reg  [LANES*SAMPLE_W-1:0] out_data
);

  localparam integer BANK_W = $clog2(LANES);
  localparam integer ROW_W = $clog2(ROWS);

  wire [        BANK_W-2:0] wr_pair;
  wire [         ROW_W-1:0] wr_row;
  wire [        BANK_W-1:0] rd_rotate;
  wire [         ROW_W-1:0] rd_row;
  wire [         LANES-1:0] bank_wr_en;
  wire [   LANES*ROW_W-1:0] bank_rd_row;
  wire [LANES*SAMPLE_W-1:0] bank_data;
  reg                       valid_s1;
  reg  [     TAG_WIDTH-1:0] tag_s1;
  reg  [        BANK_W-1:0] rotate_s1;

  assign wr_pair   = wr_index[BANK_W-1:1];
  assign wr_row    = wr_index[BANK_W+:ROW_W];
  assign rd_rotate = rd_start[BANK_W-1:0];
  assign rd_row    = rd_start[BANK_W+:ROW_W];

  genvar bank;
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = bank;

      wire [SAMPLE_W-1:0] bank_wr_data;

      // Split the pair over banks
      assign bank_wr_en[bank]               = wr_valid && (wr_pair == BANK[BANK_W-1:1]);
      assign bank_wr_data                   = wr_data[(bank%2)*SAMPLE_W+:SAMPLE_W];

      // Advance rows of low banks
      /* verilator lint_off CMPCONST */
      assign bank_rd_row[bank*ROW_W+:ROW_W] = (BANK < rd_rotate) ? rd_row + 1'b1 : rd_row;
      /* verilator lint_on CMPCONST */

      // Place each bank in its own register file macro, because the banks
      // read different rows in one cycle. The contents are undefined after
      // reset. The banks are read whenever rd_en is high, because the issue
      // decision comes too late in the cycle to fan out to 16 macros, and
      // only reads with rd_valid, which find their samples written in the
      // job, reach the lanes.
      mrm_ram_1r1w #(
          .DEPTH       (ROWS),
          .WIDTH       (SAMPLE_W),
          .FORCE_MACROS(1)
      ) ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (bank_wr_en[bank]),
          .wr_addr(wr_row),
          .wr_data(bank_wr_data),
          .rd_en  (rd_en),
          .rd_addr(bank_rd_row[bank*ROW_W+:ROW_W]),
          .rd_data(bank_data[bank*SAMPLE_W+:SAMPLE_W]),
          .forward()
      );
    end
  endgenerate

  // Track read in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= rd_valid;
    end
  end

  always @(posedge clk) begin
    tag_s1    <= rd_tag;
    rotate_s1 <= rd_rotate;
  end

  // Rotate banks onto lanes. The bank data is undefined in a cycle after no
  // read, so the lane data is only meaningful with out_valid.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s1;
    end
  end

  always @(posedge clk) begin
    out_tag <= tag_s1;
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [BANK_W-1:0] LANE = lane;

      wire [BANK_W-1:0] source_bank;

      assign source_bank = rotate_s1 + LANE;

      always @(posedge clk) begin
        out_data[lane*SAMPLE_W+:SAMPLE_W] <= bank_data[source_bank*SAMPLE_W+:SAMPLE_W];
      end
    end
  endgenerate

endmodule
