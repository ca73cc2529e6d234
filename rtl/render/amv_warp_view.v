// Warp view lane
module amv_warp_view (
    clk,
    wv_k,
    wv_disp_x,
    wv_disp_y,
    wv_grad_xu,
    wv_grad_xv,
    wv_grad_yu,
    wv_grad_yv,
    wv_pos_u,
    wv_pos_v,
    wv_scale_x,
    wv_scale_y,
    wv_rgb,
    wv_view,
    wv_source,
    wv_token,
    wv_token_row,
    wv_splat
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"
  `include "amv_render.vh"

  input wire clk;
  input wire [AMV_VIEW_FACTOR_W-1:0] wv_k;
  input wire [AMV_WARP_DISP_W-1:0] wv_disp_x;
  input wire [AMV_WARP_DISP_W-1:0] wv_disp_y;
  input wire [AMV_WARP_GRAD_W-1:0] wv_grad_xu;
  input wire [AMV_WARP_GRAD_W-1:0] wv_grad_xv;
  input wire [AMV_WARP_GRAD_W-1:0] wv_grad_yu;
  input wire [AMV_WARP_GRAD_W-1:0] wv_grad_yv;
  input wire [AMV_WARP_POS_W-1:0] wv_pos_u;
  input wire [AMV_WARP_POS_W-1:0] wv_pos_v;
  input wire [AMV_PANEL_STEP_W-1:0] wv_scale_x;
  input wire [AMV_PANEL_STEP_W-1:0] wv_scale_y;
  input wire [AMV_PIXEL_W-1:0] wv_rgb;
  input wire [AMV_VIEW_ID_W-1:0] wv_view;
  input wire wv_source;
  input wire wv_token;
  input wire [AMV_PANEL_Y_W-1:0] wv_token_row;
  output reg [AMV_SPLAT_W-1:0] wv_splat;

  localparam integer K_W = 16;
  localparam integer DISP_W = 30;
  localparam integer GRAD_W = 24;
  localparam integer POS_W = 27;
  localparam integer SCALE_W = 16;
  localparam integer DISP_PROD_W = K_W + DISP_W;
  localparam integer GRAD_PROD_W = K_W + GRAD_W;
  localparam integer POS_LOW_W = 18;
  localparam integer POS_HIGH_W = DISP_PROD_W - POS_LOW_W + 1;
  localparam integer JAC_LOW_W = 16;
  localparam integer JAC_HIGH_W = GRAD_PROD_W - JAC_LOW_W + 1;
  localparam integer SIDE_W = 30 + 4 + 1 + 1 + 12;

  wire [DISP_PROD_W-1:0] prod_x_v3;
  wire [DISP_PROD_W-1:0] prod_y_v3;
  wire [GRAD_PROD_W-1:0] prod_xu_v3;
  wire [GRAD_PROD_W-1:0] prod_xv_v3;
  wire [GRAD_PROD_W-1:0] prod_yu_v3;
  wire [GRAD_PROD_W-1:0] prod_yv_v3;
  wire [POS_W-1:0] pos_u_v3;
  wire [POS_W-1:0] pos_v_v3;
  wire [SIDE_W-1:0] side_v3;

  // Low halves and their carries; only the carries of the positions are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg [POS_LOW_W+1:0] low_x_v4;
  reg [POS_LOW_W+1:0] low_y_v4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [JAC_LOW_W:0] low_xu_v4;
  reg [JAC_LOW_W:0] low_xv_v4;
  reg [JAC_LOW_W:0] low_yu_v4;
  reg [JAC_LOW_W:0] low_yv_v4;
  reg signed [POS_HIGH_W-1:0] high_x_v4;
  reg signed [POS_HIGH_W-1:0] high_y_v4;
  reg signed [JAC_HIGH_W-1:0] high_xu_v4;
  reg signed [JAC_HIGH_W-1:0] high_xv_v4;
  reg signed [JAC_HIGH_W-1:0] high_yu_v4;
  reg signed [JAC_HIGH_W-1:0] high_yv_v4;
  reg [SIDE_W-1:0] side_v4;

  // Rounded sums
  reg signed [POS_HIGH_W-1:0] sum_x_v5;
  reg signed [POS_HIGH_W-1:0] sum_y_v5;
  reg signed [JAC_HIGH_W-1:0] sum_xu_v5;
  reg signed [JAC_HIGH_W-1:0] sum_xv_v5;
  reg signed [JAC_HIGH_W-1:0] sum_yu_v5;
  reg signed [JAC_HIGH_W-1:0] sum_yv_v5;
  reg [SIDE_W-1:0] side_v5;

  wire [AMV_PIXEL_W-1:0] rgb_v5;
  wire [3:0] view_v5;
  wire source_v5;
  wire token_v5;
  wire [11:0] token_row_v5;

  function [AMV_POS_W-1:0] sat_pos;
    input signed [POS_HIGH_W-1:0] value;
    begin
      if (value > $signed({{(POS_HIGH_W - AMV_POS_W + 1) {1'b0}}, {(AMV_POS_W - 1) {1'b1}}})) begin
        sat_pos = {1'b0, {(AMV_POS_W - 1) {1'b1}}};
      end else if (value < $signed(
              {{(POS_HIGH_W - AMV_POS_W + 1) {1'b1}}, {(AMV_POS_W - 1) {1'b0}}}
          )) begin
        sat_pos = {1'b1, {(AMV_POS_W - 1) {1'b0}}};
      end else begin
        sat_pos = value[AMV_POS_W-1:0];
      end
    end
  endfunction

  function [AMV_JAC_W-1:0] sat_jac;
    input signed [JAC_HIGH_W-1:0] value;
    begin
      if (value > $signed({{(JAC_HIGH_W - AMV_JAC_W + 1) {1'b0}}, {(AMV_JAC_W - 1) {1'b1}}})) begin
        sat_jac = {1'b0, {(AMV_JAC_W - 1) {1'b1}}};
      end else if (value < $signed(
              {{(JAC_HIGH_W - AMV_JAC_W + 1) {1'b1}}, {(AMV_JAC_W - 1) {1'b0}}}
          )) begin
        sat_jac = {1'b1, {(AMV_JAC_W - 1) {1'b0}}};
      end else begin
        sat_jac = value[AMV_JAC_W-1:0];
      end
    end
  endfunction

  // Multiply by the view factor
  amv_ewa_mul #(
      .A_W(K_W),
      .B_W(DISP_W),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_x (
      .clk    (clk),
      .en     (1'b1),
      .a      (wv_k),
      .b      (wv_disp_x),
      .product(prod_x_v3)
  );

  amv_ewa_mul #(
      .A_W(K_W),
      .B_W(DISP_W),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_y (
      .clk    (clk),
      .en     (1'b1),
      .a      (wv_k),
      .b      (wv_disp_y),
      .product(prod_y_v3)
  );

  amv_ewa_mul #(
      .A_W(K_W),
      .B_W(GRAD_W),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_xu (
      .clk    (clk),
      .en     (1'b1),
      .a      (wv_k),
      .b      (wv_grad_xu),
      .product(prod_xu_v3)
  );

  amv_ewa_mul #(
      .A_W(K_W),
      .B_W(GRAD_W),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_xv (
      .clk    (clk),
      .en     (1'b1),
      .a      (wv_k),
      .b      (wv_grad_xv),
      .product(prod_xv_v3)
  );

  amv_ewa_mul #(
      .A_W(K_W),
      .B_W(GRAD_W),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_yu (
      .clk    (clk),
      .en     (1'b1),
      .a      (wv_k),
      .b      (wv_grad_yu),
      .product(prod_yu_v3)
  );

  amv_ewa_mul #(
      .A_W(K_W),
      .B_W(GRAD_W),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_yv (
      .clk    (clk),
      .en     (1'b1),
      .a      (wv_k),
      .b      (wv_grad_yv),
      .product(prod_yv_v3)
  );

  amv_render_delay #(
      .WIDTH(2 * POS_W + SIDE_W),
      .DEPTH(3)
  ) u_side_delay (
      .clk(clk),
      .en (1'b1),
      .d  ({wv_pos_v, wv_pos_u, wv_token_row, wv_token, wv_source, wv_view, wv_rgb}),
      .q  ({pos_v_v3, pos_u_v3, side_v3})
  );

  // Add the low bits with the rounding constant, carry into the high bits
  always @(posedge clk) begin
    low_x_v4 <= {2'b00, prod_x_v3[POS_LOW_W-1:0]} + {2'b00, pos_u_v3[5:0], 12'd0} + 20'h2_0000;
    low_y_v4 <= {2'b00, prod_y_v3[POS_LOW_W-1:0]} + {2'b00, pos_v_v3[5:0], 12'd0} + 20'h2_0000;
    low_xu_v4 <= {1'b0, prod_xu_v3[JAC_LOW_W-1:0]} + 17'h0_8000;
    low_xv_v4 <= {1'b0, prod_xv_v3[JAC_LOW_W-1:0]} + 17'h0_8000;
    low_yu_v4 <= {1'b0, prod_yu_v3[JAC_LOW_W-1:0]} + 17'h0_8000;
    low_yv_v4 <= {1'b0, prod_yv_v3[JAC_LOW_W-1:0]} + 17'h0_8000;
    high_x_v4 <= $signed(
        {prod_x_v3[DISP_PROD_W-1], prod_x_v3[DISP_PROD_W-1:POS_LOW_W]}
    ) + $signed(
        {{(POS_HIGH_W - POS_W + 6) {1'b0}}, pos_u_v3[POS_W-1:6]}
    );
    high_y_v4 <= $signed(
        {prod_y_v3[DISP_PROD_W-1], prod_y_v3[DISP_PROD_W-1:POS_LOW_W]}
    ) + $signed(
        {{(POS_HIGH_W - POS_W + 6) {1'b0}}, pos_v_v3[POS_W-1:6]}
    );
    high_xu_v4 <= $signed(
        {prod_xu_v3[GRAD_PROD_W-1], prod_xu_v3[GRAD_PROD_W-1:JAC_LOW_W]}
    ) + $signed(
        {{(JAC_HIGH_W - SCALE_W) {1'b0}}, wv_scale_x}
    );
    high_xv_v4 <= $signed({prod_xv_v3[GRAD_PROD_W-1], prod_xv_v3[GRAD_PROD_W-1:JAC_LOW_W]});
    high_yu_v4 <= $signed({prod_yu_v3[GRAD_PROD_W-1], prod_yu_v3[GRAD_PROD_W-1:JAC_LOW_W]});
    high_yv_v4 <= $signed(
        {prod_yv_v3[GRAD_PROD_W-1], prod_yv_v3[GRAD_PROD_W-1:JAC_LOW_W]}
    ) + $signed(
        {{(JAC_HIGH_W - SCALE_W) {1'b0}}, wv_scale_y}
    );
    side_v4 <= side_v3;
  end

  always @(posedge clk) begin
    sum_x_v5  <= high_x_v4 + $signed({{(POS_HIGH_W - 2) {1'b0}}, low_x_v4[POS_LOW_W+1:POS_LOW_W]});
    sum_y_v5  <= high_y_v4 + $signed({{(POS_HIGH_W - 2) {1'b0}}, low_y_v4[POS_LOW_W+1:POS_LOW_W]});
    sum_xu_v5 <= high_xu_v4 + $signed({{(JAC_HIGH_W - 1) {1'b0}}, low_xu_v4[JAC_LOW_W]});
    sum_xv_v5 <= high_xv_v4 + $signed({{(JAC_HIGH_W - 1) {1'b0}}, low_xv_v4[JAC_LOW_W]});
    sum_yu_v5 <= high_yu_v4 + $signed({{(JAC_HIGH_W - 1) {1'b0}}, low_yu_v4[JAC_LOW_W]});
    sum_yv_v5 <= high_yv_v4 + $signed({{(JAC_HIGH_W - 1) {1'b0}}, low_yv_v4[JAC_LOW_W]});
    side_v5   <= side_v4;
  end

  assign {token_row_v5, token_v5, source_v5, view_v5, rgb_v5} = side_v5;

  // Saturate and pack the record, or the token
  always @(posedge clk) begin
    wv_splat <= {AMV_SPLAT_W{1'b0}};
    if (token_v5) begin
      wv_splat[AMV_SPLAT_Y_LSB+:AMV_POS_W] <= {2'b00, token_row_v5, 6'd0};
      wv_splat[AMV_SPLAT_EOR_BIT] <= 1'b1;
    end else begin
      wv_splat[AMV_SPLAT_X_LSB+:AMV_POS_W] <= sat_pos(sum_x_v5);
      wv_splat[AMV_SPLAT_Y_LSB+:AMV_POS_W] <= sat_pos(sum_y_v5);
      wv_splat[AMV_SPLAT_J00_LSB+:AMV_JAC_W] <= sat_jac(sum_xu_v5);
      wv_splat[AMV_SPLAT_J01_LSB+:AMV_JAC_W] <= sat_jac(sum_xv_v5);
      wv_splat[AMV_SPLAT_J10_LSB+:AMV_JAC_W] <= sat_jac(sum_yu_v5);
      wv_splat[AMV_SPLAT_J11_LSB+:AMV_JAC_W] <= sat_jac(sum_yv_v5);
      wv_splat[AMV_SPLAT_RGB_LSB+:AMV_PIXEL_W] <= rgb_v5;
      wv_splat[AMV_SPLAT_VIEW_LSB+:AMV_VIEW_ID_W] <= view_v5;
      wv_splat[AMV_SPLAT_SOURCE_BIT] <= source_v5;
    end
  end

endmodule
