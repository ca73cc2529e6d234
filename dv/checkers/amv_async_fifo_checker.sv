// Asynchronous FIFO checker
module amv_async_fifo_checker #(
    parameter int WIDTH  = 32,
    parameter int ADDR_W = 4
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

  // Words written, oldest first, each with its write number. A read may skip words that a reset
  // dropped, never go back.
  localparam int IN_FLIGHT_MAX = (1 << ADDR_W) + 2;
  logic [WIDTH-1:0] written[$];
  int unsigned      written_number[$];
  int unsigned      write_count;
  logic             unwritten;
  logic             too_old;

  always @(posedge wr_clk) begin
    if (wr_rst_n && wr_valid && wr_ready) begin
      written.push_back(wr_data);
      written_number.push_back(write_count);
      write_count <= write_count + 1;
    end
  end

  initial write_count = 0;

  // The write count is taken before any write of the same edge, as the read cannot see that one
  always @(posedge rd_clk) begin
    unwritten = 1'b0;
    too_old   = 1'b0;
    if (rd_rst_n && rd_valid && rd_ready) begin
      while (written.size() != 0 && written[0] != rd_data) begin
        void'(written.pop_front());
        void'(written_number.pop_front());
      end
      if (written.size() == 0) begin
        unwritten = 1'b1;
      end else begin
        void'(written.pop_front());
        too_old = write_count - written_number.pop_front() > IN_FLIGHT_MAX;
      end
    end
  end

  a_read_written :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !unwritten)
  else $error("%m: a word read that was not written, or out of order");

  // A word read was written at most the FIFO depth plus two writes earlier
  a_read_recent :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !too_old)
  else $error("%m: a word read more than %0d writes after it was written", IN_FLIGHT_MAX);

endmodule
