// Clock gate
module amv_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_enable,
    output wire clk_gated
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(clk_gated)
  );
`else
  reg enable_latched;

  // Model the latch of the gate cell, which holds the enable while the clock is low
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk) begin
      enable_latched = enable | test_enable;
    end
  end

  /* verilator lint_on LATCH */

  assign clk_gated = clk & enable_latched;
`endif

endmodule
