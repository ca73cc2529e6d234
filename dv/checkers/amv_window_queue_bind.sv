// Window bank queue checker bind

bind amv_window_queue amv_window_queue_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .PTR_W  (PTR_W),
    .RECORDS(RECORDS)
) u_window_queue_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .count    (count),
    .empty    (empty),
    .space    (space),
    .head     (head),
    .write_ptr(write_ptr),
    .read_ptr (read_ptr)
);
