// Stream input checker
module amv_stream_in_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        tvalid,
    input logic        tready,
    input logic [33:0] tpayload,
    input logic        waiting,
    input logic        frame_allow,
    input logic        out_valid,
    input logic        out_ready,
    input logic [33:0] out_record,
    input logic        frame_start,
    input logic        frame_end
);

  logic tuser;
  assign tuser = tpayload[32];

  // A frame starts only while allowed
  a_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && tready && tuser && waiting |-> frame_allow)
  else $error("%m: start of frame taken while not allowed");

  // Never a start of frame inside a frame
  a_no_early_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && tready && tuser |-> waiting)
  else $error("%m: start of frame taken inside a frame");

  a_frame_events :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_start && frame_end))
  else $error("%m: frame start and end in one cycle");

  c_early_sof :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && tuser && !waiting);

  // The source must hold its pixel, and the output must hold its record
  amv_valid_ready_checker #(
      .WIDTH(34)
  ) u_in (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tvalid),
      .ready(tready),
      .data (tpayload)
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
