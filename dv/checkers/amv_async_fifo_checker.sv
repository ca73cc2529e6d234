// Asynchronous FIFO checker
module amv_async_fifo_checker #(
    parameter int WIDTH = 32
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [WIDTH-1:0] wr_data,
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

  // Words written, oldest first. A read may skip words that a reset dropped, never go back.
  logic [WIDTH-1:0] written[$];
  logic             unwritten;

  always @(posedge wr_clk) begin
    if (wr_rst_n && wr_valid && wr_ready) written.push_back(wr_data);
  end

  always @(posedge rd_clk) begin
    unwritten = 1'b0;
    if (rd_rst_n && rd_valid && rd_ready) begin
      while (written.size() != 0 && written[0] != rd_data) void'(written.pop_front());
      if (written.size() == 0) unwritten = 1'b1;
      else void'(written.pop_front());
    end
  end

  a_read_written :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !unwritten)
  else $error("%m: a word read that was not written, or out of order");

endmodule
