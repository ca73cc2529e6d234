// Stream input checker
module amv_stream_in_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        port_valid,
    input logic        port_ready,
    input logic [33:0] port_payload,
    input logic        tvalid,
    input logic        tready,
    input logic [33:0] tpayload,
    input logic        waiting,
    input logic        frame_allow,
    input logic        out_valid,
    input logic        out_ready,
    input logic [33:0] out_record,
    input logic        frame_start,
    input logic        frame_end,
    input logic        frame_abort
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

  // No transfer at the port while the unit is in reset
  always @(posedge clk) begin
    if (!rst_n && port_valid && port_ready) begin
      $error("%m: pixel taken during reset");
    end
  end

  // An early start of frame ends the frame once
  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) frame_abort |=> !frame_abort)
  else $error("%m: abort longer than one cycle");

  a_abort_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_abort |-> !frame_start)
  else $error("%m: abort with a frame start");

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) frame_abort);

  c_early_sof :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && tuser && !waiting);

  // The source must hold its pixel at the port and the slice behind it, and the output its record
  amv_valid_ready_checker #(
      .WIDTH(34)
  ) u_port (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(port_valid),
      .ready(port_ready),
      .data (port_payload)
  );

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
