// Render stage testbench at full panel width
`timescale 1ns / 1ps

module tb_render_stage_full;

  tb_render_stage #(
      .PANEL_W_MAX  (3840),
      .WINDOW_ADDR_W(15)
  ) tb ();

endmodule
