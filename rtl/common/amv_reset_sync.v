// Reset synchronizer
module amv_reset_sync (
    input  wire clk,
    input  wire rst_async_n,
    output wire rst_sync_n
);

  // Assert at once, release two edges after the input
  amv_sync_2ff #(
      .WIDTH(1)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_async_n),
      .d    (1'b1),
      .q    (rst_sync_n)
  );

endmodule
