// Register block checker bind

bind amv_regs amv_regs_checker u_regs_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .apb_psel    (apb_psel),
    .apb_penable (apb_penable),
    .apb_pready  (apb_pready),
    .apb_pslverr (apb_pslverr),
    .apb_prdata  (apb_prdata),
    .irq         (irq),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q),
    .enable_q    (enable_q),
    .scratch_lo_q(scratch_lo_q),
    .scratch_hi_q(scratch_hi_q),
    .prog_wr_en  (prog_wr_en),
    .queue_level (queue_level),
    .pending_q   (pending_q)
);
