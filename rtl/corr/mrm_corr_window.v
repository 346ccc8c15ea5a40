// Correlator sample window

module mrm_corr_window #(
    parameter LANES       = 128,
    parameter SWIN        = 256,
    parameter LANE_W      = $clog2(LANES),
    parameter WIN_W       = $clog2(SWIN),
    parameter GROUP_LANES = 4,
    parameter COPIES      = 1
) (
    clk,
    rst_n,
    wr_valid,
    wr_idx,
    wr_i0,
    wr_q0,
    wr_i1,
    wr_q1,
    rd_start_s1,
    rd_neg_s2,
    lanes_s4
);

  `include "mrm_defs.vh"

  localparam integer SAMPLE_W = 2 * MRM_MF_W;
  localparam integer BANK_ROWS = SWIN / LANES;
  localparam integer BANK_ROW_W = WIN_W - LANE_W;
  localparam integer ROT_SPLIT = LANE_W / 2;
  localparam integer HIGH_STEPS = LANE_W - ROT_SPLIT;
  localparam integer VECTOR_W = LANES * SAMPLE_W;
  localparam integer GROUP_SIZE = (LANES < GROUP_LANES) ? LANES : GROUP_LANES;
  localparam integer GROUPS = LANES / GROUP_SIZE;

  input wire clk;
  input wire rst_n;
  input wire wr_valid;
  input wire [WIN_W-1:0] wr_idx;
  input wire [MRM_MF_W-1:0] wr_i0;
  input wire [MRM_MF_W-1:0] wr_q0;
  input wire [MRM_MF_W-1:0] wr_i1;
  input wire [MRM_MF_W-1:0] wr_q1;
  input wire [COPIES*WIN_W-1:0] rd_start_s1;
  input wire rd_neg_s2;
  output wire [LANES*SAMPLE_W-1:0] lanes_s4;

  wire [        LANE_W-1:0] wr_bank;
  wire [    BANK_ROW_W-1:0] wr_row;
  wire [LANES*SAMPLE_W-1:0] banks_s2;
  reg  [LANES*SAMPLE_W-1:0] rotated_s3;
  wire [LANES*SAMPLE_W-1:0] signed_s3;
  reg  [LANES*SAMPLE_W-1:0] rotated_s4;

  // Rotator controls, one copy per lane group
  reg  [        LANE_W-1:0] offset_s2  [0:GROUPS-1];
  reg  [        LANE_W-1:0] offset_s3  [0:GROUPS-1];
  reg  [        GROUPS-1:0] neg_s3;

  assign wr_bank = wr_idx[LANE_W-1:0];
  assign wr_row  = wr_idx[WIN_W-1:LANE_W];

  // Store sample n in bank n modulo LANES. The banks read every cycle, so
  // the task valid need not reach every bank, and an idle read is ignored.
  genvar bank;
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
      wire                  write;
      wire [  SAMPLE_W-1:0] write_data;
      wire [BANK_ROW_W-1:0] read_row;

      if (bank % 2 == 0) begin : g_even
        assign write = wr_valid && (wr_bank == bank);
        assign write_data = {wr_q0, wr_i0};
      end else begin : g_odd
        assign write = wr_valid && (wr_bank == bank - 1);
        assign write_data = {wr_q1, wr_i1};
      end

      // Read at the base row or the row after it, from this bank's copy of
      // the start
      localparam integer COPY = bank / (LANES / COPIES);

      wire [    LANE_W-1:0] offset_s1;
      wire [BANK_ROW_W-1:0] base_row_s1;

      assign offset_s1 = rd_start_s1[WIN_W*COPY+:LANE_W];
      assign base_row_s1 = rd_start_s1[WIN_W*COPY+LANE_W+:BANK_ROW_W];
      assign read_row = (bank < offset_s1) ? base_row_s1 + 1'b1 : base_row_s1;

      mrm_ram_1r1w #(
          .DEPTH(BANK_ROWS),
          .WIDTH(SAMPLE_W)
      ) u_bank (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (write),
          .wr_addr(wr_row),
          .wr_data(write_data),
          .rd_en  (1'b1),
          .rd_addr(read_row),
          .rd_data(banks_s2[SAMPLE_W*bank+:SAMPLE_W]),
          .forward()
      );
    end
  endgenerate

  // Copy the offset and polarity for each lane group
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam integer COPY = group * GROUP_SIZE / (LANES / COPIES);

      always @(posedge clk) begin
        offset_s2[group] <= rd_start_s1[WIN_W*COPY+:LANE_W];
        offset_s3[group] <= offset_s2[group];
        neg_s3[group]    <= rd_neg_s2;
      end
    end
  endgenerate

  // Rotate by the start offset so that sample start + k lands on lane k

  wire [ VECTOR_W*(ROT_SPLIT+1)-1:0] low_chain;
  wire [VECTOR_W*(HIGH_STEPS+1)-1:0] high_chain;

  assign low_chain[VECTOR_W-1:0]  = banks_s2;
  assign high_chain[VECTOR_W-1:0] = signed_s3;

  genvar step;
  genvar lane;
  generate
    for (step = 0; step < ROT_SPLIT; step = step + 1) begin : g_low
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam integer SOURCE = (lane + (1 << step)) % LANES;
        wire select;

        assign select = offset_s2[lane/GROUP_SIZE][step];
        assign low_chain[VECTOR_W*(step+1)+SAMPLE_W*lane+:SAMPLE_W] = select ?
            low_chain[VECTOR_W*step+SAMPLE_W*SOURCE+:SAMPLE_W] :
            low_chain[VECTOR_W*step+SAMPLE_W*lane+:SAMPLE_W];
      end
    end

    // Apply the polarity. The clamp on the MF output keeps -y in range.
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sign
      wire [MRM_MF_W-1:0] stored_i;
      wire [MRM_MF_W-1:0] stored_q;

      assign stored_i = rotated_s3[SAMPLE_W*lane+:MRM_MF_W];
      assign stored_q = rotated_s3[SAMPLE_W*lane+MRM_MF_W+:MRM_MF_W];
      assign signed_s3[SAMPLE_W*lane+:SAMPLE_W] = neg_s3[lane/GROUP_SIZE] ?
          {-stored_q, -stored_i} : {stored_q, stored_i};
    end

    for (step = 0; step < HIGH_STEPS; step = step + 1) begin : g_high
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam integer SOURCE = (lane + (1 << (step + ROT_SPLIT))) % LANES;
        wire select;

        assign select = offset_s3[lane/GROUP_SIZE][step+ROT_SPLIT];
        assign high_chain[VECTOR_W*(step+1)+SAMPLE_W*lane+:SAMPLE_W] = select ?
            high_chain[VECTOR_W*step+SAMPLE_W*SOURCE+:SAMPLE_W] :
            high_chain[VECTOR_W*step+SAMPLE_W*lane+:SAMPLE_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    rotated_s3 <= low_chain[VECTOR_W*ROT_SPLIT+:VECTOR_W];
    rotated_s4 <= high_chain[VECTOR_W*HIGH_STEPS+:VECTOR_W];
  end

  assign lanes_s4 = rotated_s4;

endmodule
