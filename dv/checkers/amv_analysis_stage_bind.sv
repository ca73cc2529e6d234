// Analysis stage checker bind

bind amv_analysis_stage amv_analysis_stage_checker u_analysis_stage_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .ana_start    (ana_start),
    .busy         (busy),
    .ana_done     (ana_done),
    .rd_arvalid   (rd_arvalid),
    .binl_aw_valid(binl_aw_valid),
    .binr_aw_valid(binr_aw_valid),
    .fetch_done   (fetch_done),
    .scaler_done  (scaler_done),
    .cut_done     (cut_done),
    .binl_done    (binl_done),
    .binr_done    (binr_done)
);
