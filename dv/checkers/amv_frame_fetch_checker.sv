// Frame read engine checker
module amv_frame_fetch_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         arvalid,
    input logic         arready,
    input logic [ 39:0] araddr,
    input logic [  7:0] arlen,
    input logic         rvalid,
    input logic         buf_in_ready,
    input logic [  5:0] reserved,
    input logic         out_valid,
    input logic         out_ready,
    input logic [ 33:0] out_record,
    input logic         busy,
    input logic         start
);

  // Burst shape
  a_burst_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> amv_axi_rules::burst_legal(64'(araddr), arlen))
  else $error("%m: read burst of %0d beats at 0x%h is not legal", arlen + 1, araddr);

  // Read data always has room
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> buf_in_ready)
  else $error("%m: read beat arrived with the buffer full");

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= 6'd32)
  else $error("%m: %0d beats promised to a 32-beat buffer", reserved);

  // No read data while idle
  a_no_stray_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> busy)
  else $error("%m: read beat while no frame is being read");

  c_start_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) start && busy);

  amv_valid_ready_checker #(
      .WIDTH(40 + 8)
  ) u_ar (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .data ({araddr, arlen})
  );

  amv_valid_ready_checker #(
      .WIDTH(34)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_record)
  );

endmodule
