// DMA checker binding

bind mrm_dma mrm_dma_checker dma_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .seq_rec_valid (seq_rec_valid),
    .dma_rec_ready (dma_rec_ready),
    .dma_ring_wr   (dma_ring_wr),
    .reg_ring_size (reg_ring_size),
    .reg_ring_clear(reg_ring_clear),
    .beat_push     (fetch.push_valid),
    .beat_room     (fetch.fifo_in_ready),
    .dma_rd_req    (dma_rd_req),
    .cor_lane_valid(cor_lane_valid)
);
