// Frame writer checker
module amv_frame_writer_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input logic         in_ready,
    input logic [ 33:0] in_record,
    input logic [ 11:0] pix_x,
    input logic [ 11:0] pix_y,
    input logic [ 11:0] last_x,
    input logic         aw_valid,
    input logic         aw_ready,
    input logic [ 39:0] aw_addr,
    input logic [  7:0] aw_len,
    input logic         w_valid,
    input logic         w_ready,
    input logic [287:0] w_beat,
    input logic         burst_push,
    input logic [  4:0] burst_len,
    input logic [  5:0] buf_level,
    input logic         b_valid,
    input logic [  5:0] outstanding
);

  logic in_sof;
  logic in_eol;
  assign in_sof = in_record[32];
  assign in_eol = in_record[33];

  // Flags agree with the writer's own count
  a_sof_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready |-> in_sof == (pix_x == 12'd0 && pix_y == 12'd0))
  else $error("%m: start of frame at pixel %0d of row %0d", pix_x, pix_y);

  a_eol_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready |-> in_eol == (pix_x == last_x))
  else $error("%m: end of line at pixel %0d, row ends at %0d", pix_x, last_x);

  // Requests only for bursts whose beats are all buffered
  a_burst_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_push |-> buf_level + 6'd1 >= 6'(burst_len))
  else $error("%m: burst of %0d beats queued with %0d beats buffered", burst_len, buf_level + 1);

  a_burst_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> amv_axi_rules::burst_legal(64'(aw_addr), aw_len))
  else $error("%m: write burst of %0d beats at 0x%h is not legal", aw_len + 1, aw_addr);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> outstanding != 6'd0)
  else $error("%m: write response without a burst outstanding");

  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

  amv_valid_ready_checker #(
      .WIDTH(34)
  ) u_in (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(in_valid),
      .ready(in_ready),
      .data (in_record)
  );

  amv_valid_ready_checker #(
      .WIDTH(48)
  ) u_aw (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(aw_valid),
      .ready(aw_ready),
      .data ({aw_addr, aw_len})
  );

  amv_valid_ready_checker #(
      .WIDTH(288)
  ) u_w (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(w_valid),
      .ready(w_ready),
      .data (w_beat)
  );

endmodule
