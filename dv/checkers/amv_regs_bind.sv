// Register block checker bind

bind amv_regs amv_regs_checker #(
    .IRQ_W         (AMV_IRQ_W),
    .ILLEGAL_BIT   (AMV_IRQ_AXI_ILLEGAL_BIT),
    .INFO_W        (AMV_ERROR_INFO_W),
    .ILLEGAL_INFO_W(AMV_ILLEGAL_INFO_W),
    .SET_W         (AMV_SET_W)
) u_regs_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .apb_psel        (apb_psel),
    .apb_penable     (apb_penable),
    .apb_pready      (apb_pready),
    .apb_pslverr     (apb_pslverr),
    .apb_prdata      (apb_prdata),
    .irq             (irq),
    .irq_status_q    (irq_status_q),
    .irq_enable_q    (irq_enable_q),
    .irq_event       (irq_event),
    .axi_illegal_info(axi_illegal_info),
    .error_info_q    (error_info_q),
    .slot_start      (slot_start),
    .shadow_write    (shadow_write),
    .commit_write    (commit_write),
    .shadow_q        (shadow_q),
    .context_q       (context_q),
    .enable_q        (enable_q),
    .scratch_lo_q    (scratch_lo_q),
    .scratch_hi_q    (scratch_hi_q),
    .prog_wr_en      (prog_wr_en),
    .queue_level     (queue_level),
    .pending_q       (pending_q)
);
