// Stripe sequencer checker
module amv_qft_stripe_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        qs_start,
    input logic        qs_busy,
    input logic [ 8:0] ring_first_line,
    input logic        ring_rd_en,
    input logic        out_valid,
    input logic        out_ready,
    input logic        out_view,
    input logic [19:0] out_value,
    input logic [12:0] out_edge,
    input logic        fft_in_valid,
    input logic        fft_in_ready,
    input logic        sobel_in_valid,
    input logic        sobel_in_ready,
    input logic        sal_wr_en,
    input logic        readout_busy
);

  // Readout stream
  amv_valid_ready_checker #(
      .WIDTH(34)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data ({out_view, out_value, out_edge})
  );

  // The core and the Sobel unit take every point they are offered
  a_fft_taken :
  assert property (@(posedge clk) disable iff (!rst_n) fft_in_valid |-> fft_in_ready)
  else $error("%m: FFT point offered while the core is not ready");

  a_sobel_taken :
  assert property (@(posedge clk) disable iff (!rst_n) sobel_in_valid |-> sobel_in_ready)
  else $error("%m: luma offered while the Sobel unit is not ready");

  // The single saliency buffer is never written while it is read out
  a_saliency_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) sal_wr_en |-> !readout_busy)
  else $error("%m: saliency written during the readout");

  // The first needed line only moves forward within a frame
  a_first_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      qs_busy && $past(qs_busy) |-> ring_first_line >= $past(ring_first_line))
  else $error("%m: first needed line moved back");

  // Idle means quiet
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !qs_busy |-> !ring_rd_en && !fft_in_valid)
  else $error("%m: reads or points while idle");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) qs_start |-> !qs_busy)
  else $error("%m: start while busy");

endmodule
