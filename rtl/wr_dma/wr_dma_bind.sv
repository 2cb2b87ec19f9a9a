// Record writer checker bind

bind wr_dma_writer wr_dma_checker #(
    .OUTSTANDING_W(OUTSTANDING_W)
) u_dma_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .tracker_valid(tracker_valid),
    .outstanding  (outstanding)
);
