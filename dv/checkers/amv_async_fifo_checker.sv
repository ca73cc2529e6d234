// Asynchronous FIFO checker
module amv_async_fifo_checker #(
    parameter int WIDTH = 32
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_ready,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data
);

  // Nothing taken or offered by a side in reset
  a_wr_closed_in_reset :
  assert property (@(posedge wr_clk) !wr_rst_n |-> !wr_ready)
  else $error("%m: write side ready during its reset");

  a_rd_closed_in_reset :
  assert property (@(posedge rd_clk) !rd_rst_n |-> !rd_valid)
  else $error("%m: read side valid during its reset");

  // Read handshake, held across a write-side reset too
  amv_valid_ready_checker #(
      .WIDTH(WIDTH)
  ) u_read (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .valid(rd_valid),
      .ready(rd_ready),
      .data (rd_data)
  );

endmodule
