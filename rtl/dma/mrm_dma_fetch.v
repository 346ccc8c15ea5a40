// DMA beat fetch

module mrm_dma_fetch #(
    parameter LANES = 128,
    parameter WMAX  = 1024,
    parameter ROWS  = WMAX / LANES,
    parameter ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    clk,
    rst_n,
    blk_start,
    blk_src,
    blk_beats,
    blk_record,
    blk_trailer,
    fetch_busy,
    dma_rd_req,
    dma_rd_row,
    dma_rd_lane,
    cor_lane_valid,
    cor_lane_i,
    cor_lane_q,
    dma_met_req,
    dma_met_idx,
    chk_met_valid,
    chk_met_data,
    beat_valid,
    beat_ready,
    beat_data
);

  `include "mrm_defs.vh"

  localparam integer LANE_W = $clog2(LANES);
  localparam integer BEAT_W = MRM_AXI_DATA_W;
  localparam integer BEATS_W = MRM_DMA_BEATS_W;
  localparam integer WORD_W = BEAT_W / 2;
  localparam integer BEAT_DEPTH = 8;
  localparam integer CREDIT_W = 4;
  localparam integer FIFO_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam integer REC_BEAT_W = $clog2(MRM_REC_BEATS);
  localparam [CREDIT_W:0] BEAT_LIMIT = BEAT_DEPTH[CREDIT_W:0];

  localparam integer SRC_W = 2;
  localparam [SRC_W-1:0] SRC_RECORD = 2'd0;
  localparam [SRC_W-1:0] SRC_CIR = 2'd1;
  localparam [SRC_W-1:0] SRC_METRICS = 2'd2;
  localparam [SRC_W-1:0] SRC_TRAILER = 2'd3;

  input wire clk;
  input wire rst_n;

  // Block to fetch
  input wire blk_start;
  input wire [SRC_W-1:0] blk_src;
  input wire [MRM_DMA_BEATS_W-1:0] blk_beats;
  input wire [MRM_REC_W-1:0] blk_record;
  input wire [MRM_AXI_DATA_W-1:0] blk_trailer;
  output wire fetch_busy;

  // Correlator read port
  output reg dma_rd_req;
  output reg [ROW_W-1:0] dma_rd_row;
  output reg [LANE_W-1:0] dma_rd_lane;
  input wire cor_lane_valid;
  input wire [MRM_CIR_W-1:0] cor_lane_i;
  input wire [MRM_CIR_W-1:0] cor_lane_q;

  // Checker metrics port
  output reg dma_met_req;
  output reg [MRM_MET_IDX_W-1:0] dma_met_idx;
  input wire chk_met_valid;
  input wire [MRM_AXI_DATA_W-1:0] chk_met_data;

  // Beats out
  output wire beat_valid;
  input wire beat_ready;
  output wire [MRM_AXI_DATA_W-1:0] beat_data;

  reg  [       SRC_W-1:0] src_q;
  reg  [     BEATS_W-1:0] beats_left_q;
  reg  [     BEATS_W-1:0] beat_index_q;
  reg  [   MRM_REC_W-1:0] record_q;
  reg  [      BEAT_W-1:0] trailer_q;
  reg  [    CREDIT_W-1:0] in_flight_q;
  wire [FIFO_COUNT_W-1:0] fifo_count;
  wire                    fifo_in_ready;
  reg                     push_valid;
  reg  [      BEAT_W-1:0] push_data;
  wire                    issue;
  wire                    room;
  wire [      WORD_W-1:0] cir_i_word;
  wire [      WORD_W-1:0] cir_q_word;

  assign room = ({1'b0, fifo_count} + {1'b0, in_flight_q}) < BEAT_LIMIT;
  assign issue = (beats_left_q != {BEATS_W{1'b0}}) && room;
  assign fetch_busy = (beats_left_q != {BEATS_W{1'b0}}) || (in_flight_q != {CREDIT_W{1'b0}});

  // Latch the block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_q        <= SRC_RECORD;
      beats_left_q <= {BEATS_W{1'b0}};
      beat_index_q <= {BEATS_W{1'b0}};
      record_q     <= {MRM_REC_W{1'b0}};
      trailer_q    <= {BEAT_W{1'b0}};
    end else if (blk_start) begin
      src_q        <= blk_src;
      beats_left_q <= blk_beats;
      beat_index_q <= {BEATS_W{1'b0}};
      record_q     <= blk_record;
      trailer_q    <= blk_trailer;
    end else if (issue) begin
      beats_left_q <= beats_left_q - 1'b1;
      beat_index_q <= beat_index_q + 1'b1;
    end
  end

  // Issue remote reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_req  <= 1'b0;
      dma_rd_row  <= {ROW_W{1'b0}};
      dma_rd_lane <= {LANE_W{1'b0}};
      dma_met_req <= 1'b0;
      dma_met_idx <= {MRM_MET_IDX_W{1'b0}};
    end else begin
      dma_rd_req  <= issue && (src_q == SRC_CIR);
      dma_rd_row  <= beat_index_q[LANE_W+ROW_W-1:LANE_W];
      dma_rd_lane <= beat_index_q[LANE_W-1:0];
      dma_met_req <= issue && (src_q == SRC_METRICS);
      dma_met_idx <= beat_index_q[MRM_MET_IDX_W-1:0];
    end
  end

  // Count beats from issue until they enter the FIFO
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= {CREDIT_W{1'b0}};
    end else begin
      case ({
        issue, push_valid
      })
        2'b10:   in_flight_q <= in_flight_q + 1'b1;
        2'b01:   in_flight_q <= in_flight_q - 1'b1;
        default: in_flight_q <= in_flight_q;
      endcase
    end
  end

  // Sign-extend the CIR lane
  assign cir_i_word = {{(WORD_W - MRM_CIR_W) {cor_lane_i[MRM_CIR_W-1]}}, cor_lane_i};
  assign cir_q_word = {{(WORD_W - MRM_CIR_W) {cor_lane_q[MRM_CIR_W-1]}}, cor_lane_q};

  // Form the beat to push
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
      push_data  <= {BEAT_W{1'b0}};
    end else if (cor_lane_valid) begin
      push_valid <= 1'b1;
      push_data  <= {cir_q_word, cir_i_word};
    end else if (chk_met_valid) begin
      push_valid <= 1'b1;
      push_data  <= chk_met_data;
    end else if (issue && (src_q == SRC_RECORD)) begin
      push_valid <= 1'b1;
      push_data  <= record_q[beat_index_q[REC_BEAT_W-1:0]*BEAT_W+:BEAT_W];
    end else if (issue && (src_q == SRC_TRAILER)) begin
      push_valid <= 1'b1;
      push_data  <= trailer_q;
    end else begin
      push_valid <= 1'b0;
    end
  end

  // Credits keep the FIFO from overflowing, so in_ready is always high here
  mrm_fifo #(
      .DEPTH(BEAT_DEPTH),
      .WIDTH(BEAT_W)
  ) beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (push_valid),
      .in_ready (fifo_in_ready),
      .in_data  (push_data),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat_data),
      .count    (fifo_count)
  );

endmodule
