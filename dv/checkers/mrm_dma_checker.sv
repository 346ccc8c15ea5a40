// DMA protocol checker

module mrm_dma_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [63:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic [ 3:0] m_axi_awid,
    input logic [ 2:0] m_axi_awsize,
    input logic [ 1:0] m_axi_awburst,
    input logic        m_axi_awlock,
    input logic [ 3:0] m_axi_awcache,
    input logic [ 2:0] m_axi_awprot,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic [63:0] m_axi_wdata,
    input logic [ 7:0] m_axi_wstrb,
    input logic        m_axi_wlast,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic        seq_rec_valid,
    input logic        dma_rec_ready,
    input logic [15:0] dma_ring_wr,
    input logic [15:0] reg_ring_size,
    input logic [15:0] reg_ring_rd,
    input logic        reg_ring_clear,
    input logic        dma_ring_free,
    input logic        dma_irq_rec_written,
    input logic        beat_push,
    input logic        beat_room,
    input logic        dma_rd_req,
    input logic        cor_lane_valid,
    input logic        dma_met_req,
    input logic [ 7:0] dma_met_idx,
    input logic        chk_met_valid,
    input logic [10:0] met_beats
);

  // Check nothing before the first clock edge that sees reset. From random
  // initial state the synchronized reset can start high with no falling edge,
  // and the design then runs one cycle from that state before it is reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  final begin
    if (!reset_seen) $error("%m: reset never seen at a clock edge, so nothing was checked");
  end

  int unsigned        bursts_open;
  int unsigned        beats_owed;
  int unsigned        awaiting_response;
  int unsigned        lanes_owed;
  int unsigned        met_owed;
  int unsigned        records_unwritten;
  logic               out_of_reset;
  logic        [15:0] ring_rd_prev;
  logic        [15:0] ring_size_prev;
  logic        [16:0] ring_used;
  logic               free_expected;

  // Track bursts, data beats and responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_open       <= 0;
      beats_owed        <= 0;
      awaiting_response <= 0;
      lanes_owed        <= 0;
      met_owed          <= 0;
      records_unwritten <= 0;
      out_of_reset      <= 1'b0;
      ring_rd_prev      <= '0;
      ring_size_prev    <= '0;
    end else begin
      bursts_open <= bursts_open + (m_axi_awvalid && m_axi_awready) -
          (m_axi_wvalid && m_axi_wready && m_axi_wlast);
      beats_owed <= beats_owed + ((m_axi_awvalid && m_axi_awready) ? m_axi_awlen + 1 : 0) -
          (m_axi_wvalid && m_axi_wready);
      awaiting_response <= awaiting_response + (m_axi_awvalid && m_axi_awready) -
          (m_axi_bvalid && m_axi_bready);
      lanes_owed <= lanes_owed + dma_rd_req - cor_lane_valid;
      met_owed <= met_owed + dma_met_req - chk_met_valid;
      records_unwritten <= records_unwritten + (seq_rec_valid && dma_rec_ready) -
          dma_irq_rec_written;
      out_of_reset <= 1'b1;
      ring_rd_prev <= reg_ring_rd;
      ring_size_prev <= reg_ring_size;
    end
  end

  // Count the used slots against the RING_RD of the cycle before
  assign ring_used = (dma_ring_wr >= ring_rd_prev) ? 17'(dma_ring_wr - ring_rd_prev) :
      17'(dma_ring_wr) + 17'(ring_size_prev) - 17'(ring_rd_prev);
  assign free_expected = ring_used + 17'(records_unwritten) + 17'd1 < 17'(ring_size_prev);

  // Hold address and data while stalled
  mrm_dma_aw_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      {m_axi_awid, m_axi_awsize, m_axi_awburst, m_axi_awlock, m_axi_awcache, m_axi_awprot}
  ));

  mrm_dma_w_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ) && $stable(
      m_axi_wstrb
  ));

  // Burst shape
  mrm_dma_burst_len :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) m_axi_awvalid |-> m_axi_awlen <= 8'd15);

  mrm_dma_no_4k_cross :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:0]} + {m_axi_awlen, 3'd0}) < 13'h1000);

  mrm_dma_aligned :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) m_axi_awvalid |-> m_axi_awaddr[2:0] == 3'd0);

  // Data never runs ahead of its address
  mrm_dma_w_after_aw :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) m_axi_wvalid |-> beats_owed != 0);

  mrm_dma_wlast_matches :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      m_axi_wvalid && m_axi_wlast |-> bursts_open != 0);

  mrm_dma_outstanding :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) awaiting_response <= 4);

  mrm_dma_no_orphan_response :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      m_axi_bvalid && m_axi_bready |-> awaiting_response != 0);

  // Ring index stays in range
  // A RING_SIZE write lands with the clear, one cycle before the index follows
  mrm_dma_ring_range :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      !reg_ring_clear |-> dma_ring_wr < reg_ring_size);

  // Free flag from this cycle's ring state and the RING_RD of the cycle
  // before, low in the first cycle after reset like the record port
  mrm_dma_ring_free_reset :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      !out_of_reset |-> !dma_ring_free);

  mrm_dma_ring_free :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      out_of_reset |-> dma_ring_free == free_expected);

  mrm_dma_no_accept_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !dma_rec_ready);

  // Internal credit invariants
  mrm_dma_beat_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) beat_push |-> beat_room);

  // Every CIR lane answers a request, and the credits bound the requests
  mrm_dma_lane_owed :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) cor_lane_valid |-> lanes_owed != 0);

  mrm_dma_lane_credit :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) lanes_owed <= 8);

  // Metrics block of 128 beats and up to 16 span beats
  mrm_dma_met_length :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      met_beats >= 11'd128 && met_beats <= 11'd144);

  mrm_dma_met_idx_range :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      dma_met_req |-> {3'd0, dma_met_idx} < met_beats);

  mrm_dma_met_owed :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) chk_met_valid |-> met_owed != 0);

  mrm_dma_met_credit :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) met_owed <= 8);

endmodule
