// Valid and ready handshake checker
module amv_valid_ready_checker #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  // Hold valid and data until taken
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("%m: valid dropped before ready");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("%m: data changed while waiting for ready");

  // Known control after reset
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("%m: valid is unknown");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(ready))
  else $error("%m: ready is unknown");

endmodule
