// Assembly core checker bind

bind amv_asm_core amv_asm_core_checker u_asm_core_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .asm_start    (asm_start),
    .asm_busy     (asm_busy),
    .asm_done     (asm_done),
    .prog_wr_en   (prog_wr_en),
    .col_valid    (col_valid),
    .col_ready    (col_ready),
    .col_data     (col_data),
    .data_valid   (data_valid),
    .data_ready   (data_ready),
    .cfg_valid    (cfg_valid),
    .cfg_ready    (cfg_ready),
    .cfg_data     (cfg_data),
    .pending      (pending),
    .mul_wb_valid (mul_wb_valid),
    .mul_wb_reg   (mul_wb_reg),
    .pack_wb_valid(pack_wb_valid),
    .pack_wb_reg  (pack_wb_reg),
    .load_wb_valid(load_valid_s1 && !load_to_acc_s1),
    .load_wb_reg  (load_reg_s1)
);
