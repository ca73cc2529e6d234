// Write arbiter checker bind

bind amv_axi_wr_arb amv_axi_wr_arb_checker #(
    .CLIENTS(CLIENTS),
    .ID_W   (AMV_AXI_ID_W),
    .ADDR_W (AMV_AXI_ADDR_W),
    .LEN_W  (AMV_AXI_LEN_W),
    .DATA_W (AMV_AXI_DATA_W),
    .STRB_W (AMV_AXI_STRB_W)
) u_wr_arb_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .cl_awvalid(cl_awvalid),
    .cl_awready(cl_awready),
    .cl_awaddr (cl_awaddr),
    .cl_awlen  (cl_awlen),
    .cl_wvalid (cl_wvalid),
    .cl_wready (cl_wready),
    .cl_bvalid (cl_bvalid),
    .m_awvalid (m_awvalid),
    .m_awready (m_awready),
    .m_awid    (m_awid),
    .m_awaddr  (m_awaddr),
    .m_awlen   (m_awlen),
    .m_wvalid  (m_wvalid),
    .m_wready  (m_wready),
    .m_wdata   (m_wdata),
    .m_wstrb   (m_wstrb),
    .m_wlast   (m_wlast),
    .m_bvalid  (m_bvalid),
    .m_bid     (m_bid)
);
