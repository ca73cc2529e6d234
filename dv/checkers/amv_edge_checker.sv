// Clock edge checker
module amv_edge_checker #(
    parameter int    WIDTH = 1,
    parameter string NAME  = "signals"
) (
    input logic             clk,
    input logic             enable,
    input logic [WIDTH-1:0] watched
);

  realtime edge_time = -1.0;

  // Record each rising edge
  always @(posedge clk) edge_time = $realtime;

  // Flag a change between edges. A register behind these signals samples them at its next edge,
  // so a change that no edge of clk launched can fall inside its setup window.
  always @(watched) begin
    if (enable === 1'b1 && edge_time >= 0.0 && $realtime != edge_time) begin
      a_change_at_edge :
      assert (0)
      else
        $error(
            "%m: %s changed at %0t, %0t after the last edge", NAME, $realtime, $realtime - edge_time
        );
    end
  end

endmodule
