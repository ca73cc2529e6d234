// Warp interpolation checker bind

bind amv_warp_interp amv_warp_interp_checker #(
    .FIFO_DEPTH (FIFO_DEPTH),
    .CREDIT_W   (CREDIT_W),
    .VALID_DEPTH(VALID_DEPTH),
    .VIEWS      (AMV_VIEWS_MAX)
) u_warp_interp_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .wi_start     (wi_start),
    .wi_done      (wi_done),
    .wi_retire_row(wi_retire_row),
    .tex_valid    (tex_valid),
    .tex_ready    (tex_ready),
    .tex_data     (tex_data),
    .splat_valid  (splat_valid),
    .splat_ready  (splat_ready),
    .splat_data   (splat_data),
    .state        (state),
    .warp_valid   (warp_valid),
    .cell_row     (cell_row),
    .wf_band_ready(wf_band_ready),
    .wf_band_row  (wf_band_row),
    .row_nominal  (row_nominal),
    .cfg_margin   (cfg_margin),
    .issue_mask   (issue_mask),
    .fifo_in_ready(fifo_in_ready),
    .push         (mask_pipe[VALID_DEPTH]),
    .credit       (credit),
    .cfg_views    (cfg_views),
    .cfg_baseline (cfg_baseline),
    .view_k       (view_k)
);
