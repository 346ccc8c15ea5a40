// Record and snapshot DMA

module mrm_dma #(
    parameter LANES = 128,
    parameter WMAX  = 1024,
    parameter ROWS  = WMAX / LANES,
    parameter ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    clk,
    rst_n,
    seq_rec_valid,
    dma_rec_ready,
    seq_rec_data,
    seq_rec_snap,
    seq_rec_met,
    seq_rec_met_beats,
    seq_rec_window,
    seq_rec_snap_addr,
    seq_rec_met_addr,
    reg_ring_base,
    reg_ring_size,
    reg_ring_rd,
    reg_ring_clear,
    dma_ring_wr,
    dma_ring_free,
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
    dma_irq_rec_written,
    dma_irq_block_done,
    dma_irq_err,
    dma_err_seq,
    dma_err_kind,
    dma_busy,
    dma_src_busy,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp
);

  `include "mrm_defs.vh"

  localparam integer LANE_W = $clog2(LANES);

  input wire clk;
  input wire rst_n;

  // Record hand-off
  input wire seq_rec_valid;
  output wire dma_rec_ready;
  input wire [MRM_REC_W-1:0] seq_rec_data;
  input wire seq_rec_snap;
  input wire seq_rec_met;
  input wire [MRM_MET_SPAN_BEATS_W-1:0] seq_rec_met_beats;
  input wire [MRM_D_WINDOW_W-1:0] seq_rec_window;
  input wire [MRM_AXI_ADDR_W-1:0] seq_rec_snap_addr;
  input wire [MRM_AXI_ADDR_W-1:0] seq_rec_met_addr;

  // Ring
  input wire [MRM_AXI_ADDR_W-1:0] reg_ring_base;
  input wire [MRM_RING_IDX_W-1:0] reg_ring_size;
  input wire [MRM_RING_IDX_W-1:0] reg_ring_rd;
  input wire reg_ring_clear;
  output reg [MRM_RING_IDX_W-1:0] dma_ring_wr;
  output reg dma_ring_free;

  // Sources
  output wire dma_rd_req;
  output wire [ROW_W-1:0] dma_rd_row;
  output wire [LANE_W-1:0] dma_rd_lane;
  input wire cor_lane_valid;
  input wire [MRM_CIR_W-1:0] cor_lane_i;
  input wire [MRM_CIR_W-1:0] cor_lane_q;
  output wire dma_met_req;
  output wire [MRM_MET_IDX_W-1:0] dma_met_idx;
  input wire chk_met_valid;
  input wire [MRM_AXI_DATA_W-1:0] chk_met_data;

  // Status and interrupts
  output wire dma_irq_rec_written;
  output wire dma_irq_block_done;
  output reg dma_irq_err;
  output reg [MRM_SEQ_W-1:0] dma_err_seq;
  output reg [MRM_DMA_KIND_W-1:0] dma_err_kind;
  output wire dma_busy;
  output wire dma_src_busy;

  // AXI4 write master
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [3:0] m_axi_awid;
  output wire [63:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [63:0] m_axi_wdata;
  output wire [7:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [3:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;

  localparam integer SLICE_W = MRM_ADD_W;
  localparam integer ADDR_W = MRM_AXI_ADDR_W;
  localparam integer BEAT_W = MRM_AXI_DATA_W;
  localparam integer BEATS_W = MRM_DMA_BEATS_W;
  localparam integer SLOT_SHIFT = 6;

  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_RING_WAIT = 4'd1;
  localparam [STATE_W-1:0] ST_SLOT_LOW = 4'd2;
  localparam [STATE_W-1:0] ST_SLOT_MID = 4'd3;
  localparam [STATE_W-1:0] ST_SLOT_HIGH = 4'd4;
  localparam [STATE_W-1:0] ST_RECORD = 4'd5;
  localparam [STATE_W-1:0] ST_SNAP = 4'd6;
  localparam [STATE_W-1:0] ST_SNAP_TRAILER = 4'd7;
  localparam [STATE_W-1:0] ST_METRICS = 4'd8;
  localparam [STATE_W-1:0] ST_METRICS_TRAILER = 4'd9;

  localparam integer SRC_W = 2;
  localparam [SRC_W-1:0] SRC_RECORD = 2'd0;
  localparam [SRC_W-1:0] SRC_CIR = 2'd1;
  localparam [SRC_W-1:0] SRC_METRICS = 2'd2;
  localparam [SRC_W-1:0] SRC_TRAILER = 2'd3;

  localparam [MRM_DMA_KIND_W-1:0] KIND_RECORD = 2'd0;
  localparam [MRM_DMA_KIND_W-1:0] KIND_SNAP = 2'd1;
  localparam [MRM_DMA_KIND_W-1:0] KIND_METRICS = 2'd2;

  // Trailer fields
  localparam integer MARK_W = 8;
  localparam integer ERROR_PAD_W = 7;
  localparam integer COUNT_W = 32;
  localparam integer COUNT_PAD_W = COUNT_W - BEATS_W;
  localparam [MARK_W-1:0] TRAILER_MARK = 8'hA5;
  localparam [BEATS_W-1:0] MET_BEATS = MRM_MET_BEATS[BEATS_W-1:0];
  localparam [MRM_RING_IDX_W-1:0] RING_ONE = 16'd1;
  localparam [MRM_RING_IDX_W-1:0] RING_TWO = 16'd2;

  reg                       open_q;
  reg  [       STATE_W-1:0] state_q;
  reg  [     MRM_REC_W-1:0] record_q;
  reg                       snap_q;
  reg                       met_q;
  reg  [       BEATS_W-1:0] met_beats_q;
  wire [       BEATS_W-1:0] met_total;
  reg  [MRM_D_WINDOW_W-1:0] window_q;
  reg  [        ADDR_W-1:0] snap_addr_q;
  reg  [        ADDR_W-1:0] met_addr_q;
  reg                       rec_unwritten_q;
  reg  [MRM_RING_IDX_W-1:0] ring_next_q;
  reg  [MRM_RING_IDX_W-1:0] ring_next2_q;
  wire                      record_take;
  wire                      ring_advance;
  wire                      rec_unwritten_d;
  wire [MRM_RING_IDX_W-1:0] ring_next_d;
  wire [MRM_RING_IDX_W-1:0] ring_next2_d;
  reg                       dma_src_busy_c;
  wire                      fetch_busy;
  wire                      fetch_active;
  wire                      ring_one_left;
  reg  [         SLICE_W:0] slot_low_q;
  reg  [         SLICE_W:0] slot_mid_q;

  reg                       blk_start;
  reg                       blk_continue;
  reg  [         SRC_W-1:0] blk_src;
  reg  [       BEATS_W-1:0] blk_beats;
  reg  [        ADDR_W-1:0] blk_addr;
  wire                      blk_done;
  wire                      blk_err;
  wire                      b_err;
  wire [        BEAT_W-1:0] blk_trailer;
  wire                      beat_valid;
  wire                      beat_ready;
  wire [        BEAT_W-1:0] beat_data;
  wire                      ring_full;
  wire [MRM_RING_IDX_W-1:0] ring_after;
  wire [MRM_DMA_KIND_W-1:0] err_kind;
  wire [     MRM_SEQ_W-1:0] seq_number;

  assign seq_number = record_q[MRM_R_SEQ_LSB+:MRM_SEQ_W];

  // Open the record port one cycle after reset. The ready flop keeps the
  // reset net out of the hand-off path into the sequencer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign dma_rec_ready = open_q && (state_q == ST_IDLE);
  assign dma_busy = (state_q != ST_IDLE);

  // Hold the sources until the last CIR or metrics beat has been read
  assign fetch_active = blk_start || fetch_busy;
  always @(*) begin
    case (state_q)
      ST_RING_WAIT, ST_SLOT_LOW, ST_SLOT_MID, ST_SLOT_HIGH, ST_RECORD:
      dma_src_busy_c = snap_q || met_q;
      ST_SNAP: dma_src_busy_c = met_q || fetch_active;
      ST_SNAP_TRAILER: dma_src_busy_c = met_q;
      ST_METRICS: dma_src_busy_c = fetch_active;
      default: dma_src_busy_c = 1'b0;
    endcase
  end
  assign dma_src_busy = dma_src_busy_c;

  assign ring_full = (ring_next_q == reg_ring_rd);
  assign ring_after = (ring_next2_q + 1'b1 == reg_ring_size) ? {MRM_RING_IDX_W{1'b0}} :
      ring_next2_q + 1'b1;

  // Ring state after this edge
  assign record_take = seq_rec_valid && dma_rec_ready;
  assign ring_advance = (state_q == ST_RECORD) && blk_done;
  assign rec_unwritten_d = record_take || (rec_unwritten_q && !ring_advance);
  assign ring_next_d = reg_ring_clear ? RING_ONE : ring_advance ? ring_next2_q : ring_next_q;
  assign ring_next2_d = reg_ring_clear ?
      ((reg_ring_size == RING_TWO) ? {MRM_RING_IDX_W{1'b0}} : RING_TWO) :
      ring_advance ? ring_after : ring_next2_q;

  // A record waiting to be written needs a second free slot for the next job
  assign ring_one_left = (ring_next2_d == reg_ring_rd);

  // Advance the ring after the record's response, error or not. The free
  // flag is registered from the ring state after this edge, so it follows
  // the DMA's own ring changes at once and a host RING_RD write one cycle
  // late, which can only hold an admission back by a cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_ring_wr     <= {MRM_RING_IDX_W{1'b0}};
      ring_next_q     <= RING_ONE;
      ring_next2_q    <= {MRM_RING_IDX_W{1'b0}};
      rec_unwritten_q <= 1'b0;
      dma_ring_free   <= 1'b0;
    end else begin
      if (reg_ring_clear) begin
        dma_ring_wr <= {MRM_RING_IDX_W{1'b0}};
      end else if (ring_advance) begin
        dma_ring_wr <= ring_next_q;
      end
      ring_next_q     <= ring_next_d;
      ring_next2_q    <= ring_next2_d;
      rec_unwritten_q <= rec_unwritten_d;
      dma_ring_free   <= (ring_next_d != reg_ring_rd) && !(rec_unwritten_d && ring_one_left);
    end
  end

  // Add the span beats to the metrics block
  assign met_total = MET_BEATS + {{(BEATS_W - MRM_MET_SPAN_BEATS_W) {1'b0}}, seq_rec_met_beats};

  // Trailer of the data block just written
  assign blk_trailer = {
    {COUNT_PAD_W{1'b0}},
    (state_q == ST_SNAP_TRAILER) ? window_q : met_beats_q,
    TRAILER_MARK,
    {ERROR_PAD_W{1'b0}},
    blk_err,
    seq_number
  };

  // Take a record and walk its blocks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      record_q     <= {MRM_REC_W{1'b0}};
      snap_q       <= 1'b0;
      met_q        <= 1'b0;
      met_beats_q  <= MET_BEATS;
      window_q     <= {MRM_D_WINDOW_W{1'b0}};
      snap_addr_q  <= {ADDR_W{1'b0}};
      met_addr_q   <= {ADDR_W{1'b0}};
      slot_low_q   <= {(SLICE_W + 1) {1'b0}};
      slot_mid_q   <= {(SLICE_W + 1) {1'b0}};
      blk_start    <= 1'b0;
      blk_continue <= 1'b0;
      blk_src      <= SRC_RECORD;
      blk_beats    <= {BEATS_W{1'b0}};
      blk_addr     <= {ADDR_W{1'b0}};
    end else begin
      blk_start <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (seq_rec_valid && dma_rec_ready) begin
            record_q    <= seq_rec_data;
            snap_q      <= seq_rec_snap;
            met_q       <= seq_rec_met;
            met_beats_q <= met_total;
            window_q    <= seq_rec_window;
            snap_addr_q <= seq_rec_snap_addr;
            met_addr_q  <= seq_rec_met_addr;
            state_q     <= ST_RING_WAIT;
          end
        end

        ST_RING_WAIT: begin
          if (!ring_full) begin
            state_q <= ST_SLOT_LOW;
          end
        end

        // Form the slot address a slice per cycle
        ST_SLOT_LOW: begin
          slot_low_q <= {1'b0, reg_ring_base[SLICE_W-1:0]} + {{(SLICE_W + 1 - MRM_RING_IDX_W - SLOT_SHIFT) {1'b0}}, dma_ring_wr, {SLOT_SHIFT{1'b0}}};
          state_q <= ST_SLOT_MID;
        end

        ST_SLOT_MID: begin
          slot_mid_q <= {1'b0, reg_ring_base[2*SLICE_W-1:SLICE_W]} + slot_low_q[SLICE_W];
          state_q    <= ST_SLOT_HIGH;
        end

        ST_SLOT_HIGH: begin
          blk_addr <= {
            reg_ring_base[ADDR_W-1:2*SLICE_W] + slot_mid_q[SLICE_W],
            slot_mid_q[SLICE_W-1:0],
            slot_low_q[SLICE_W-1:0]
          };
          blk_start <= 1'b1;
          blk_continue <= 1'b0;
          blk_src <= SRC_RECORD;
          blk_beats <= MRM_REC_BEATS[BEATS_W-1:0];
          state_q <= ST_RECORD;
        end

        ST_RECORD: begin
          if (blk_done) begin
            if (snap_q) begin
              blk_start    <= 1'b1;
              blk_continue <= 1'b0;
              blk_src      <= SRC_CIR;
              blk_beats    <= window_q;
              blk_addr     <= snap_addr_q;
              state_q      <= ST_SNAP;
            end else if (met_q) begin
              blk_start    <= 1'b1;
              blk_continue <= 1'b0;
              blk_src      <= SRC_METRICS;
              blk_beats    <= met_beats_q;
              blk_addr     <= met_addr_q;
              state_q      <= ST_METRICS;
            end else begin
              state_q <= ST_IDLE;
            end
          end
        end

        ST_SNAP: begin
          if (blk_done) begin
            blk_start    <= 1'b1;
            blk_continue <= 1'b1;
            blk_src      <= SRC_TRAILER;
            blk_beats    <= {{(BEATS_W - 1) {1'b0}}, 1'b1};
            state_q      <= ST_SNAP_TRAILER;
          end
        end

        ST_SNAP_TRAILER: begin
          if (blk_done) begin
            if (met_q) begin
              blk_start    <= 1'b1;
              blk_continue <= 1'b0;
              blk_src      <= SRC_METRICS;
              blk_beats    <= met_beats_q;
              blk_addr     <= met_addr_q;
              state_q      <= ST_METRICS;
            end else begin
              state_q <= ST_IDLE;
            end
          end
        end

        ST_METRICS: begin
          if (blk_done) begin
            blk_start    <= 1'b1;
            blk_continue <= 1'b1;
            blk_src      <= SRC_TRAILER;
            blk_beats    <= {{(BEATS_W - 1) {1'b0}}, 1'b1};
            state_q      <= ST_METRICS_TRAILER;
          end
        end

        ST_METRICS_TRAILER: begin
          if (blk_done) begin
            state_q <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Raise interrupts and report errors
  assign err_kind = (state_q == ST_RECORD) ? KIND_RECORD :
      ((state_q == ST_SNAP) || (state_q == ST_SNAP_TRAILER)) ? KIND_SNAP : KIND_METRICS;

  // Decode the record and block pulses from the state, not a flop, because
  // the register slave adds a stage and IRQ_STATUS must show them by the
  // third cycle after the write response. REC_WRITTEN then lands at the edge
  // that advances RING_WR.
  assign dma_irq_rec_written = (state_q == ST_RECORD) && blk_done;
  assign dma_irq_block_done = ((state_q == ST_SNAP_TRAILER) || (state_q == ST_METRICS_TRAILER)) &&
      blk_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_irq_err  <= 1'b0;
      dma_err_seq  <= {MRM_SEQ_W{1'b0}};
      dma_err_kind <= KIND_RECORD;
    end else begin
      dma_irq_err <= b_err;
      if (b_err) begin
        dma_err_seq  <= seq_number;
        dma_err_kind <= err_kind;
      end
    end
  end

  mrm_dma_fetch #(
      .LANES(LANES),
      .WMAX (WMAX)
  ) fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .blk_start     (blk_start),
      .blk_src       (blk_src),
      .blk_beats     (blk_beats),
      .blk_record    (record_q),
      .blk_trailer   (blk_trailer),
      .fetch_busy    (fetch_busy),
      .dma_rd_req    (dma_rd_req),
      .dma_rd_row    (dma_rd_row),
      .dma_rd_lane   (dma_rd_lane),
      .cor_lane_valid(cor_lane_valid),
      .cor_lane_i    (cor_lane_i),
      .cor_lane_q    (cor_lane_q),
      .dma_met_req   (dma_met_req),
      .dma_met_idx   (dma_met_idx),
      .chk_met_valid (chk_met_valid),
      .chk_met_data  (chk_met_data),
      .beat_valid    (beat_valid),
      .beat_ready    (beat_ready),
      .beat_data     (beat_data)
  );

  mrm_dma_burst burst (
      .clk          (clk),
      .rst_n        (rst_n),
      .blk_start    (blk_start),
      .blk_continue (blk_continue),
      .blk_addr     (blk_addr),
      .blk_beats    (blk_beats),
      .blk_done     (blk_done),
      .blk_err      (blk_err),
      .b_err        (b_err),
      .beat_valid   (beat_valid),
      .beat_ready   (beat_ready),
      .beat_data    (beat_data),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

endmodule
