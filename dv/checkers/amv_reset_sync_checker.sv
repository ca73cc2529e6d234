// Reset synchronizer checker
module amv_reset_sync_checker (
    input logic clk,
    input logic rst_async_n,
    input logic meta,
    input logic rst_sync_n
);

  // The flops start unknown, so check them once the reset has been seen
  bit reset_seen = 1'b0;
  always @(posedge clk or negedge rst_async_n) if (!rst_async_n) reset_seen <= 1'b1;

  // The synchronizer holds 00, 01 or 11, filling from its first flop
  a_sync_kept :
  assert property (@(posedge clk) reset_seen |-> !rst_sync_n || meta)
  else $error("%m: reset released ahead of the first synchronizer flop");

endmodule
