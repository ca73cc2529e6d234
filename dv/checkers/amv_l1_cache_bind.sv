// L1 cache checker bind

bind amv_l1_cache amv_l1_cache_checker #(
    .ENTRIES  (ENTRIES),
    .ENTRY_W  (ENTRY_W),
    .MERGE_MAX(MERGE_MAX)
) u_l1_cache_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .l1_in_valid (l1_in_valid),
    .l1_in_ready (l1_in_ready),
    .l1_in_mask  (l1_in_mask),
    .l1_in_data  (l1_in_data),
    .l1_out_valid(l1_out_valid),
    .l1_out_ready(l1_out_ready),
    .l1_out_mask (l1_out_mask),
    .l1_out_data (l1_out_data),
    .entry_valid (entry_valid),
    .entry_addr  (entry_addr),
    .entry_weight(entry_weight),
    .entry_count (entry_count),
    .next_valid  (next_valid),
    .group_valid (group_valid),
    .group_merge (group_merge),
    .token_go    (token_go),
    .group_mask  (group_mask),
    .group_data  (group_data),
    .group_miss  (group_miss),
    .group_slot  (group_slot),
    .pend_valid  (pend_valid),
    .pend_read   (pend_read),
    .pend_base   (pend_base),
    .pend_count  (pend_count),
    .read_mask   (read_mask),
    .used        (used)
);
