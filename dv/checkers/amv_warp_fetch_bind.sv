// Warp fetch checker bind

bind amv_warp_fetch amv_warp_fetch_checker #(
    .OUTSTANDING_MAX(OUTSTANDING_MAX)
) u_warp_fetch_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .rd_arvalid     (rd_arvalid),
    .rd_arready     (rd_arready),
    .rd_araddr      (rd_araddr),
    .rd_arlen       (rd_arlen),
    .outstanding    (outstanding),
    .owned          (owned),
    .filled         (filled),
    .head_buf       (head_buf),
    .ret_buf        (ret_buf),
    .bank_write     (bank_write),
    .wf_rd_en       (wf_rd_en),
    .band_release   (band_release)
);
