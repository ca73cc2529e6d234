// Read arbiter checker bind

bind amv_axi_rd_arb amv_axi_rd_arb_checker #(
    .CLIENTS(CLIENTS),
    .ID_W   (AMV_AXI_ID_W),
    .ADDR_W (AMV_AXI_ADDR_W),
    .LEN_W  (AMV_AXI_LEN_W),
    .DATA_W (AMV_AXI_DATA_W),
    .CHECK_W(AMV_AXI_CHECK_W),
    .OPEN_W (OPEN_W)
) u_rd_arb_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .cl_arvalid    (cl_arvalid),
    .cl_arready    (cl_arready),
    .cl_araddr     (cl_araddr),
    .cl_arlen      (cl_arlen),
    .cl_rvalid     (cl_rvalid),
    .cl_rdata      (cl_rdata),
    .cl_rresp      (cl_rresp),
    .cl_rlast      (cl_rlast),
    .illegal_valid (illegal_valid),
    .illegal_client(illegal_client),
    .illegal_check (illegal_check),
    .m_arvalid     (m_arvalid),
    .m_arready     (m_arready),
    .m_arid        (m_arid),
    .m_araddr      (m_araddr),
    .m_arlen       (m_arlen),
    .m_rvalid      (m_rvalid),
    .m_rready      (m_rready),
    .m_rid         (m_rid),
    .m_rdata       (m_rdata),
    .m_rresp       (m_rresp),
    .m_rlast       (m_rlast),
    .open_q        (open_q)
);
