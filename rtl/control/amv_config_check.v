// Frame configuration check
module amv_config_check (
    clk,
    rst_n,
    set,
    code
);

  `include "amv_regs.vh"
  `include "amv_sizes.vh"

  parameter integer INLINE = 0;

  localparam integer SCALE_W = AMV_PANEL_STEP_Y_W;
  localparam integer SCALE_FRAC = 12;
  localparam integer PRODUCT_W = SCALE_W + AMV_OUT_DELAY_FIELD_W;
  localparam [PRODUCT_W-1:0] DELAY_ROWS_MIN = 22'd20 << SCALE_FRAC;
  localparam [PRODUCT_W-1:0] DELAY_ROWS_MAX = 22'd32 << SCALE_FRAC;
  localparam [AMV_OUT_DELAY_FIELD_W-1:0] MARGIN_MAX = 6'd32;
  localparam [AMV_IN_SIZE_W_W-1:0] VIEW_W_MIN = 11'd64;
  localparam [AMV_IN_SIZE_W_W-1:0] VIEW_W_MAX = AMV_VIEW_W_MAX[AMV_IN_SIZE_W_W-1:0];
  localparam [AMV_IN_SIZE_H_W-1:0] VIEW_H_MIN = 11'd32;
  localparam [AMV_IN_SIZE_H_W-1:0] VIEW_H_MAX = AMV_VIEW_H_MAX[AMV_IN_SIZE_H_W-1:0];
  localparam [AMV_GRID_SIZE_COLS_W-1:0] GRID_COLS_MIN = 8'd2;
  localparam [AMV_GRID_SIZE_COLS_W-1:0] GRID_COLS_MAX = AMV_GRID_W_MAX[AMV_GRID_SIZE_COLS_W-1:0];
  localparam [AMV_GRID_SIZE_ROWS_W-1:0] GRID_ROWS_MIN = 7'd2;
  localparam [AMV_GRID_SIZE_ROWS_W-1:0] GRID_ROWS_MAX = AMV_GRID_H_MAX[AMV_GRID_SIZE_ROWS_W-1:0];
  localparam [AMV_PANEL_SIZE_W_W-1:0] PANEL_W_MAX = AMV_PANEL_W_MAX[AMV_PANEL_SIZE_W_W-1:0];
  localparam [AMV_PANEL_SIZE_H_W-1:0] PANEL_H_MAX = AMV_PANEL_H_MAX[AMV_PANEL_SIZE_H_W-1:0];
  localparam [AMV_VIEW_CFG_COUNT_W-1:0] VIEW_COUNT_MAX = AMV_VIEWS_MAX[AMV_VIEW_CFG_COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  // Only the fields checked here are read from the set
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMV_SET_W-1:0] set;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [AMV_CFG_CODE_W-1:0] code;

  // Views of A that are coprime to N, one bit per value of A
  function [15:0] coprime_mask;
    input [3:0] views;
    begin
      case (views)
        4'd1: coprime_mask = 16'hFFFF;
        4'd2, 4'd4, 4'd8: coprime_mask = 16'hAAAA;
        4'd3, 4'd9: coprime_mask = 16'h6DB6;
        4'd5: coprime_mask = 16'h7BDE;
        4'd6: coprime_mask = 16'h28A2;
        4'd7: coprime_mask = 16'hBF7E;
        default: coprime_mask = 16'h0000;
      endcase
    end
  endfunction


  // Fields

  wire [AMV_IN_SIZE_W_W-1:0] view_w = set[32*AMV_WORD_IN_SIZE+AMV_IN_SIZE_W_LSB+:AMV_IN_SIZE_W_W];
  wire [AMV_IN_SIZE_H_W-1:0] view_h = set[32*AMV_WORD_IN_SIZE+AMV_IN_SIZE_H_LSB+:AMV_IN_SIZE_H_W];
  wire [AMV_GRID_SIZE_COLS_W-1:0] grid_cols = set[32*AMV_WORD_GRID_SIZE+AMV_GRID_SIZE_COLS_LSB+:AMV_GRID_SIZE_COLS_W];
  wire [AMV_GRID_SIZE_ROWS_W-1:0] grid_rows = set[32*AMV_WORD_GRID_SIZE+AMV_GRID_SIZE_ROWS_LSB+:AMV_GRID_SIZE_ROWS_W];
  wire [AMV_VIEW_CFG_COUNT_W-1:0] view_count = set[32*AMV_WORD_VIEW_CFG+AMV_VIEW_CFG_COUNT_LSB+:AMV_VIEW_CFG_COUNT_W];
  wire [AMV_PANEL_SIZE_W_W-1:0] panel_w = set[32*AMV_WORD_PANEL_SIZE+AMV_PANEL_SIZE_W_LSB+:AMV_PANEL_SIZE_W_W];
  wire [AMV_PANEL_SIZE_H_W-1:0] panel_h = set[32*AMV_WORD_PANEL_SIZE+AMV_PANEL_SIZE_H_LSB+:AMV_PANEL_SIZE_H_W];
  wire [SCALE_W-1:0] scale_y = set[32*AMV_WORD_PANEL_STEP+AMV_PANEL_STEP_Y_LSB+:SCALE_W];
  wire [AMV_LATTICE_FIELD_W-1:0] lattice_a = set[32*AMV_WORD_LATTICE+AMV_LATTICE_A_LSB+:AMV_LATTICE_FIELD_W];
  wire [AMV_LATTICE_FIELD_W-1:0] lattice_n = set[32*AMV_WORD_LATTICE+AMV_LATTICE_N_LSB+:AMV_LATTICE_FIELD_W];
  wire [AMV_OUT_DELAY_FIELD_W-1:0] delay_lines =
      set[32*AMV_WORD_OUT_DELAY+AMV_OUT_DELAY_LINES_LSB+:AMV_OUT_DELAY_FIELD_W];
  wire [AMV_OUT_DELAY_FIELD_W-1:0] margin_rows =
      set[32*AMV_WORD_OUT_DELAY+AMV_OUT_DELAY_MARGIN_LSB+:AMV_OUT_DELAY_FIELD_W];
  wire [15:0] coprime = coprime_mask(lattice_n);

  // Range checks and the delay product
  reg bad_view_s1;
  reg bad_grid_s1;
  reg bad_lattice_s1;
  reg bad_packing_s1;
  reg bad_margin_s1;
  reg bad_panel_s1;
  reg bad_count_s1;
  reg [PRODUCT_W-1:0] delay_rows_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_view_s1 <= 1'b0;
      bad_grid_s1 <= 1'b0;
      bad_lattice_s1 <= 1'b0;
      bad_packing_s1 <= 1'b0;
      bad_margin_s1 <= 1'b0;
      bad_panel_s1 <= 1'b0;
      bad_count_s1 <= 1'b0;
      delay_rows_s1 <= {PRODUCT_W{1'b0}};
    end else begin
      bad_view_s1 <= (view_w > VIEW_W_MAX) | (view_w < VIEW_W_MIN) |
                     (view_h > VIEW_H_MAX) | (view_h < VIEW_H_MIN);
      bad_grid_s1 <= (grid_cols > GRID_COLS_MAX) | (grid_cols < GRID_COLS_MIN) |
                     (grid_rows > GRID_ROWS_MAX) | (grid_rows < GRID_ROWS_MIN);
      bad_lattice_s1 <= ~coprime[lattice_a];
      bad_packing_s1 <= (INLINE != 0) & set[32*AMV_WORD_IN_FORMAT+AMV_FMT_TOP_BOTTOM_BIT];
      bad_margin_s1 <= (margin_rows > MARGIN_MAX);
      bad_panel_s1 <= (panel_w > PANEL_W_MAX) | (panel_h > PANEL_H_MAX);
      bad_count_s1 <= (view_count == 4'd0) | (view_count > VIEW_COUNT_MAX);
      delay_rows_s1 <= delay_lines * scale_y;
    end
  end

  // Lowest code first
  wire bad_delay_s1 = (INLINE != 0) &
                      ((delay_rows_s1 < DELAY_ROWS_MIN) | (delay_rows_s1 > DELAY_ROWS_MAX));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code <= AMV_CFG_OK;
    end else if (bad_view_s1) begin
      code <= AMV_CFG_VIEW_SIZE;
    end else if (bad_grid_s1) begin
      code <= AMV_CFG_GRID_SIZE;
    end else if (bad_lattice_s1) begin
      code <= AMV_CFG_LATTICE;
    end else if (bad_packing_s1) begin
      code <= AMV_CFG_PACKING;
    end else if (bad_delay_s1 || bad_margin_s1) begin
      code <= AMV_CFG_DELAY;
    end else if (bad_panel_s1) begin
      code <= AMV_CFG_PANEL_SIZE;
    end else if (bad_count_s1) begin
      code <= AMV_CFG_VIEW_COUNT;
    end else begin
      code <= AMV_CFG_OK;
    end
  end

endmodule
