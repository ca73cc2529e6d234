// FFT core checker
module amv_fft_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        fft_clear,
    input logic [ 1:0] fft_length,
    input logic        fft_inverse,
    input logic        fft_halve,
    input logic        in_valid,
    input logic        in_ready,
    input logic [44:0] in_data,
    input logic        out_valid,
    input logic        out_ready,
    input logic [43:0] out_data
);

  // Input and output handshakes
  amv_valid_ready_checker #(
      .WIDTH(45)
  ) u_in (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(in_valid && !fft_clear),
      .ready(in_ready),
      .data (in_data)
  );

  amv_valid_ready_checker #(
      .WIDTH(44)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

  // Nothing enters during a clear
  a_clear_blocks_input :
  assert property (@(posedge clk) disable iff (!rst_n) fft_clear |-> !in_ready)
  else $error("%m: point accepted during a clear");

  // The clear empties the output
  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) fft_clear |=> !out_valid)
  else $error("%m: output valid after a clear");

  // Mode only changes at a clear
  a_mode_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fft_clear && !$past(fft_clear) |-> $stable({fft_length, fft_inverse, fft_halve}))
  else $error("%m: length or direction changed without a clear");

  // Ready follows the output register
  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fft_clear |-> in_ready == (!out_valid || out_ready))
  else $error("%m: input ready does not follow the output");

endmodule
