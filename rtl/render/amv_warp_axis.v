// Warp axis upsampling
module amv_warp_axis (
    clk,
    wa_left,
    wa_right,
    wa_zero,
    wa_fx,
    wa_fy,
    wa_step_u,
    wa_step_v,
    wa_scale,
    wa_disp,
    wa_grad_u,
    wa_grad_v
);

  `include "amv_render.vh"

  input wire clk;
  input wire [AMV_WARP_PAIR_W-1:0] wa_left;
  input wire [AMV_WARP_PAIR_W-1:0] wa_right;
  input wire wa_zero;
  input wire [AMV_WARP_FRAC_W-1:0] wa_fx;
  input wire [AMV_WARP_FRAC_W-1:0] wa_fy;
  input wire [AMV_WARP_STEP_W-1:0] wa_step_u;
  input wire [AMV_WARP_STEP_W-1:0] wa_step_v;
  input wire [AMV_PANEL_STEP_W-1:0] wa_scale;
  output reg [AMV_WARP_DISP_W-1:0] wa_disp;
  output wire [AMV_WARP_GRAD_W-1:0] wa_grad_u;
  output reg [AMV_WARP_GRAD_W-1:0] wa_grad_v;

  localparam integer DISP_W = 24;
  localparam integer FRAC_W = 17;
  localparam integer STEP_W = 20;
  localparam integer SCALE_W = 16;
  localparam integer DIFF_W = 25;
  localparam integer ROW_W = 26;
  localparam integer SLOPE_W = 27;
  localparam integer PIXEL_W = 28;
  localparam integer GRAD_W = 24;
  localparam integer OUT_W = 30;

  // Vertical differences
  reg signed  [         DISP_W-1:0] top_left_p1;
  reg signed  [         DISP_W-1:0] top_right_p1;
  reg signed  [         DIFF_W-1:0] down_left_p1;
  reg signed  [         DIFF_W-1:0] down_right_p1;
  reg         [         FRAC_W-1:0] fx_p1;
  reg         [         FRAC_W-1:0] fy_p1;
  reg signed  [           DIFF_W:0] down_slope_p2;

  // Only the upper product bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [  FRAC_W+DIFF_W-1:0] row_left_prod_p4;
  wire        [  FRAC_W+DIFF_W-1:0] row_right_prod_p4;
  wire        [ FRAC_W+SLOPE_W-1:0] across_prod_p9;
  wire        [ SLOPE_W+STEP_W-1:0] grad_u_prod_p9;
  wire        [ PIXEL_W+STEP_W-1:0] grad_v_prod_p13;
  wire        [PIXEL_W+SCALE_W-1:0] disp_prod_p13;
  /* verilator lint_on UNUSEDSIGNAL */

  // Row values at both columns
  wire signed [         DISP_W-1:0] top_left_p4;
  wire signed [         DISP_W-1:0] top_right_p4;
  reg signed  [          ROW_W-1:0] row_left_p5;
  reg signed  [          ROW_W-1:0] row_right_p5;
  reg signed  [        SLOPE_W-1:0] slope_p6;
  wire        [         FRAC_W-1:0] fx_p6;
  wire signed [           DIFF_W:0] down_slope_p6;

  // Pixel values
  wire        [FRAC_W+DIFF_W+1-1:0] down_prod_p9;
  wire signed [          ROW_W-1:0] row_left_p9;
  wire signed [         DIFF_W-1:0] down_left_p9;
  reg signed  [        PIXEL_W-1:0] disp_p10;
  reg signed  [        PIXEL_W-1:0] down_p10;
  reg         [         GRAD_W-1:0] grad_u_p10;


  function [GRAD_W-1:0] sat_grad;
    input signed [SLOPE_W+STEP_W-12-1:0] value;
    begin
      if (value > $signed(
              {{(SLOPE_W + STEP_W - 12 - GRAD_W + 1) {1'b0}}, {(GRAD_W - 1) {1'b1}}}
          )) begin
        sat_grad = {1'b0, {(GRAD_W - 1) {1'b1}}};
      end else if (value < -$signed(
              {{(SLOPE_W + STEP_W - 12 - GRAD_W) {1'b0}}, 1'b1, {(GRAD_W - 1) {1'b0}}}
          )) begin
        sat_grad = {1'b1, {(GRAD_W - 1) {1'b0}}};
      end else begin
        sat_grad = value[GRAD_W-1:0];
      end
    end
  endfunction

  // Take the four vertices, or zeros for the identity warp
  always @(posedge clk) begin
    top_left_p1 <= wa_zero ? {DISP_W{1'b0}} : $signed(wa_left[DISP_W-1:0]);
    top_right_p1 <= wa_zero ? {DISP_W{1'b0}} : $signed(wa_right[DISP_W-1:0]);
    down_left_p1 <= wa_zero ? {DIFF_W{1'b0}} : $signed(
        {wa_left[47], wa_left[47:DISP_W]}
    ) - $signed(
        {wa_left[DISP_W-1], wa_left[DISP_W-1:0]}
    );
    down_right_p1 <= wa_zero ? {DIFF_W{1'b0}} : $signed(
        {wa_right[47], wa_right[47:DISP_W]}
    ) - $signed(
        {wa_right[DISP_W-1], wa_right[DISP_W-1:0]}
    );
    fx_p1 <= wa_fx;
    fy_p1 <= wa_fy;
  end

  always @(posedge clk) begin
    down_slope_p2 <= {down_right_p1[DIFF_W-1], down_right_p1} - {down_left_p1[DIFF_W-1], down_left_p1};
  end

  // Interpolate down each column
  amv_ewa_mul #(
      .A_W(FRAC_W),
      .B_W(DIFF_W),
      .A_SIGNED(0),
      .B_SIGNED(1)
  ) u_row_left (
      .clk    (clk),
      .en     (1'b1),
      .a      (fy_p1),
      .b      (down_left_p1),
      .product(row_left_prod_p4)
  );

  amv_ewa_mul #(
      .A_W(FRAC_W),
      .B_W(DIFF_W),
      .A_SIGNED(0),
      .B_SIGNED(1)
  ) u_row_right (
      .clk    (clk),
      .en     (1'b1),
      .a      (fy_p1),
      .b      (down_right_p1),
      .product(row_right_prod_p4)
  );

  amv_render_delay #(
      .WIDTH(2 * DISP_W),
      .DEPTH(3)
  ) u_top_delay (
      .clk(clk),
      .en (1'b1),
      .d  ({top_right_p1, top_left_p1}),
      .q  ({top_right_p4, top_left_p4})
  );

  always @(posedge clk) begin
    row_left_p5 <= {{(ROW_W - DISP_W) {top_left_p4[DISP_W-1]}}, top_left_p4} + $signed(
        row_left_prod_p4[FRAC_W+DIFF_W-1:16]
    );
    row_right_p5 <= {{(ROW_W - DISP_W) {top_right_p4[DISP_W-1]}}, top_right_p4} + $signed(
        row_right_prod_p4[FRAC_W+DIFF_W-1:16]
    );
  end

  always @(posedge clk) begin
    slope_p6 <= {row_right_p5[ROW_W-1], row_right_p5} - {row_left_p5[ROW_W-1], row_left_p5};
  end

  amv_render_delay #(
      .WIDTH(FRAC_W),
      .DEPTH(5)
  ) u_fx_delay (
      .clk(clk),
      .en (1'b1),
      .d  (fx_p1),
      .q  (fx_p6)
  );

  amv_render_delay #(
      .WIDTH(DIFF_W + 1),
      .DEPTH(4)
  ) u_down_slope_delay (
      .clk(clk),
      .en (1'b1),
      .d  (down_slope_p2),
      .q  (down_slope_p6)
  );

  // Interpolate across the cell
  amv_ewa_mul #(
      .A_W(FRAC_W),
      .B_W(SLOPE_W),
      .A_SIGNED(0),
      .B_SIGNED(1)
  ) u_across (
      .clk    (clk),
      .en     (1'b1),
      .a      (fx_p6),
      .b      (slope_p6),
      .product(across_prod_p9)
  );

  amv_ewa_mul #(
      .A_W(SLOPE_W),
      .B_W(STEP_W),
      .A_SIGNED(1),
      .B_SIGNED(0)
  ) u_grad_u (
      .clk    (clk),
      .en     (1'b1),
      .a      (slope_p6),
      .b      (wa_step_u),
      .product(grad_u_prod_p9)
  );

  amv_ewa_mul #(
      .A_W(FRAC_W),
      .B_W(DIFF_W + 1),
      .A_SIGNED(0),
      .B_SIGNED(1)
  ) u_down (
      .clk    (clk),
      .en     (1'b1),
      .a      (fx_p6),
      .b      (down_slope_p6),
      .product(down_prod_p9)
  );

  amv_render_delay #(
      .WIDTH(ROW_W),
      .DEPTH(4)
  ) u_row_left_delay (
      .clk(clk),
      .en (1'b1),
      .d  (row_left_p5),
      .q  (row_left_p9)
  );

  amv_render_delay #(
      .WIDTH(DIFF_W),
      .DEPTH(8)
  ) u_down_left_delay (
      .clk(clk),
      .en (1'b1),
      .d  (down_left_p1),
      .q  (down_left_p9)
  );

  always @(posedge clk) begin
    disp_p10 <= {{(PIXEL_W - ROW_W) {row_left_p9[ROW_W-1]}}, row_left_p9} + $signed(
        across_prod_p9[FRAC_W+SLOPE_W-1:16]
    );
    down_p10 <= {{(PIXEL_W - DIFF_W) {down_left_p9[DIFF_W-1]}}, down_left_p9} +
                {down_prod_p9[FRAC_W+DIFF_W], down_prod_p9[FRAC_W+DIFF_W:16]};
    grad_u_p10 <= sat_grad(grad_u_prod_p9[SLOPE_W+STEP_W-1:12]);
  end

  // Scale to panel pixels
  amv_ewa_mul #(
      .A_W(PIXEL_W),
      .B_W(STEP_W),
      .A_SIGNED(1),
      .B_SIGNED(0)
  ) u_grad_v (
      .clk    (clk),
      .en     (1'b1),
      .a      (down_p10),
      .b      (wa_step_v),
      .product(grad_v_prod_p13)
  );

  amv_ewa_mul #(
      .A_W(PIXEL_W),
      .B_W(SCALE_W),
      .A_SIGNED(1),
      .B_SIGNED(0)
  ) u_disp (
      .clk    (clk),
      .en     (1'b1),
      .a      (disp_p10),
      .b      (wa_scale),
      .product(disp_prod_p13)
  );

  amv_render_delay #(
      .WIDTH(GRAD_W),
      .DEPTH(4)
  ) u_grad_u_delay (
      .clk(clk),
      .en (1'b1),
      .d  (grad_u_p10),
      .q  (wa_grad_u)
  );

  always @(posedge clk) begin
    wa_disp   <= disp_prod_p13[OUT_W+12-1:12];
    wa_grad_v <= sat_grad(grad_v_prod_p13[PIXEL_W+STEP_W-2:12]);
  end

endmodule
