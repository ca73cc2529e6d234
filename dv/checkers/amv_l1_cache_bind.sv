// L1 cache checker bind

bind amv_l1_cache amv_l1_cache_checker #(
    .ENTRIES(ENTRIES),
    .ENTRY_W(ENTRY_W)
) u_l1_cache_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .l1_in_valid (l1_in_valid),
    .l1_in_ready (l1_in_ready),
    .l1_in_mask  (l1_in_mask),
    .l1_in_data  (l1_in_data),
    .l1_out_valid(l1_out_valid),
    .l1_out_ready(l1_out_ready),
    .l1_out_data (l1_out_data),
    .entry_valid (entry_valid),
    .entry_addr  (entry_addr),
    .entry_weight(entry_weight),
    .group_accept(group_accept),
    .group_eor   (group_eor),
    .group_mask  (group_mask),
    .group_data  (group_data),
    .evict       (evict),
    .head        (head),
    .used        (used)
);
