// Window port checker bind

bind amv_window_port amv_window_port_checker #(
    .RECORDS    (RECORDS),
    .BANKS      (BANKS),
    .BANK_W     (BANK_W),
    .PLACE_W    (PLACE_W),
    .ENTRY_W    (ENTRY_W),
    .QUEUE_PTR_W(QUEUE_PTR_W)
) u_window_port_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .main_valid (u_slice.main_valid),
    .main_data  (u_slice.main_data),
    .skid_valid (u_slice.skid_valid),
    .skid_data  (u_slice.skid_data),
    .take_mask  (take_mask),
    .pop        (pop),
    .queue_count(queue_count)
);
