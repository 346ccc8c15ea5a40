// DMA burst engine

module mrm_dma_burst (
    input  wire        clk,
    input  wire        rst_n,
    // Block control
    input  wire        blk_start,
    input  wire        blk_continue,
    input  wire [63:0] blk_addr,
    input  wire [10:0] blk_beats,
    output reg         blk_done,
    output reg         blk_err,
    output wire        b_err,
    // Beats in
    input  wire        beat_valid,
    output wire        beat_ready,
    input  wire [63:0] beat_data,
    // AXI4 write address
    output reg         m_axi_awvalid,
    input  wire        m_axi_awready,
    output wire [ 3:0] m_axi_awid,
    output reg  [63:0] m_axi_awaddr,
    output reg  [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire        m_axi_awlock,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    // AXI4 write data
    output wire        m_axi_wvalid,
    input  wire        m_axi_wready,
    output wire [63:0] m_axi_wdata,
    output wire [ 7:0] m_axi_wstrb,
    output wire        m_axi_wlast,
    // AXI4 write response
    input  wire        m_axi_bvalid,
    output reg         m_axi_bready,
    input  wire [ 3:0] m_axi_bid,
    input  wire [ 1:0] m_axi_bresp
);

  `include "mrm_defs.vh"

  localparam PAGE_W = 12;
  localparam SLICE_W = 26;
  localparam COUNT_W = 3;
  localparam BURSTS_W = 8;

  // Address slices: page offset, then two 26-bit slices
  reg  [  PAGE_W-1:0] addr_page_q;
  reg  [ SLICE_W-1:0] addr_mid_q;
  reg  [ SLICE_W-1:0] addr_high_q;
  reg                 carry_mid_q;
  reg                 carry_high_q;
  reg  [        10:0] beats_left_q;
  reg                 active_q;
  reg  [ COUNT_W-1:0] outstanding_q;
  reg  [BURSTS_W-1:0] issued_q;
  reg  [BURSTS_W-1:0] answered_q;

  wire [         9:0] page_room;
  wire [         4:0] burst_beats;
  wire [    PAGE_W:0] page_next;
  wire                aw_fire;
  wire                b_fire;
  wire                can_issue;

  // Burst queue to the data channel
  wire                wq_in_ready;
  wire                wq_out_valid;
  wire [         3:0] wq_out_len;
  wire [         2:0] wq_count;
  reg                 w_active_q;
  reg  [         3:0] w_len_q;
  reg  [         3:0] w_beat_q;
  wire                w_fire;

  assign m_axi_awid = {MRM_AXI_ID_W{1'b0}};
  assign m_axi_awsize = 3'd3;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_wstrb = 8'hFF;

  // Size the next burst
  assign page_room = 10'd512 - {1'b0, addr_page_q[PAGE_W-1:3]};
  assign burst_beats = (beats_left_q < 11'd16 && beats_left_q <= {1'b0, page_room}) ?
      beats_left_q[4:0] : ((page_room < 10'd16) ? page_room[4:0] : 5'd16);
  assign page_next = {1'b0, addr_page_q} + {4'd0, burst_beats, 3'd0};

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign can_issue = active_q && !m_axi_awvalid && (beats_left_q != 11'd0) && !carry_mid_q &&
      !carry_high_q && (outstanding_q < MRM_AXI_MAX_OUTSTANDING[COUNT_W-1:0]) && (wq_count < 3'd4);
  assign b_err = b_fire && m_axi_bresp[1];

  // Start a block and walk its bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_page_q   <= {PAGE_W{1'b0}};
      addr_mid_q    <= {SLICE_W{1'b0}};
      addr_high_q   <= {SLICE_W{1'b0}};
      carry_mid_q   <= 1'b0;
      carry_high_q  <= 1'b0;
      beats_left_q  <= 11'd0;
      active_q      <= 1'b0;
      m_axi_awvalid <= 1'b0;
      m_axi_awaddr  <= 64'd0;
      m_axi_awlen   <= 8'd0;
      issued_q      <= {BURSTS_W{1'b0}};
    end else begin
      if (blk_start) begin
        if (!blk_continue) begin
          addr_page_q  <= blk_addr[PAGE_W-1:0];
          addr_mid_q   <= blk_addr[PAGE_W+SLICE_W-1:PAGE_W];
          addr_high_q  <= blk_addr[63:PAGE_W+SLICE_W];
          carry_mid_q  <= 1'b0;
          carry_high_q <= 1'b0;
        end
        beats_left_q <= blk_beats;
        active_q     <= 1'b1;
        issued_q     <= {BURSTS_W{1'b0}};
      end else if (can_issue) begin
        m_axi_awvalid <= 1'b1;
        m_axi_awaddr  <= {addr_high_q, addr_mid_q, addr_page_q};
        m_axi_awlen   <= {4'd0, burst_beats[3:0] - 4'd1};
        beats_left_q  <= beats_left_q - {6'd0, burst_beats};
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

      blk_done <= active_q && !blk_done && !blk_start && (beats_left_q == 11'd0) &&
          !m_axi_awvalid && !b_fire && (answered_q == issued_q);
    end
  end

  mrm_fifo #(
      .DEPTH(4),
      .WIDTH(4)
  ) burst_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_fire),
      .in_ready (wq_in_ready),
      .in_data  (m_axi_awlen[3:0]),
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
      w_len_q    <= 4'd0;
      w_beat_q   <= 4'd0;
    end else if (!w_active_q) begin
      if (wq_out_valid) begin
        w_active_q <= 1'b1;
        w_len_q    <= wq_out_len;
        w_beat_q   <= 4'd0;
      end
    end else if (w_fire) begin
      w_beat_q <= w_beat_q + 1'b1;
      if (m_axi_wlast) begin
        w_active_q <= 1'b0;
      end
    end
  end

endmodule
