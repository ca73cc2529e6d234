// Box filter checker bind
bind amv_box_filter amv_box_filter_checker u_box_filter_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .box_clear(box_clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  ({in_edge, in_value}),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data ({out_edge, out_sum})
);
