// Frame configuration check
module amv_config_check (
    clk,
    rst_n,
    set,
    code
);

  `include "amv_regs.vh"
  `include "amv_sizes.vh"
  `include "amv_antialias.vh"

  parameter integer INLINE = 0;

  localparam integer SCALE_W = AMV_PANEL_STEP_Y_W;
  localparam integer SCALE_FRAC = 12;
  localparam integer PRODUCT_W = SCALE_W + AMV_OUT_DELAY_FIELD_W;
  localparam integer FIELD_W = AMV_LATTICE_FIELD_W;
  localparam integer PRODUCT_STEP_W = 2 * FIELD_W;
  localparam [PRODUCT_W-1:0] DELAY_ROWS_MIN = 22'd20 << SCALE_FRAC;
  localparam [PRODUCT_W-1:0] DELAY_ROWS_MAX = 22'd32 << SCALE_FRAC;
  localparam [AMV_OUT_DELAY_FIELD_W-1:0] MARGIN_MAX = 6'd23;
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
  localparam integer STEPS = 9;
  localparam integer WINDOW_ROWS = 48;
  localparam integer BUFFER_LINES = AMV_LINE_BUFFER_PIXELS / (2 * AMV_VIEW_W_MAX);
  localparam integer BOTTOM_W = SCALE_W + AMV_IN_SIZE_H_W;
  localparam integer ROW_W = BOTTOM_W - SCALE_FRAC + 1;
  localparam [AMV_OUT_DELAY_FIELD_W-1:0] DELAY_BEHIND = BUFFER_LINES[AMV_OUT_DELAY_FIELD_W-1:0] + 1'b1;
  localparam [PRODUCT_W-1:0] WINDOW_LIMIT = WINDOW_ROWS[PRODUCT_W-1:0] << SCALE_FRAC;
  localparam integer ROW_ONE_W = SCALE_FRAC + 1;
  localparam integer RULE_W = PRODUCT_W + 1;
  localparam integer HELD_W = AMV_OUT_DELAY_FIELD_W + SCALE_FRAC + 2;
  localparam [RULE_W-1:0] THROTTLE_ROWS = WINDOW_ROWS[RULE_W-1:0] << SCALE_FRAC;
  localparam [HELD_W-1:0] HELD_ROWS = (WINDOW_ROWS[HELD_W-1:0] - 1'b1) << SCALE_FRAC;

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

  // Residue of a 4-bit value modulo N by four compare-subtract steps
  function [FIELD_W-1:0] residue;
    input [FIELD_W-1:0] value;
    input [FIELD_W-1:0] views;
    reg [FIELD_W+3:0] rest;
    reg [FIELD_W+3:0] part;
    integer shift;
    begin
      rest = {4'd0, value};
      for (shift = 3; shift >= 0; shift = shift - 1) begin
        part = {4'd0, views} << shift;
        if (rest >= part) begin
          rest = rest - part;
        end
      end
      residue = rest[FIELD_W-1:0];
    end
  endfunction

  // True when a value below 9 N is a multiple of N
  function multiple_of;
    input [PRODUCT_STEP_W-1:0] value;
    input [FIELD_W-1:0] views;
    integer factor;
    begin
      multiple_of = 1'b0;
      for (factor = 0; factor < STEPS; factor = factor + 1) begin
        if (value == {4'd0, factor[3:0]} * {4'd0, views}) begin
          multiple_of = 1'b1;
        end
      end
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
  wire [AMV_PANEL_STEP_X_W-1:0] scale_x = set[32*AMV_WORD_PANEL_STEP+AMV_PANEL_STEP_X_LSB+:AMV_PANEL_STEP_X_W];
  wire [SCALE_W-1:0] scale_y = set[32*AMV_WORD_PANEL_STEP+AMV_PANEL_STEP_Y_LSB+:SCALE_W];
  wire [FIELD_W-1:0] lattice_a = set[32*AMV_WORD_LATTICE+AMV_LATTICE_A_LSB+:FIELD_W];
  wire [FIELD_W-1:0] lattice_b = set[32*AMV_WORD_LATTICE+AMV_LATTICE_B_LSB+:FIELD_W];
  wire [FIELD_W-1:0] lattice_n = set[32*AMV_WORD_LATTICE+AMV_LATTICE_N_LSB+:FIELD_W];
  wire [AMV_SIGMA2_DISP_W-1:0] sigma2_disp = set[32*AMV_WORD_SIGMA2_DISP+:AMV_SIGMA2_DISP_W];
  wire [AMV_OUT_DELAY_FIELD_W-1:0] delay_lines =
      set[32*AMV_WORD_OUT_DELAY+AMV_OUT_DELAY_LINES_LSB+:AMV_OUT_DELAY_FIELD_W];
  wire [AMV_OUT_DELAY_FIELD_W-1:0] margin_rows =
      set[32*AMV_WORD_OUT_DELAY+AMV_OUT_DELAY_MARGIN_LSB+:AMV_OUT_DELAY_FIELD_W];
  wire [15:0] coprime = coprime_mask(lattice_n);

  // Step plus twice the margin, against the rows between a held source row and its first reader
  wire [HELD_W-1:0] held_reach = {{(HELD_W - SCALE_W) {1'b0}}, scale_y} +
      {1'b0, margin_rows, 1'b0, {SCALE_FRAC{1'b0}}};

  // Largest power of two up to one row that divides the vertical step
  reg [ROW_ONE_W-1:0] step_grain;
  integer bit_index;

  always @(*) begin
    step_grain = {1'b1, {SCALE_FRAC{1'b0}}};
    for (bit_index = SCALE_FRAC - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (scale_y[bit_index]) begin
        step_grain = {{SCALE_FRAC{1'b0}}, 1'b1} << bit_index;
      end
    end
  end

  // Range checks, the delay product and the lattice residues
  reg bad_view_s1;
  reg bad_grid_s1;
  reg bad_lattice_s1;
  reg bad_packing_s1;
  reg bad_margin_s1;
  reg bad_panel_s1;
  reg bad_count_s1;
  reg bad_step_s1;
  reg held_short_s1;
  reg [ROW_ONE_W-1:0] step_grain_s1;
  reg [PRODUCT_W-1:0] delay_rows_s1;
  reg [FIELD_W-1:0] views_s1;
  reg [FIELD_W-1:0] residue_a_s1;
  reg [FIELD_W-1:0] residue_b_s1;
  reg [AMV_SIGMA2_DISP_W-1:0] sigma2_disp_s1;
  reg [SCALE_W-1:0] scale_y_s1;
  reg [AMV_IN_SIZE_H_W-1:0] view_h_s1;
  reg [AMV_PANEL_SIZE_H_W-1:0] panel_h_s1;
  reg [AMV_OUT_DELAY_FIELD_W-1:0] delay_lines_s1;
  reg [AMV_OUT_DELAY_FIELD_W-1:0] margin_rows_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_view_s1 <= 1'b0;
      bad_grid_s1 <= 1'b0;
      bad_lattice_s1 <= 1'b0;
      bad_packing_s1 <= 1'b0;
      bad_margin_s1 <= 1'b0;
      bad_panel_s1 <= 1'b0;
      bad_count_s1 <= 1'b0;
      bad_step_s1 <= 1'b0;
      held_short_s1 <= 1'b0;
      step_grain_s1 <= {ROW_ONE_W{1'b0}};
      delay_rows_s1 <= {PRODUCT_W{1'b0}};
      views_s1 <= {FIELD_W{1'b0}};
      residue_a_s1 <= {FIELD_W{1'b0}};
      residue_b_s1 <= {FIELD_W{1'b0}};
      sigma2_disp_s1 <= {AMV_SIGMA2_DISP_W{1'b0}};
      scale_y_s1 <= {SCALE_W{1'b0}};
      view_h_s1 <= {AMV_IN_SIZE_H_W{1'b0}};
      panel_h_s1 <= {AMV_PANEL_SIZE_H_W{1'b0}};
      delay_lines_s1 <= {AMV_OUT_DELAY_FIELD_W{1'b0}};
      margin_rows_s1 <= {AMV_OUT_DELAY_FIELD_W{1'b0}};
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
      bad_step_s1 <= (scale_x > AMV_STEP_X_MAX) | (scale_y > AMV_STEP_Y_MAX);
      held_short_s1 <= (held_reach > HELD_ROWS);
      step_grain_s1 <= step_grain;
      delay_rows_s1 <= delay_lines * scale_y;
      views_s1 <= lattice_n;
      residue_a_s1 <= residue(lattice_a, lattice_n);
      residue_b_s1 <= residue(lattice_b, lattice_n);
      sigma2_disp_s1 <= sigma2_disp;
      scale_y_s1 <= scale_y;
      view_h_s1 <= view_h;
      panel_h_s1 <= panel_h;
      delay_lines_s1 <= delay_lines;
      margin_rows_s1 <= margin_rows;
    end
  end

  // Column shift of a view's lattice points from one row to the next: the s below N with
  // A s + B a multiple of N, one candidate per lane
  reg [STEPS-1:0] step_match;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < STEPS; lane = lane + 1) begin
      step_match[lane] = (lane[FIELD_W-1:0] < views_s1) & multiple_of(
          {4'd0, residue_a_s1} * {4'd0, lane[FIELD_W-1:0]} + {4'd0, residue_b_s1}, views_s1);
    end
  end

  reg [FIELD_W-1:0] row_step;
  integer pick;

  always @(*) begin
    row_step = {FIELD_W{1'b0}};
    for (pick = STEPS - 1; pick >= 0; pick = pick - 1) begin
      if (step_match[pick]) begin
        row_step = pick[FIELD_W-1:0];
      end
    end
  end

  // Delay range, row step and the flags carried along
  localparam integer FLAGS_W = 8;
  localparam integer FLAG_VIEW = 0;
  localparam integer FLAG_GRID = 1;
  localparam integer FLAG_LATTICE = 2;
  localparam integer FLAG_PACKING = 3;
  localparam integer FLAG_DELAY = 4;
  localparam integer FLAG_PANEL = 5;
  localparam integer FLAG_COUNT = 6;
  localparam integer FLAG_STEP = 7;

  wire bad_delay_s1 = (INLINE != 0) &
                      ((delay_rows_s1 < DELAY_ROWS_MIN) | (delay_rows_s1 > DELAY_ROWS_MAX));
  wire [FLAGS_W-1:0] flags_s1 = {
    bad_step_s1,
    bad_count_s1,
    bad_panel_s1,
    bad_delay_s1 | bad_margin_s1,
    bad_packing_s1,
    bad_lattice_s1,
    bad_grid_s1,
    bad_view_s1
  };

  // Nominal row of the last source row, and the rows of the lines that arrive beyond the buffer
  wire [AMV_IN_SIZE_H_W-1:0] view_last_s1 = view_h_s1 - 1'b1;
  wire [AMV_OUT_DELAY_FIELD_W-1:0] delay_ahead_s1 = delay_lines_s1 - DELAY_BEHIND;
  // The nominal row drops the fraction bits of the product
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BOTTOM_W-1:0] bottom_product = {{AMV_IN_SIZE_H_W{1'b0}}, scale_y_s1} *
      {{SCALE_W{1'b0}}, view_last_s1};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] buffer_product = {{SCALE_W{1'b0}}, delay_ahead_s1} *
      {{AMV_OUT_DELAY_FIELD_W{1'b0}}, scale_y_s1};

  // Both sides of the token rule and of the throttle's first grant, in rows with 12 fraction bits
  wire [AMV_OUT_DELAY_FIELD_W:0] margin_next_s1 = {1'b0, margin_rows_s1} + 1'b1;
  wire [RULE_W-1:0] token_have = {1'b0, delay_rows_s1} + {{(RULE_W - ROW_ONE_W) {1'b0}}, step_grain_s1};
  wire [RULE_W-1:0] token_need = {{(RULE_W - SCALE_W - 1) {1'b0}}, scale_y_s1, 1'b0} +
      {{(RULE_W - AMV_OUT_DELAY_FIELD_W - SCALE_FRAC - 1) {1'b0}}, margin_next_s1, {SCALE_FRAC{1'b0}}};
  wire [RULE_W-1:0] throttle_have = {1'b0, delay_rows_s1} +
      {{(RULE_W - AMV_OUT_DELAY_FIELD_W - SCALE_FRAC) {1'b0}}, margin_rows_s1, {SCALE_FRAC{1'b0}}};
  wire [RULE_W-1:0] throttle_need = {{(RULE_W - SCALE_W) {1'b0}}, scale_y_s1} + THROTTLE_ROWS;

  reg [FLAGS_W-1:0] flags_s2;
  reg [FIELD_W-1:0] views_s2;
  reg [FIELD_W-1:0] row_step_s2;
  reg [AMV_SIGMA2_DISP_W-1:0] sigma2_disp_s2;
  reg [ROW_W-2:0] bottom_row_s2;
  reg [PRODUCT_W-1:0] buffer_reach_s2;
  reg [AMV_PANEL_SIZE_H_W-1:0] panel_h_s2;
  reg [AMV_OUT_DELAY_FIELD_W-1:0] margin_rows_s2;
  reg [RULE_W-1:0] token_have_s2;
  reg [RULE_W-1:0] token_need_s2;
  reg [RULE_W-1:0] throttle_have_s2;
  reg [RULE_W-1:0] throttle_need_s2;
  reg held_short_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_s2 <= {FLAGS_W{1'b0}};
      views_s2 <= {FIELD_W{1'b0}};
      row_step_s2 <= {FIELD_W{1'b0}};
      sigma2_disp_s2 <= {AMV_SIGMA2_DISP_W{1'b0}};
      bottom_row_s2 <= {(ROW_W - 1) {1'b0}};
      buffer_reach_s2 <= {PRODUCT_W{1'b0}};
      panel_h_s2 <= {AMV_PANEL_SIZE_H_W{1'b0}};
      margin_rows_s2 <= {AMV_OUT_DELAY_FIELD_W{1'b0}};
      token_have_s2 <= {RULE_W{1'b0}};
      token_need_s2 <= {RULE_W{1'b0}};
      throttle_have_s2 <= {RULE_W{1'b0}};
      throttle_need_s2 <= {RULE_W{1'b0}};
      held_short_s2 <= 1'b0;
    end else begin
      flags_s2 <= flags_s1;
      views_s2 <= views_s1;
      row_step_s2 <= row_step;
      sigma2_disp_s2 <= sigma2_disp_s1;
      bottom_row_s2 <= bottom_product[BOTTOM_W-1:SCALE_FRAC];
      buffer_reach_s2 <= (delay_lines_s1 > DELAY_BEHIND) ? buffer_product : {PRODUCT_W{1'b0}};
      panel_h_s2 <= panel_h_s1;
      margin_rows_s2 <= margin_rows_s1;
      token_have_s2 <= token_have;
      token_need_s2 <= token_need;
      throttle_have_s2 <= throttle_have;
      throttle_need_s2 <= throttle_need;
      held_short_s2 <= held_short_s1;
    end
  end

  // Rows that the window rules can never reach
  // The last source row must start, which the throttle allows only while its nominal row plus the
  // margin lies below the panel height plus the window, because no row at or past the panel height
  // is ever retired. In the inline build the first row is granted once OUT_DELAY lines have
  // arrived, while the throttle lets the render start only the rows whose nominal row plus the
  // margin lies below the window, and the line buffer holds BUFFER_LINES lines of the widest views
  // behind them, so the row that is DELAY_BEHIND lines before the delay must be one of those.
  wire [ROW_W-1:0] bottom_reach = {1'b0, bottom_row_s2} +
      {{(ROW_W - AMV_OUT_DELAY_FIELD_W) {1'b0}}, margin_rows_s2};
  wire [ROW_W-1:0] bottom_limit = {{(ROW_W - AMV_PANEL_SIZE_H_W) {1'b0}}, panel_h_s2} +
      WINDOW_ROWS[ROW_W-1:0];
  wire [PRODUCT_W-1:0] margin_scaled = {{(PRODUCT_W - AMV_OUT_DELAY_FIELD_W) {1'b0}}, margin_rows_s2} <<
      SCALE_FRAC;
  wire bad_bottom_s2 = (bottom_reach >= bottom_limit);
  wire bad_buffer_s2 = (INLINE != 0) & (buffer_reach_s2 + margin_scaled >= WINDOW_LIMIT);

  // Granted rows that would wait for a render at full rate
  // A granted row waits when its row plus the margin reaches the token row of the source row still
  // being rendered (token rule), or when the throttle holds a source row past its line and fewer
  // rows than a line period's retire lie between that row's start and its first reader.
  wire bad_token_s2 = (INLINE != 0) & (token_have_s2 < token_need_s2);
  wire bad_throttle_s2 = (INLINE != 0) & held_short_s2 & (throttle_have_s2 >= throttle_need_s2);

  // Anti-aliasing limit of the lattice, inline build only
  reg [FLAGS_W-1:0] flags_s3;
  reg bad_antialias_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_s3 <= {FLAGS_W{1'b0}};
      bad_antialias_s3 <= 1'b0;
    end else begin
      flags_s3 <= flags_s2 | ({{(FLAGS_W - 1) {1'b0}},
          bad_bottom_s2 | bad_buffer_s2 | bad_token_s2 | bad_throttle_s2} << FLAG_DELAY);
      bad_antialias_s3 <= (INLINE != 0) & (sigma2_disp_s2 > amv_antialias_limit(
          views_s2, row_step_s2
      ));
    end
  end

  // Lowest code first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code <= AMV_CFG_OK;
    end else if (flags_s3[FLAG_VIEW]) begin
      code <= AMV_CFG_VIEW_SIZE;
    end else if (flags_s3[FLAG_GRID]) begin
      code <= AMV_CFG_GRID_SIZE;
    end else if (flags_s3[FLAG_LATTICE]) begin
      code <= AMV_CFG_LATTICE;
    end else if (flags_s3[FLAG_PACKING]) begin
      code <= AMV_CFG_PACKING;
    end else if (flags_s3[FLAG_DELAY]) begin
      code <= AMV_CFG_DELAY;
    end else if (flags_s3[FLAG_PANEL]) begin
      code <= AMV_CFG_PANEL_SIZE;
    end else if (flags_s3[FLAG_COUNT]) begin
      code <= AMV_CFG_VIEW_COUNT;
    end else if (bad_antialias_s3) begin
      code <= AMV_CFG_ANTIALIAS;
    end else if (flags_s3[FLAG_STEP]) begin
      code <= AMV_CFG_PANEL_STEP;
    end else begin
      code <= AMV_CFG_OK;
    end
  end

endmodule
