// Warp fetch checker
module amv_warp_fetch_checker #(
    parameter int OUTSTANDING_MAX = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic        rd_arvalid,
    input logic        rd_arready,
    input logic [39:0] rd_araddr,
    input logic [ 7:0] rd_arlen,
    input logic [ 4:0] outstanding,
    input logic [ 1:0] owned,
    input logic [ 1:0] filled,
    input logic        head_buf,
    input logic        ret_buf,
    input logic [ 3:0] bank_write,
    input logic        wf_rd_en,
    input logic        band_release
);

  amv_valid_ready_checker #(
      .WIDTH(48)
  ) u_read (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rd_arvalid),
      .ready(rd_arready),
      .data ({rd_arlen, rd_araddr})
  );

  // Single aligned beats, never more than the limit in flight
  a_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_arvalid |-> rd_arlen == 8'd0 && rd_araddr[4:0] == 5'd0)
  else $error("%m: read is not one aligned beat");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUTSTANDING_MAX)
  else $error("%m: %0d reads outstanding", outstanding);

  // Write only a band that is owned and not yet filled
  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_write != 4'd0 |-> owned[ret_buf] && !filled[ret_buf])
  else $error("%m: band store written outside a band being filled");

  // Release only a filled band
  a_release_filled :
  assert property (@(posedge clk) disable iff (!rst_n) band_release |-> filled[head_buf])
  else $error("%m: band released before it was filled");

  a_filled_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (filled & ~owned) == 2'b00)
  else $error("%m: filled band without an owner");

endmodule
