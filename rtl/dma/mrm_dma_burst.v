// DMA burst engine

module mrm_dma_burst (
    clk,
    rst_n,
    blk_start,
    blk_continue,
    blk_addr,
    blk_beats,
    blk_done,
    blk_err,
    b_err,
    beat_valid,
    beat_ready,
    beat_data,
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

  input wire clk;
  input wire rst_n;

  // Block control
  input wire blk_start;
  input wire blk_continue;
  input wire [MRM_AXI_ADDR_W-1:0] blk_addr;
  input wire [MRM_DMA_BEATS_W-1:0] blk_beats;
  output reg blk_done;
  output reg blk_err;
  output wire b_err;

  // Beats in
  input wire beat_valid;
  output wire beat_ready;
  input wire [MRM_AXI_DATA_W-1:0] beat_data;

  // AXI4 write address
  output reg m_axi_awvalid;
  input wire m_axi_awready;
  output wire [3:0] m_axi_awid;
  output reg [63:0] m_axi_awaddr;
  output reg [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;

  // AXI4 write data
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [63:0] m_axi_wdata;
  output wire [7:0] m_axi_wstrb;
  output wire m_axi_wlast;

  // AXI4 write response
  input wire m_axi_bvalid;
  output reg m_axi_bready;
  input wire [3:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;

  localparam integer PAGE_W = 12;
  localparam integer SLICE_W = MRM_ADD_W;
  localparam integer COUNT_W = 3;
  localparam integer BURSTS_W = 8;
  localparam integer BEATS_W = MRM_DMA_BEATS_W;
  localparam integer BEAT_BYTES_LOG2 = 3;
  localparam integer ROOM_W = PAGE_W - BEAT_BYTES_LOG2 + 1;
  localparam integer LEN_W = $clog2(MRM_AXI_MAX_BURST);
  localparam integer BURST_BEATS_W = LEN_W + 1;
  localparam integer QUEUE_COUNT_W = 3;
  localparam [ROOM_W-1:0] PAGE_BEATS = 1 << (PAGE_W - BEAT_BYTES_LOG2);
  localparam [BURST_BEATS_W-1:0] MAX_BURST = MRM_AXI_MAX_BURST[BURST_BEATS_W-1:0];

  // Address slices: page offset, then two 26-bit slices
  reg  [       PAGE_W-1:0] addr_page_q;
  reg  [      SLICE_W-1:0] addr_mid_q;
  reg  [      SLICE_W-1:0] addr_high_q;
  reg                      carry_mid_q;
  reg                      carry_high_q;
  reg  [      BEATS_W-1:0] beats_left_q;
  reg                      active_q;
  reg  [      COUNT_W-1:0] outstanding_q;
  reg  [     BURSTS_W-1:0] issued_q;
  reg  [     BURSTS_W-1:0] answered_q;

  wire [       ROOM_W-1:0] page_room;
  wire [BURST_BEATS_W-1:0] burst_beats;
  wire [         PAGE_W:0] page_next;
  wire                     aw_fire;
  wire                     b_fire;
  wire                     can_issue;

  // Burst queue to the data channel
  wire                     wq_in_ready;
  wire                     wq_out_valid;
  wire [        LEN_W-1:0] wq_out_len;
  wire [QUEUE_COUNT_W-1:0] wq_count;
  reg                      w_active_q;
  reg  [        LEN_W-1:0] w_len_q;
  reg  [        LEN_W-1:0] w_beat_q;
  wire                     w_fire;

  assign m_axi_awid = {MRM_AXI_ID_W{1'b0}};
  assign m_axi_awsize = 3'd3;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_wstrb = 8'hFF;

  // Size the next burst
  assign page_room = PAGE_BEATS - {1'b0, addr_page_q[PAGE_W-1:BEAT_BYTES_LOG2]};
  assign burst_beats = ((beats_left_q < {{(BEATS_W - BURST_BEATS_W) {1'b0}}, MAX_BURST}) &&
      (beats_left_q <= {{(BEATS_W - ROOM_W) {1'b0}}, page_room})) ?
      beats_left_q[BURST_BEATS_W-1:0] :
      ((page_room < {{(ROOM_W - BURST_BEATS_W) {1'b0}}, MAX_BURST}) ?
      page_room[BURST_BEATS_W-1:0] : MAX_BURST);
  assign page_next = {1'b0, addr_page_q} +
      {{(PAGE_W + 1 - BURST_BEATS_W - BEAT_BYTES_LOG2) {1'b0}}, burst_beats,
       {BEAT_BYTES_LOG2{1'b0}}};

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign can_issue = active_q && !m_axi_awvalid && (beats_left_q != {BEATS_W{1'b0}}) && !carry_mid_q &&
      !carry_high_q && (outstanding_q < MRM_AXI_MAX_OUTSTANDING[COUNT_W-1:0]) && (wq_count < MRM_AXI_MAX_OUTSTANDING[QUEUE_COUNT_W-1:0]);
  assign b_err = b_fire && m_axi_bresp[1];

  // Start a block and walk its bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_page_q   <= {PAGE_W{1'b0}};
      addr_mid_q    <= {SLICE_W{1'b0}};
      addr_high_q   <= {SLICE_W{1'b0}};
      carry_mid_q   <= 1'b0;
      carry_high_q  <= 1'b0;
      beats_left_q  <= {BEATS_W{1'b0}};
      active_q      <= 1'b0;
      m_axi_awvalid <= 1'b0;
      m_axi_awaddr  <= {MRM_AXI_ADDR_W{1'b0}};
      m_axi_awlen   <= 8'd0;
      issued_q      <= {BURSTS_W{1'b0}};
    end else begin
      if (blk_start) begin
        if (!blk_continue) begin
          addr_page_q  <= blk_addr[PAGE_W-1:0];
          addr_mid_q   <= blk_addr[PAGE_W+SLICE_W-1:PAGE_W];
          addr_high_q  <= blk_addr[MRM_AXI_ADDR_W-1:PAGE_W+SLICE_W];
          carry_mid_q  <= 1'b0;
          carry_high_q <= 1'b0;
        end
        beats_left_q <= blk_beats;
        active_q     <= 1'b1;
        issued_q     <= {BURSTS_W{1'b0}};
      end else if (can_issue) begin
        m_axi_awvalid <= 1'b1;
        m_axi_awaddr  <= {addr_high_q, addr_mid_q, addr_page_q};
        m_axi_awlen   <= {{(8 - LEN_W) {1'b0}}, burst_beats[LEN_W-1:0] - 1'b1};
        beats_left_q  <= beats_left_q - {{(BEATS_W - BURST_BEATS_W) {1'b0}}, burst_beats};
        addr_page_q   <= page_next[PAGE_W-1:0];
        carry_mid_q   <= page_next[PAGE_W];
        issued_q      <= issued_q + 1'b1;
      end else begin
        if (aw_fire) begin
          m_axi_awvalid <= 1'b0;
        end

        // Ripple the page carry one slice per cycle
        if (carry_mid_q) begin
          {carry_high_q, addr_mid_q} <= {1'b0, addr_mid_q} + 1'b1;
          carry_mid_q <= 1'b0;
        end else if (carry_high_q) begin
          addr_high_q  <= addr_high_q + 1'b1;
          carry_high_q <= 1'b0;
        end
      end

      if (blk_done) begin
        active_q <= 1'b0;
      end
    end
  end

  // Count bursts awaiting a response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= {COUNT_W{1'b0}};
      answered_q    <= {BURSTS_W{1'b0}};
      m_axi_bready  <= 1'b0;
      blk_done      <= 1'b0;
      blk_err       <= 1'b0;
    end else begin
      m_axi_bready <= 1'b1;
      case ({
        aw_fire, b_fire
      })
        2'b10:   outstanding_q <= outstanding_q + 1'b1;
        2'b01:   outstanding_q <= outstanding_q - 1'b1;
        default: outstanding_q <= outstanding_q;
      endcase

      if (blk_start) begin
        answered_q <= {BURSTS_W{1'b0}};
        blk_err    <= 1'b0;
      end else if (b_fire) begin
        answered_q <= answered_q + 1'b1;
        if (m_axi_bresp[1]) begin
          blk_err <= 1'b1;
        end
      end

      blk_done <= active_q && !blk_done && !blk_start && (beats_left_q == {BEATS_W{1'b0}}) &&
          !m_axi_awvalid && !b_fire && (answered_q == issued_q);
    end
  end

  mrm_fifo #(
      .DEPTH(MRM_AXI_MAX_OUTSTANDING),
      .WIDTH(LEN_W)
  ) burst_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_fire),
      .in_ready (wq_in_ready),
      .in_data  (m_axi_awlen[LEN_W-1:0]),
      .out_valid(wq_out_valid),
      .out_ready(!w_active_q),
      .out_data (wq_out_len),
      .count    (wq_count)
  );

  // Send each burst's beats after its address
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign m_axi_wvalid = w_active_q && beat_valid;
  assign m_axi_wdata = beat_data;
  assign m_axi_wlast = (w_beat_q == w_len_q);
  assign beat_ready = w_active_q && m_axi_wready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_active_q <= 1'b0;
      w_len_q    <= {LEN_W{1'b0}};
      w_beat_q   <= {LEN_W{1'b0}};
    end else if (!w_active_q) begin
      if (wq_out_valid) begin
        w_active_q <= 1'b1;
        w_len_q    <= wq_out_len;
        w_beat_q   <= {LEN_W{1'b0}};
      end
    end else if (w_fire) begin
      w_beat_q <= w_beat_q + 1'b1;
      if (m_axi_wlast) begin
        w_active_q <= 1'b0;
      end
    end
  end

endmodule
