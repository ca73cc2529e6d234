// Scaler vertical pass and luma thumbnail
module amv_scaler_vpass (
    clk,
    rst_n,
    cfg_view_h,
    cfg_small,
    cfg_step_x,
    cfg_step_y,
    cfg_grid_cols,
    cfg_grid_rows,
    cfg_recip_x,
    cfg_recip_y,
    frame_start,
    rows_left,
    rows_right,
    gate_free,
    gate_limit_left,
    gate_limit_right,
    out_idle,
    ring_rd_en,
    ring_rd_addr,
    ring_rd_left,
    ring_rd_right,
    sc_pix_valid,
    sc_pix_ready,
    sc_pix_data,
    sc_thumb_valid,
    sc_thumb_ready,
    sc_thumb_data,
    sc_done
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"

  localparam integer STEP_W = 16;
  localparam integer ACC_W = STEP_W + AMV_ANA_Y_W + 1;
  localparam integer POS_W = AMV_VIEW_Y_W + 12;
  localparam integer FRAC_W = 8;
  localparam integer ROW_COUNT_W = AMV_VIEW_Y_W + 1;
  localparam integer H_W = AMV_CHANNEL_W + 4;
  localparam integer RING_W = 3 * H_W;
  localparam integer DIFF_W = H_W + 1;
  localparam integer PROD_W = DIFF_W + 5;
  localparam integer SUM_W = H_W + 10;
  localparam integer LUMA_SUM_W = AMV_LUMA_W + 8;

  // Grid steps in cells per analysis pixel, u4.16, and their running sums
  localparam integer KSTEP_W = 20;
  localparam integer KACC_W = 30;
  localparam integer PART_W = STEP_W + 8;
  localparam integer KPROD_W = 2 * STEP_W;

  localparam integer PIX_REC_W = AMV_APIX_W + 1;
  localparam integer PIX_LAST_BIT = AMV_APIX_W;
  localparam integer THUMB_W = AMV_LUMA_W + AMV_GRID_X_W + AMV_GRID_Y_W;
  localparam integer OUT_DEPTH = 16;
  localparam integer OUT_ADDR_W = 4;
  localparam integer CREDIT_W = OUT_ADDR_W + 2;

  // Rows a line may run ahead of the oldest row still read
  localparam [ROW_COUNT_W-1:0] GATE_MARGIN = 2;

  localparam [AMV_ANA_X_W-1:0] LAST_COL_SMALL = 9'd255;
  localparam [AMV_ANA_X_W-1:0] LAST_COL_LARGE = 9'd511;
  localparam [AMV_ANA_Y_W-1:0] LAST_LINE_SMALL = 9'd143;
  localparam [AMV_ANA_Y_W-1:0] LAST_LINE_LARGE = 9'd287;

  input wire clk;
  input wire rst_n;
  input wire [AMV_VIEW_Y_W-1:0] cfg_view_h;
  input wire cfg_small;
  input wire [STEP_W-1:0] cfg_step_x;
  input wire [STEP_W-1:0] cfg_step_y;
  input wire [AMV_GRID_X_W-1:0] cfg_grid_cols;
  input wire [AMV_GRID_Y_W-1:0] cfg_grid_rows;
  input wire [STEP_W-1:0] cfg_recip_x;
  input wire [STEP_W-1:0] cfg_recip_y;

  // Input side
  input wire frame_start;
  input wire [ROW_COUNT_W-1:0] rows_left;
  input wire [ROW_COUNT_W-1:0] rows_right;
  output wire [1:0] gate_free;
  output reg [ROW_COUNT_W-1:0] gate_limit_left;
  output reg [ROW_COUNT_W-1:0] gate_limit_right;
  output wire out_idle;

  // Ring read port, three slots per view
  output wire [1:0] ring_rd_en;
  output wire [AMV_ANA_X_W-1:0] ring_rd_addr;
  input wire [3*RING_W-1:0] ring_rd_left;
  input wire [3*RING_W-1:0] ring_rd_right;

  // Analysis stream and thumbnail
  output wire sc_pix_valid;
  input wire sc_pix_ready;
  output wire [AMV_APIX_W-1:0] sc_pix_data;
  output wire sc_thumb_valid;
  input wire sc_thumb_ready;
  output wire [THUMB_W-1:0] sc_thumb_data;
  output reg sc_done;

  // Configuration copies and grid steps
  reg [AMV_VIEW_Y_W-1:0] h_last;
  reg [POS_W-1:0] y_limit;
  reg [PART_W-1:0] kx_part_lo;
  reg [PART_W-1:0] kx_part_hi;
  reg [PART_W-1:0] ky_part_lo;
  reg [PART_W-1:0] ky_part_hi;
  reg [KSTEP_W-1:0] kx;
  reg [KSTEP_W-1:0] ky;

  // Line pair calculation
  reg calc_more;
  reg [AMV_ANA_Y_W-1:0] calc_line;
  reg [ACC_W-1:0] calc_acc;
  reg [KACC_W-1:0] calc_vertex_acc;
  reg [AMV_GRID_Y_W-1:0] calc_vertex_row;
  reg c1_valid;
  reg signed [ACC_W:0] c1_pos;
  reg c1_first;
  reg c1_last;
  reg c1_hit;
  reg [AMV_GRID_Y_W-1:0] c1_vertex_row;
  reg c2_valid;
  // Bits below 1/256 line are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [POS_W-1:0] c2_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  reg c2_first;
  reg c2_last;
  reg c2_hit;
  reg [AMV_GRID_Y_W-1:0] c2_vertex_row;

  // Next and current line pair
  reg nx_valid;
  reg [AMV_VIEW_Y_W-1:0] nx_row;
  reg [AMV_VIEW_Y_W-1:0] nx_row_below;
  reg [FRAC_W-1:0] nx_frac;
  reg [1:0] nx_slot;
  reg [1:0] nx_slot_below;
  reg nx_first;
  reg nx_last;
  reg nx_hit;
  reg [AMV_GRID_Y_W-1:0] nx_vertex_row;
  reg cur_valid;
  reg [AMV_VIEW_Y_W-1:0] cur_row;
  reg [AMV_VIEW_Y_W-1:0] cur_row_below;
  reg [FRAC_W-1:0] cur_frac;
  reg [1:0] cur_slot;
  reg [1:0] cur_slot_below;
  reg cur_first;
  reg cur_last;
  reg cur_hit;
  reg [AMV_GRID_Y_W-1:0] cur_vertex_row;

  // Line walk
  reg reading;
  reg frame_open;
  reg frame_tail;
  reg line_view;
  reg [AMV_ANA_X_W-1:0] line_col;
  reg [KACC_W-1:0] col_acc;
  reg [AMV_GRID_X_W-1:0] vertex_col;
  reg [CREDIT_W-1:0] pix_flight;
  reg [CREDIT_W-1:0] thumb_flight;

  // Vertical datapath
  reg v1_valid;
  reg v1_view;
  reg [1:0] v1_slot;
  reg [1:0] v1_slot_below;
  reg [FRAC_W-1:0] v1_frac;
  reg [2:0] v1_flags;
  reg v1_last;
  reg v1_thumb;
  reg [AMV_GRID_X_W-1:0] v1_vertex_col;
  reg [AMV_GRID_Y_W-1:0] v1_vertex_row;
  reg v2_valid;
  reg [RING_W-1:0] v2_base;
  reg signed [DIFF_W-1:0] v2_diff[0:2];
  reg [FRAC_W-1:0] v2_frac;
  reg [2:0] v2_flags;
  reg v2_last;
  reg v2_thumb;
  reg [AMV_GRID_X_W+AMV_GRID_Y_W-1:0] v2_vertex;
  reg v3_valid;
  reg [RING_W-1:0] v3_base;
  reg signed [PROD_W-1:0] v3_prod_lo[0:2];
  reg signed [PROD_W-1:0] v3_prod_hi[0:2];
  reg [2:0] v3_flags;
  reg v3_last;
  reg v3_thumb;
  reg [AMV_GRID_X_W+AMV_GRID_Y_W-1:0] v3_vertex;
  reg v4_valid;
  reg [SUM_W-1:0] v4_sum[0:2];
  reg [2:0] v4_flags;
  reg v4_last;
  reg v4_thumb;
  reg [AMV_GRID_X_W+AMV_GRID_Y_W-1:0] v4_vertex;
  reg v5_valid;
  reg [AMV_LUMA_W-1:0] v5_rgb[0:2];
  reg [2:0] v5_flags;
  reg v5_last;
  reg v5_thumb;
  reg [AMV_GRID_X_W+AMV_GRID_Y_W-1:0] v5_vertex;
  reg v6_valid;
  reg [3*AMV_LUMA_W-1:0] v6_rgb;
  reg [AMV_LUMA_W-1:0] v6_luma;
  reg [2:0] v6_flags;
  reg v6_last;
  reg v6_thumb;
  reg [AMV_GRID_X_W+AMV_GRID_Y_W-1:0] v6_vertex;

  wire [AMV_ANA_X_W-1:0] last_col;
  wire [AMV_ANA_Y_W-1:0] last_line;
  // Rounded off to 16 fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KPROD_W-1:0] kx_sum;
  wire [KPROD_W-1:0] ky_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire calc_go;
  wire calc_hit;
  wire [AMV_VIEW_Y_W-1:0] c2_row;
  wire c2_bottom;
  wire [1:0] c2_slot;
  wire [ROW_COUNT_W-1:0] rows_view;
  wire rows_in;
  wire line_end;
  wire pair_end;
  wire thumb_line;
  wire thumb_hit;
  wire pix_room;
  wire thumb_room;
  wire issue;
  wire load_pair;
  wire left_done;
  wire [AMV_VIEW_Y_W-1:0] need_left;
  wire [AMV_VIEW_Y_W-1:0] need_right;
  wire need_left_known;
  wire need_right_known;
  wire [3*RING_W-1:0] v1_rows;
  wire [RING_W-1:0] v1_above;
  wire [RING_W-1:0] v1_below;
  wire pix_push;
  wire thumb_push;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire pix_in_ready;
  wire thumb_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_ADDR_W:0] pix_level;
  wire [OUT_ADDR_W:0] thumb_level;
  wire [PIX_REC_W-1:0] pix_out;

  integer ch;

  assign last_col  = cfg_small ? LAST_COL_SMALL : LAST_COL_LARGE;
  assign last_line = cfg_small ? LAST_LINE_SMALL : LAST_LINE_LARGE;

  // Register the configuration
  always @(posedge clk) begin
    h_last  <= cfg_view_h - 1'b1;
    y_limit <= {h_last, 12'd0};
  end

  // Multiply out the grid steps in two stages
  assign kx_sum = {8'd0, kx_part_lo} + {kx_part_hi, 8'd0} + 2048;
  assign ky_sum = {8'd0, ky_part_lo} + {ky_part_hi, 8'd0} + 2048;

  always @(posedge clk) begin
    kx_part_lo <= cfg_step_x * cfg_recip_x[7:0];
    kx_part_hi <= cfg_step_x * cfg_recip_x[15:8];
    ky_part_lo <= cfg_step_y * cfg_recip_y[7:0];
    ky_part_hi <= cfg_step_y * cfg_recip_y[15:8];
    kx <= kx_sum[KPROD_W-1:12];
    ky <= ky_sum[KPROD_W-1:12];
  end

  // Work out one line pair at a time, ahead of its use
  assign calc_go = calc_more & ~c1_valid & ~c2_valid & ~nx_valid & ~frame_start;
  assign calc_hit = (calc_vertex_row < cfg_grid_rows) & below_sum(
      {1'b0, calc_vertex_row}, calc_vertex_acc
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_more <= 1'b0;
      calc_line <= {AMV_ANA_Y_W{1'b0}};
      calc_acc <= {ACC_W{1'b0}};
      calc_vertex_acc <= {KACC_W{1'b0}};
      calc_vertex_row <= {AMV_GRID_Y_W{1'b0}};
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
    end else if (frame_start) begin
      calc_more <= 1'b1;
      calc_line <= {AMV_ANA_Y_W{1'b0}};
      calc_acc <= {{(ACC_W - STEP_W) {1'b0}}, cfg_step_y};
      calc_vertex_acc <= {{(KACC_W - KSTEP_W) {1'b0}}, ky};
      calc_vertex_row <= {AMV_GRID_Y_W{1'b0}};
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
    end else begin
      c1_valid <= calc_go;
      c2_valid <= c1_valid;
      if (calc_go) begin
        calc_more <= (calc_line != last_line);
        calc_line <= calc_line + 1'b1;
        calc_acc <= calc_acc + {{(ACC_W - STEP_W - 1) {1'b0}}, cfg_step_y, 1'b0};
        calc_vertex_acc <= calc_vertex_acc + {{(KACC_W - KSTEP_W) {1'b0}}, ky};
        calc_vertex_row <= calc_vertex_row + {{(AMV_GRID_Y_W - 1) {1'b0}}, calc_hit};
      end
    end
  end

  always @(posedge clk) begin
    c1_pos <= $signed({2'b00, calc_acc[ACC_W-1:1]}) - 2048;
    c1_first <= (calc_line == {AMV_ANA_Y_W{1'b0}});
    c1_last <= (calc_line == last_line);
    c1_hit <= calc_hit;
    c1_vertex_row <= calc_vertex_row;
    if (c1_pos[ACC_W]) begin
      c2_pos <= {POS_W{1'b0}};
    end else if (c1_pos > $signed({4'b0000, y_limit})) begin
      c2_pos <= y_limit;
    end else begin
      c2_pos <= c1_pos[POS_W-1:0];
    end
    c2_first <= c1_first;
    c2_last <= c1_last;
    c2_hit <= c1_hit;
    c2_vertex_row <= c1_vertex_row;
  end

  assign c2_row = c2_pos[POS_W-1:12];
  assign c2_bottom = (c2_row == h_last);
  assign c2_slot = mod3(c2_row);

  always @(posedge clk) begin
    if (c2_valid) begin
      nx_row <= c2_row;
      nx_row_below <= c2_bottom ? c2_row : c2_row + 1'b1;
      nx_frac <= c2_pos[11:4];
      nx_slot <= c2_slot;
      nx_slot_below <= c2_bottom ? c2_slot : ((c2_slot == 2'd2) ? 2'd0 : c2_slot + 1'b1);
      nx_first <= c2_first;
      nx_last <= c2_last;
      nx_hit <= c2_hit;
      nx_vertex_row <= c2_vertex_row;
    end
    if (load_pair) begin
      cur_row <= nx_row;
      cur_row_below <= nx_row_below;
      cur_frac <= nx_frac;
      cur_slot <= nx_slot;
      cur_slot_below <= nx_slot_below;
      cur_first <= nx_first;
      cur_last <= nx_last;
      cur_hit <= nx_hit;
      cur_vertex_row <= nx_vertex_row;
    end
  end

  // Issue a ring read per pixel once both rows are in and both outputs have room
  assign rows_view = line_view ? rows_right : rows_left;
  assign rows_in = (rows_view > {1'b0, cur_row_below});
  assign line_end = (line_col == last_col);
  assign pair_end = line_end & line_view;
  assign thumb_line = cur_hit & ~line_view;
  assign pix_room = ({1'b0, pix_level} + pix_flight) < OUT_DEPTH[CREDIT_W-1:0];
  assign thumb_room = ({1'b0, thumb_level} + thumb_flight) < OUT_DEPTH[CREDIT_W-1:0];
  assign issue = cur_valid & rows_in & pix_room & (thumb_room | ~thumb_line);
  assign load_pair = nx_valid & (~cur_valid | (issue & pair_end));
  assign thumb_hit = thumb_line & (vertex_col < cfg_grid_cols) & below_sum(vertex_col, col_acc);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading <= 1'b0;
      nx_valid <= 1'b0;
      cur_valid <= 1'b0;
      line_view <= 1'b0;
      line_col <= {AMV_ANA_X_W{1'b0}};
      col_acc <= {KACC_W{1'b0}};
      vertex_col <= {AMV_GRID_X_W{1'b0}};
    end else if (frame_start) begin
      reading <= 1'b1;
      nx_valid <= 1'b0;
      cur_valid <= 1'b0;
      line_view <= 1'b0;
      line_col <= {AMV_ANA_X_W{1'b0}};
      col_acc <= {{(KACC_W - KSTEP_W) {1'b0}}, kx};
      vertex_col <= {AMV_GRID_X_W{1'b0}};
    end else begin
      if (c2_valid) begin
        nx_valid <= 1'b1;
      end else if (load_pair) begin
        nx_valid <= 1'b0;
      end
      if (load_pair) begin
        cur_valid <= 1'b1;
      end else if (issue & pair_end) begin
        cur_valid <= 1'b0;
      end
      if (issue & pair_end & cur_last) begin
        reading <= 1'b0;
      end
      if (issue) begin
        if (line_end) begin
          line_view <= ~line_view;
          line_col <= {AMV_ANA_X_W{1'b0}};
          col_acc <= {{(KACC_W - KSTEP_W) {1'b0}}, kx};
          vertex_col <= {AMV_GRID_X_W{1'b0}};
        end else begin
          line_col <= line_col + 1'b1;
          col_acc <= col_acc + {{(KACC_W - KSTEP_W) {1'b0}}, kx};
          vertex_col <= vertex_col + {{(AMV_GRID_X_W - 1) {1'b0}}, thumb_hit};
        end
      end
    end
  end

  // Count records on their way to each output buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_flight   <= {CREDIT_W{1'b0}};
      thumb_flight <= {CREDIT_W{1'b0}};
    end else begin
      pix_flight <= pix_flight + {{(CREDIT_W - 1) {1'b0}}, issue} -
          {{(CREDIT_W - 1) {1'b0}}, pix_push};
      thumb_flight <= thumb_flight + {{(CREDIT_W - 1) {1'b0}}, issue & thumb_hit} -
          {{(CREDIT_W - 1) {1'b0}}, thumb_push};
    end
  end

  // Protect the oldest ring row that a pending line of each view still reads
  assign left_done = cur_valid & line_view & cur_last;
  assign need_left = (cur_valid & ~line_view) ? cur_row : nx_row;
  assign need_left_known = (cur_valid & ~line_view) | nx_valid;
  assign need_right = cur_valid ? cur_row : nx_row;
  assign need_right_known = cur_valid | nx_valid;
  assign gate_free = {~reading, ~reading | left_done};
  assign out_idle = ~frame_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_limit_left  <= GATE_MARGIN;
      gate_limit_right <= GATE_MARGIN;
    end else if (frame_start) begin
      gate_limit_left  <= GATE_MARGIN;
      gate_limit_right <= GATE_MARGIN;
    end else begin
      if (need_left_known) begin
        gate_limit_left <= {1'b0, need_left} + GATE_MARGIN;
      end
      if (need_right_known) begin
        gate_limit_right <= {1'b0, need_right} + GATE_MARGIN;
      end
    end
  end

  // Read both rows of every slot of the line's view
  assign ring_rd_en   = {issue & line_view, issue & ~line_view};
  assign ring_rd_addr = line_col;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_valid <= 1'b0;
      v2_valid <= 1'b0;
      v3_valid <= 1'b0;
      v4_valid <= 1'b0;
      v5_valid <= 1'b0;
      v6_valid <= 1'b0;
    end else begin
      v1_valid <= issue;
      v2_valid <= v1_valid;
      v3_valid <= v2_valid;
      v4_valid <= v3_valid;
      v5_valid <= v4_valid;
      v6_valid <= v5_valid;
    end
  end

  // Pick the two rows, then difference, partial products, sum, clamp and luma
  assign v1_rows  = v1_view ? ring_rd_right : ring_rd_left;
  assign v1_above = slot_word(v1_rows, v1_slot);
  assign v1_below = slot_word(v1_rows, v1_slot_below);

  always @(posedge clk) begin
    v1_view <= line_view;
    v1_slot <= cur_slot;
    v1_slot_below <= cur_slot_below;
    v1_frac <= cur_frac;
    v1_flags <= {line_view, line_end, cur_first & (line_col == {AMV_ANA_X_W{1'b0}})};
    v1_last <= pair_end & cur_last;
    v1_thumb <= thumb_hit;
    v1_vertex_col <= vertex_col;
    v1_vertex_row <= cur_vertex_row;

    v2_base <= v1_above;
    for (ch = 0; ch < 3; ch = ch + 1) begin
      v2_diff[ch] <= $signed({1'b0, v1_below[ch*H_W+:H_W]}) -
          $signed({1'b0, v1_above[ch*H_W+:H_W]});
    end
    v2_frac   <= v1_frac;
    v2_flags  <= v1_flags;
    v2_last   <= v1_last;
    v2_thumb  <= v1_thumb;
    v2_vertex <= {v1_vertex_row, v1_vertex_col};

    v3_base   <= v2_base;
    for (ch = 0; ch < 3; ch = ch + 1) begin
      v3_prod_lo[ch] <= v2_diff[ch] * $signed({1'b0, v2_frac[3:0]});
      v3_prod_hi[ch] <= v2_diff[ch] * $signed({1'b0, v2_frac[7:4]});
    end
    v3_flags  <= v2_flags;
    v3_last   <= v2_last;
    v3_thumb  <= v2_thumb;
    v3_vertex <= v2_vertex;

    for (ch = 0; ch < 3; ch = ch + 1) begin
      v4_sum[ch] <= vertical_sum(v3_base[ch*H_W+:H_W], v3_prod_lo[ch], v3_prod_hi[ch]);
    end
    v4_flags  <= v3_flags;
    v4_last   <= v3_last;
    v4_thumb  <= v3_thumb;
    v4_vertex <= v3_vertex;

    for (ch = 0; ch < 3; ch = ch + 1) begin
      v5_rgb[ch] <= (v4_sum[ch][SUM_W-1:22] != 2'b00) ? 8'd255 : v4_sum[ch][21:14];
    end
    v5_flags <= v4_flags;
    v5_last <= v4_last;
    v5_thumb <= v4_thumb;
    v5_vertex <= v4_vertex;

    v6_rgb <= {v5_rgb[2], v5_rgb[1], v5_rgb[0]};
    v6_luma <= luma_of(v5_rgb[2], v5_rgb[1], v5_rgb[0]);
    v6_flags <= v5_flags;
    v6_last <= v5_last;
    v6_thumb <= v5_thumb;
    v6_vertex <= v5_vertex;
  end

  // Buffer both outputs; the credits above keep the buffers from filling
  assign pix_push   = v6_valid;
  assign thumb_push = v6_valid & v6_thumb;

  amv_sync_fifo #(
      .WIDTH (PIX_REC_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_pix_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pix_push),
      .in_ready (pix_in_ready),
      .in_data  ({v6_last, v6_flags, v6_luma, v6_rgb}),
      .out_valid(sc_pix_valid),
      .out_ready(sc_pix_ready),
      .out_data (pix_out),
      .level    (pix_level)
  );

  amv_sync_fifo #(
      .WIDTH (THUMB_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_thumb_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (thumb_push),
      .in_ready (thumb_in_ready),
      .in_data  ({v6_vertex, v6_luma}),
      .out_valid(sc_thumb_valid),
      .out_ready(sc_thumb_ready),
      .out_data (sc_thumb_data),
      .level    (thumb_level)
  );

  assign sc_pix_data = pix_out[AMV_APIX_W-1:0];

  // Pulse done once the frame's last pixel and its last thumbnail record are taken.
  // The next frame waits for the pulse, so that the scene cut never counts one of
  // its samples in this frame.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
      frame_tail <= 1'b0;
      sc_done <= 1'b0;
    end else begin
      sc_done <= 1'b0;
      if (frame_start) begin
        frame_open <= 1'b1;
      end
      if (sc_pix_valid & sc_pix_ready & pix_out[PIX_LAST_BIT]) begin
        frame_tail <= 1'b1;
      end else if (frame_tail & (thumb_level == {(OUT_ADDR_W + 1) {1'b0}})) begin
        frame_tail <= 1'b0;
        frame_open <= 1'b0;
        sc_done <= 1'b1;
      end
    end
  end

  function [RING_W-1:0] slot_word;
    input [3*RING_W-1:0] rows;
    input [1:0] slot;
    begin
      case (slot)
        2'd0: slot_word = rows[0+:RING_W];
        2'd1: slot_word = rows[RING_W+:RING_W];
        default: slot_word = rows[2*RING_W+:RING_W];
      endcase
    end
  endfunction

  // Row number modulo 3 from its base-4 digit sum
  function [1:0] mod3;
    input [AMV_VIEW_Y_W-1:0] value;
    reg [4:0] digits;
    reg [2:0] folded;
    begin
      digits = {3'd0, value[1:0]} + {3'd0, value[3:2]} + {3'd0, value[5:4]} +
          {3'd0, value[7:6]} + {3'd0, value[9:8]} + {4'd0, value[10]};
      folded = {1'b0, digits[1:0]} + digits[4:2];
      case (folded)
        3'd0, 3'd3, 3'd6: mod3 = 2'd0;
        3'd1, 3'd4, 3'd7: mod3 = 2'd1;
        default: mod3 = 2'd2;
      endcase
    end
  endfunction

  // Whether index * 65536 lies below a running sum
  function below_sum;
    input [AMV_GRID_X_W-1:0] index;
    input [KACC_W-1:0] sum;
    begin
      below_sum = (sum[KACC_W-1:16] > {{(KACC_W - 16 - AMV_GRID_X_W) {1'b0}}, index}) |
          ((sum[KACC_W-1:16] == {{(KACC_W - 16 - AMV_GRID_X_W) {1'b0}}, index}) &
           (sum[15:0] != 16'd0));
    end
  endfunction

  // Above row * 256 + difference * fraction, plus the rounding half of 2^14
  function [SUM_W-1:0] vertical_sum;
    input [H_W-1:0] base;
    input [PROD_W-1:0] prod_lo;
    input [PROD_W-1:0] prod_hi;
    begin
      vertical_sum = {2'b00, base, 8'd0} + {{(SUM_W - PROD_W) {prod_lo[PROD_W-1]}}, prod_lo} +
          {prod_hi, 4'd0} + {{(SUM_W - 14) {1'b0}}, 14'd8192};
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function [AMV_LUMA_W-1:0] luma_of;
    input [AMV_LUMA_W-1:0] red;
    input [AMV_LUMA_W-1:0] green;
    input [AMV_LUMA_W-1:0] blue;
    reg [LUMA_SUM_W-1:0] sum;
    begin
      sum = red * 8'd77 + green * 8'd150 + blue * 8'd29 + 16'd128;
      luma_of = sum[LUMA_SUM_W-1:8];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
