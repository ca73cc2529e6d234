// Grid vertex sampler
module amv_grid_sample (
    clk,
    rst_n,
    gs_start,
    gs_small,
    gs_step_x,
    gs_step_y,
    gs_grid_cols,
    gs_grid_rows,
    gs_grid_step_x,
    gs_grid_step_y,
    gs_set,
    gs_view,
    gs_busy,
    gs_done,
    in_valid,
    in_ready,
    in_sum,
    in_edge,
    map_wr_valid,
    map_wr_ready,
    map_wr_set,
    map_wr_view,
    map_wr_vertex,
    map_wr_saliency,
    map_wr_edge
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"

  localparam integer SUM_W = 27;
  localparam integer EDGE_W = 13;
  localparam integer STEP_W = 16;

  input wire clk;
  input wire rst_n;
  input wire gs_start;
  input wire gs_small;
  input wire [STEP_W-1:0] gs_step_x;
  input wire [STEP_W-1:0] gs_step_y;
  input wire [AMV_GRID_X_W-1:0] gs_grid_cols;
  input wire [AMV_GRID_Y_W-1:0] gs_grid_rows;
  input wire [STEP_W-1:0] gs_grid_step_x;
  input wire [STEP_W-1:0] gs_grid_step_y;
  input wire gs_set;
  input wire gs_view;
  output reg gs_busy;
  output reg gs_done;
  input wire in_valid;
  output wire in_ready;
  input wire [SUM_W-1:0] in_sum;
  input wire [EDGE_W-1:0] in_edge;
  output reg map_wr_valid;
  input wire map_wr_ready;
  output reg map_wr_set;
  output reg map_wr_view;
  output reg [AMV_VERTEX_W-1:0] map_wr_vertex;
  output reg [AMV_MAP_W-1:0] map_wr_saliency;
  output reg [AMV_MAP_W-1:0] map_wr_edge;

  localparam integer PIX_W = SUM_W + EDGE_W;
  localparam integer COL_W = 9;
  localparam integer HALF_W = 8;
  localparam integer FRAC_W = 9;
  localparam integer ENTRY_W = COL_W + FRAC_W;
  localparam integer RECIP_W = 18;
  localparam integer QUOT_W = 29;
  localparam integer REM_W = 17;
  localparam integer DELTA_W = 34;
  localparam integer ACC_W = 42;
  localparam integer ACC_LOW_W = 21;
  localparam integer POS_W = ACC_W - 16;
  localparam integer SCALE_W = 18;
  localparam [SCALE_W-1:0] SALIENCY_SCALE = 18'd103563;
  localparam [15:0] MAP_MAX = 16'hffff;

  localparam [4:0] DIV_LAST = 5'd28;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DIVIDE = 3'd1;
  localparam [2:0] ST_DELTA = 3'd2;
  localparam [2:0] ST_TABLE = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;

  localparam [1:0] PH_LOW = 2'd0;
  localparam [1:0] PH_HIGH = 2'd1;
  localparam [1:0] PH_CLAMP = 2'd2;
  localparam [1:0] PH_WRITE = 2'd3;

  reg         [                2:0] state;
  reg                               cfg_small;
  reg         [         STEP_W-1:0] cfg_step_x;
  reg         [         STEP_W-1:0] cfg_step_y;
  reg         [                7:0] cfg_cols;
  reg         [                6:0] cfg_rows;
  reg         [         STEP_W-1:0] cfg_grid_step_x;
  reg         [         STEP_W-1:0] cfg_grid_step_y;
  wire        [          COL_W-1:0] width_last;
  wire        [          COL_W-1:0] height_last;
  wire        [          COL_W-1:0] image_h;

  // Reciprocal and table set-up
  reg         [                4:0] div_count;
  reg         [          REM_W-1:0] rem_x;
  reg         [          REM_W-1:0] rem_y;
  reg         [         QUOT_W-1:0] quot_x;
  reg         [         QUOT_W-1:0] quot_y;
  wire        [            REM_W:0] rem_x_shift;
  wire        [            REM_W:0] rem_y_shift;
  wire                              div_bit;
  wire        [        RECIP_W-1:0] recip_x;
  wire        [        RECIP_W-1:0] recip_y;
  reg         [                2:0] delta_wait;
  wire        [        DELTA_W+1:0] delta_x_full;
  wire        [        DELTA_W+1:0] delta_y_full;
  reg         [        DELTA_W-1:0] delta_x;
  reg         [        DELTA_W-1:0] delta_y;
  reg                               table_axis;
  reg         [                1:0] table_phase;
  reg         [                7:0] table_index;
  reg         [      ACC_LOW_W-1:0] acc_low;
  reg         [ACC_W-ACC_LOW_W-1:0] acc_high;
  reg                               acc_carry;
  wire        [        ACC_LOW_W:0] acc_low_sum;
  wire        [        DELTA_W-1:0] table_delta;
  wire        [        RECIP_W-1:0] table_recip;
  wire        [          COL_W-1:0] table_size_last;
  wire signed [            POS_W:0] table_offset;
  reg         [               16:0] table_pos;
  wire        [          COL_W-1:0] table_base_raw;
  wire        [          COL_W-1:0] table_base;
  wire        [         FRAC_W-1:0] table_frac;
  wire                              table_last;
  wire                              col_wr_en;
  wire                              row_wr_en;

  // Input lines
  wire                              accept;
  reg         [          COL_W-1:0] in_col;
  reg         [          COL_W-1:0] lines_done;
  wire                              line_end;
  wire                              sampling;
  wire                              lines_all;

  // Vertex rows
  reg         [                6:0] row_index;
  reg                               row_fetch;
  reg                               row_fetch_s1;
  reg                               row_known;
  reg                               rows_finished;
  wire        [        ENTRY_W-1:0] row_entry;
  reg         [          COL_W-1:0] row_base;
  reg         [         FRAC_W-1:0] row_frac;
  reg         [                7:0] issue_col;
  reg                               issue_active;
  reg         [   AMV_VERTEX_W-1:0] issue_vertex;
  wire                              row_ready;
  wire                              issue;
  wire                              issue_last_col;
  wire                              row_last;

  // Sampling pipeline
  wire                              enable;
  reg                               sp_valid_s1;
  reg                               sp_last_s1;
  reg         [   AMV_VERTEX_W-1:0] sp_vertex_s1;
  wire        [        ENTRY_W-1:0] col_entry;
  wire        [          COL_W-1:0] col_base;
  wire        [         FRAC_W-1:0] col_frac;
  wire        [          COL_W-1:0] col_next;
  wire        [         HALF_W-1:0] addr_even;
  wire        [         HALF_W-1:0] addr_odd;
  reg                               sp_valid_s2;
  reg                               sp_last_s2;
  reg                               sp_odd_s2;
  reg         [         FRAC_W-1:0] sp_fx_s2;
  reg         [         FRAC_W-1:0] sp_fy_s1;
  reg                               sp_slot_s1;
  reg         [         FRAC_W-1:0] sp_fy_s2;
  reg         [   AMV_VERTEX_W-1:0] sp_vertex_s2;
  reg                               sp_slot_s2;
  wire        [          PIX_W-1:0] line_data       [0:3];
  wire        [          PIX_W-1:0] top_left;
  wire        [          PIX_W-1:0] top_right;
  wire        [          PIX_W-1:0] bottom_left;
  wire        [          PIX_W-1:0] bottom_right;
  wire        [           FRAC_W:0] weight_x0;
  wire        [           FRAC_W:0] weight_x1;
  wire        [           FRAC_W:0] weight_y0;
  wire        [           FRAC_W:0] weight_y1;
  reg         [         FRAC_W-1:0] sp_fy_s3;
  reg         [         FRAC_W-1:0] sp_fy_s4;
  reg         [                7:0] sp_valid_pipe;
  reg         [                7:0] sp_last_pipe;
  reg         [   AMV_VERTEX_W-1:0] sp_vertex_pipe  [0:7];
  integer                           i;

  // Sample set and write count
  reg                               out_last;
  reg                               writes_done;

  assign width_last = cfg_small ? 9'd255 : 9'd511;
  assign height_last = cfg_small ? 9'd143 : 9'd287;
  assign image_h = cfg_small ? 9'd144 : 9'd288;

  // Pick up the frame settings and walk through set-up
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= ST_IDLE;
      cfg_small       <= 1'b0;
      cfg_step_x      <= {STEP_W{1'b0}};
      cfg_step_y      <= {STEP_W{1'b0}};
      cfg_cols        <= 8'd0;
      cfg_rows        <= 7'd0;
      cfg_grid_step_x <= {STEP_W{1'b0}};
      cfg_grid_step_y <= {STEP_W{1'b0}};
      map_wr_set      <= 1'b0;
      div_count       <= 5'd0;
      delta_wait      <= 3'd0;
      gs_busy         <= 1'b0;
      gs_done         <= 1'b0;
    end else begin
      gs_done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (gs_start) begin
            state           <= ST_DIVIDE;
            cfg_small       <= gs_small;
            cfg_step_x      <= gs_step_x;
            cfg_step_y      <= gs_step_y;
            cfg_cols        <= gs_grid_cols;
            cfg_rows        <= gs_grid_rows;
            cfg_grid_step_x <= gs_grid_step_x;
            cfg_grid_step_y <= gs_grid_step_y;
            map_wr_set      <= gs_set;
            div_count       <= 5'd0;
            gs_busy         <= 1'b1;
          end
        end
        ST_DIVIDE: begin
          div_count <= div_count + 1'b1;
          if (div_count == DIV_LAST) begin
            state      <= ST_DELTA;
            delta_wait <= 3'd0;
          end
        end
        ST_DELTA: begin
          delta_wait <= delta_wait + 1'b1;
          if (delta_wait == 3'd3) begin
            state <= ST_TABLE;
          end
        end
        ST_TABLE: begin
          if (table_last) begin
            state <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (lines_all && writes_done) begin
            state   <= ST_IDLE;
            gs_busy <= 1'b0;
            gs_done <= 1'b1;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Divide 2^28 by each step, one quotient bit a cycle
  assign div_bit = (div_count == 5'd0);
  assign rem_x_shift = {rem_x, div_bit};
  assign rem_y_shift = {rem_y, div_bit};

  always @(posedge clk) begin
    if (state == ST_IDLE) begin
      rem_x  <= {REM_W{1'b0}};
      rem_y  <= {REM_W{1'b0}};
      quot_x <= {QUOT_W{1'b0}};
      quot_y <= {QUOT_W{1'b0}};
    end else if (state == ST_DIVIDE) begin
      if (rem_x_shift >= {2'b00, cfg_step_x}) begin
        rem_x  <= rem_x_shift[REM_W-1:0] - cfg_step_x;
        quot_x <= {quot_x[QUOT_W-2:0], 1'b1};
      end else begin
        rem_x  <= rem_x_shift[REM_W-1:0];
        quot_x <= {quot_x[QUOT_W-2:0], 1'b0};
      end
      if (rem_y_shift >= {2'b00, cfg_step_y}) begin
        rem_y  <= rem_y_shift[REM_W-1:0] - cfg_step_y;
        quot_y <= {quot_y[QUOT_W-2:0], 1'b1};
      end else begin
        rem_y  <= rem_y_shift[REM_W-1:0];
        quot_y <= {quot_y[QUOT_W-2:0], 1'b0};
      end
    end
  end

  // Saturate the reciprocal of a step below a quarter pixel, which no view size needs
  assign recip_x = (|quot_x[QUOT_W-1:RECIP_W]) ? {RECIP_W{1'b1}} : quot_x[RECIP_W-1:0];
  assign recip_y = (|quot_y[QUOT_W-1:RECIP_W]) ? {RECIP_W{1'b1}} : quot_y[RECIP_W-1:0];

  // Position step per vertex, grid step times reciprocal
  amv_sal_mul #(
      .A_W  (STEP_W + 1),
      .B_W  (RECIP_W + 1),
      .LOW_W(9)
  ) u_delta_x (
      .clk    (clk),
      .en     (1'b1),
      .a      ({1'b0, cfg_grid_step_x}),
      .b      ({1'b0, recip_x}),
      .product(delta_x_full)
  );

  amv_sal_mul #(
      .A_W  (STEP_W + 1),
      .B_W  (RECIP_W + 1),
      .LOW_W(9)
  ) u_delta_y (
      .clk    (clk),
      .en     (1'b1),
      .a      ({1'b0, cfg_grid_step_y}),
      .b      ({1'b0, recip_y}),
      .product(delta_y_full)
  );

  always @(posedge clk) begin
    if (state == ST_DELTA) begin
      delta_x <= delta_x_full[DELTA_W-1:0];
      delta_y <= delta_y_full[DELTA_W-1:0];
    end
  end

  // Fill the column table, then the row table: accumulate the step, clamp, split
  assign table_delta = table_axis ? delta_y : delta_x;
  assign table_recip = table_axis ? recip_y : recip_x;
  assign table_size_last = table_axis ? height_last : width_last;
  assign acc_low_sum = {1'b0, acc_low} + {1'b0, table_delta[ACC_LOW_W-1:0]};
  assign table_offset = $signed({1'b0, acc_high, acc_low[ACC_LOW_W-1:16]}) - 128;
  assign table_base_raw = table_pos[16:8];
  assign table_base = (table_base_raw == table_size_last) ? table_size_last - 9'd1 : table_base_raw;
  assign table_frac = (table_base_raw == table_size_last) ? 9'd256 : {1'b0, table_pos[7:0]};
  assign table_last = (table_phase == PH_WRITE) && table_axis &&
      (table_index == {1'b0, cfg_rows} - 8'd1);
  assign col_wr_en = (state == ST_TABLE) && (table_phase == PH_WRITE) && !table_axis;
  assign row_wr_en = (state == ST_TABLE) && (table_phase == PH_WRITE) && table_axis;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_axis  <= 1'b0;
      table_phase <= PH_LOW;
      table_index <= 8'd0;
      acc_low     <= {ACC_LOW_W{1'b0}};
      acc_high    <= {(ACC_W - ACC_LOW_W) {1'b0}};
      acc_carry   <= 1'b0;
      table_pos   <= 17'd0;
    end else if (state != ST_TABLE) begin
      table_axis  <= 1'b0;
      table_phase <= PH_CLAMP;
      table_index <= 8'd0;
      acc_low     <= {recip_x[ACC_LOW_W-8:0], 7'd0};
      acc_high    <= {{(ACC_W - RECIP_W - 7) {1'b0}}, recip_x[RECIP_W-1:ACC_LOW_W-7]};
      acc_carry   <= 1'b0;
    end else begin
      case (table_phase)
        PH_LOW: begin
          {acc_carry, acc_low} <= acc_low_sum;
          table_phase <= PH_HIGH;
        end
        PH_HIGH: begin
          acc_high    <= acc_high + {8'd0, table_delta[DELTA_W-1:ACC_LOW_W]} + {20'd0, acc_carry};
          table_phase <= PH_CLAMP;
        end
        PH_CLAMP: begin
          if (table_offset < 0) begin
            table_pos <= 17'd0;
          end else if (table_offset > $signed({10'd0, table_size_last, 8'd0})) begin
            table_pos <= {table_size_last, 8'd0};
          end else begin
            table_pos <= table_offset[16:0];
          end
          table_phase <= PH_WRITE;
        end
        default: begin
          if (!table_axis && table_index == cfg_cols - 8'd1) begin
            table_axis  <= 1'b1;
            table_index <= 8'd0;
            acc_low     <= {recip_y[ACC_LOW_W-8:0], 7'd0};
            acc_high    <= {{(ACC_W - RECIP_W - 7) {1'b0}}, recip_y[RECIP_W-1:ACC_LOW_W-7]};
            table_phase <= PH_CLAMP;
          end else begin
            table_index <= table_index + 1'b1;
            table_phase <= PH_LOW;
          end
        end
      endcase
    end
  end

  wire unused_table;
  assign unused_table = ^{table_recip, delta_x_full[DELTA_W+1:DELTA_W],
                          delta_y_full[DELTA_W+1:DELTA_W], col_next[0]};

  amv_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_col_table (
      .clk    (clk),
      .wr_en  (col_wr_en),
      .wr_addr(table_index),
      .wr_data({table_base, table_frac}),
      .rd_en  (issue && enable),
      .rd_addr(issue_col),
      .rd_data(col_entry)
  );

  amv_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (128),
      .ADDR_W(7)
  ) u_row_table (
      .clk    (clk),
      .wr_en  (row_wr_en),
      .wr_addr(table_index[6:0]),
      .wr_data({table_base, table_frac}),
      .rd_en  (row_fetch),
      .rd_addr(row_index),
      .rd_data(row_entry)
  );

  // Take map lines while no vertex row waits for them and no read of the lines is pending
  assign in_ready = (state == ST_RUN) && !sampling && !issue_active && !sp_valid_s1 && !lines_all;
  assign accept = in_valid && in_ready;
  assign line_end = (in_col == width_last);
  assign lines_all = (lines_done == image_h);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_col     <= {COL_W{1'b0}};
      lines_done <= {COL_W{1'b0}};
    end else if (state == ST_IDLE) begin
      in_col     <= {COL_W{1'b0}};
      lines_done <= {COL_W{1'b0}};
    end else if (accept) begin
      if (line_end) begin
        in_col     <= {COL_W{1'b0}};
        lines_done <= lines_done + 1'b1;
      end else begin
        in_col <= in_col + 1'b1;
      end
    end
  end

  // Two map lines, split by column parity so a vertex reads both neighbours at once
  genvar slot;
  genvar parity;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      for (parity = 0; parity < 2; parity = parity + 1) begin : g_parity
        amv_ram_1r1w #(
            .WIDTH (PIX_W),
            .DEPTH (256),
            .ADDR_W(HALF_W)
        ) u_line (
            .clk    (clk),
            .wr_en  (accept && (lines_done[0] == slot) && (in_col[0] == parity)),
            .wr_addr(in_col[COL_W-1:1]),
            .wr_data({in_sum, in_edge}),
            .rd_en  (sp_valid_s1 && enable),
            .rd_addr((parity == 0) ? addr_even : addr_odd),
            .rd_data(line_data[slot*2+parity])
        );
      end
    end
  endgenerate

  // Fetch each vertex row's position, then sample it once both of its lines are in
  assign row_ready = row_known && !issue_active && (lines_done >= row_base + 9'd2);
  assign sampling = !rows_finished && (!row_known || (lines_done >= row_base + 9'd2));
  assign issue = issue_active;
  assign issue_last_col = (issue_col == cfg_cols - 8'd1);
  assign row_last = (row_index == cfg_rows - 7'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_index     <= 7'd0;
      row_fetch     <= 1'b0;
      row_fetch_s1  <= 1'b0;
      row_known     <= 1'b0;
      rows_finished <= 1'b0;
      row_base      <= {COL_W{1'b0}};
      row_frac      <= {FRAC_W{1'b0}};
      issue_col     <= 8'd0;
      issue_active  <= 1'b0;
      issue_vertex  <= {AMV_VERTEX_W{1'b0}};
    end else if (state != ST_RUN) begin
      row_index    <= 7'd0;
      row_fetch    <= (state == ST_TABLE) && table_last;
      row_fetch_s1 <= 1'b0;
      row_known    <= 1'b0;
      rows_finished <= 1'b0;
      issue_col    <= 8'd0;
      issue_active <= 1'b0;
    end else begin
      row_fetch    <= 1'b0;
      row_fetch_s1 <= row_fetch;
      if (row_fetch_s1) begin
        row_known <= 1'b1;
        row_base  <= row_entry[ENTRY_W-1:FRAC_W];
        row_frac  <= row_entry[FRAC_W-1:0];
      end
      if (row_ready) begin
        issue_active <= 1'b1;
        issue_col    <= 8'd0;
        issue_vertex <= {8'd0, row_index};
      end else if (issue && enable) begin
        issue_col    <= issue_col + 1'b1;
        issue_vertex <= issue_vertex + {8'd0, cfg_rows};
        if (issue_last_col) begin
          issue_active <= 1'b0;
          row_known    <= 1'b0;
          if (row_last) begin
            rows_finished <= 1'b1;
          end else begin
            row_index <= row_index + 1'b1;
            row_fetch <= 1'b1;
          end
        end
      end
    end
  end

  // Stall the sampling pipeline while a write waits
  assign enable = !map_wr_valid || map_wr_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_valid_s1 <= 1'b0;
      sp_last_s1  <= 1'b0;
    end else if (state != ST_RUN) begin
      sp_valid_s1 <= 1'b0;
      sp_last_s1  <= 1'b0;
    end else if (enable) begin
      sp_valid_s1 <= issue;
      sp_last_s1  <= issue && issue_last_col && row_last;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      sp_vertex_s1 <= issue_vertex;
      sp_fy_s1     <= row_frac;
      sp_slot_s1   <= row_base[0];
    end
  end

  // Address both columns of the vertex
  assign col_base  = col_entry[ENTRY_W-1:FRAC_W];
  assign col_frac  = col_entry[FRAC_W-1:0];
  assign col_next  = col_base + 9'd1;
  assign addr_even = col_base[0] ? col_next[COL_W-1:1] : col_base[COL_W-1:1];
  assign addr_odd  = col_base[COL_W-1:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_valid_s2 <= 1'b0;
      sp_last_s2  <= 1'b0;
    end else if (state != ST_RUN) begin
      sp_valid_s2 <= 1'b0;
      sp_last_s2  <= 1'b0;
    end else if (enable) begin
      sp_valid_s2 <= sp_valid_s1;
      sp_last_s2  <= sp_last_s1;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      sp_odd_s2    <= col_base[0];
      sp_fx_s2     <= col_frac;
      sp_fy_s2     <= sp_fy_s1;
      sp_vertex_s2 <= sp_vertex_s1;
      sp_slot_s2   <= sp_slot_s1;
    end
  end

  // Order the four neighbours
  assign top_left = sp_slot_s2 ? (sp_odd_s2 ? line_data[3] : line_data[2]) :
      (sp_odd_s2 ? line_data[1] : line_data[0]);
  assign top_right = sp_slot_s2 ? (sp_odd_s2 ? line_data[2] : line_data[3]) :
      (sp_odd_s2 ? line_data[0] : line_data[1]);
  assign bottom_left = sp_slot_s2 ? (sp_odd_s2 ? line_data[1] : line_data[0]) :
      (sp_odd_s2 ? line_data[3] : line_data[2]);
  assign bottom_right = sp_slot_s2 ? (sp_odd_s2 ? line_data[0] : line_data[1]) :
      (sp_odd_s2 ? line_data[2] : line_data[3]);

  assign weight_x1 = {1'b0, sp_fx_s2};
  assign weight_x0 = 10'd256 - weight_x1;

  // Interpolate across, two stages of multiply and one of sum
  wire [ SUM_W+FRAC_W+1:0] prod_tl_sum;
  wire [ SUM_W+FRAC_W+1:0] prod_tr_sum;
  wire [ SUM_W+FRAC_W+1:0] prod_bl_sum;
  wire [ SUM_W+FRAC_W+1:0] prod_br_sum;
  wire [EDGE_W+FRAC_W+1:0] prod_tl_edge;
  wire [EDGE_W+FRAC_W+1:0] prod_tr_edge;
  wire [EDGE_W+FRAC_W+1:0] prod_bl_edge;
  wire [EDGE_W+FRAC_W+1:0] prod_br_edge;

  amv_sal_mul #(
      .A_W  (SUM_W + 1),
      .B_W  (FRAC_W + 1),
      .LOW_W(5)
  ) u_mul_tl_sum (
      .clk    (clk),
      .en     (enable),
      .a      ({1'b0, top_left[PIX_W-1:EDGE_W]}),
      .b      (weight_x0),
      .product(prod_tl_sum)
  );

  amv_sal_mul #(
      .A_W  (SUM_W + 1),
      .B_W  (FRAC_W + 1),
      .LOW_W(5)
  ) u_mul_tr_sum (
      .clk    (clk),
      .en     (enable),
      .a      ({1'b0, top_right[PIX_W-1:EDGE_W]}),
      .b      (weight_x1),
      .product(prod_tr_sum)
  );

  amv_sal_mul #(
      .A_W  (SUM_W + 1),
      .B_W  (FRAC_W + 1),
      .LOW_W(5)
  ) u_mul_bl_sum (
      .clk    (clk),
      .en     (enable),
      .a      ({1'b0, bottom_left[PIX_W-1:EDGE_W]}),
      .b      (weight_x0),
      .product(prod_bl_sum)
  );

  amv_sal_mul #(
      .A_W  (SUM_W + 1),
      .B_W  (FRAC_W + 1),
      .LOW_W(5)
  ) u_mul_br_sum (
      .clk    (clk),
      .en     (enable),
      .a      ({1'b0, bottom_right[PIX_W-1:EDGE_W]}),
      .b      (weight_x1),
      .product(prod_br_sum)
  );

  amv_sal_mul #(
      .A_W  (EDGE_W + 1),
      .B_W  (FRAC_W + 1),
      .LOW_W(5)
  ) u_mul_tl_edge (
      .clk    (clk),
      .en     (enable),
      .a      ({1'b0, top_left[EDGE_W-1:0]}),
      .b      (weight_x0),
      .product(prod_tl_edge)
  );

  amv_sal_mul #(
      .A_W  (EDGE_W + 1),
      .B_W  (FRAC_W + 1),
      .LOW_W(5)
  ) u_mul_tr_edge (
      .clk    (clk),
      .en     (enable),
      .a      ({1'b0, top_right[EDGE_W-1:0]}),
      .b      (weight_x1),
      .product(prod_tr_edge)
  );

  amv_sal_mul #(
      .A_W  (EDGE_W + 1),
      .B_W  (FRAC_W + 1),
      .LOW_W(5)
  ) u_mul_bl_edge (
      .clk    (clk),
      .en     (enable),
      .a      ({1'b0, bottom_left[EDGE_W-1:0]}),
      .b      (weight_x0),
      .product(prod_bl_edge)
  );

  amv_sal_mul #(
      .A_W  (EDGE_W + 1),
      .B_W  (FRAC_W + 1),
      .LOW_W(5)
  ) u_mul_br_edge (
      .clk    (clk),
      .en     (enable),
      .a      ({1'b0, bottom_right[EDGE_W-1:0]}),
      .b      (weight_x1),
      .product(prod_br_edge)
  );

  reg [SUM_W-1:0] across_top_sum_s5;
  reg [SUM_W-1:0] across_bottom_sum_s5;
  reg [EDGE_W-1:0] across_top_edge_s5;
  reg [EDGE_W-1:0] across_bottom_edge_s5;
  wire [SUM_W+FRAC_W+1:0] round_top_sum;
  wire [SUM_W+FRAC_W+1:0] round_bottom_sum;
  wire [EDGE_W+FRAC_W+1:0] round_top_edge;
  wire [EDGE_W+FRAC_W+1:0] round_bottom_edge;

  assign round_top_sum = prod_tl_sum + prod_tr_sum + 128;
  assign round_bottom_sum = prod_bl_sum + prod_br_sum + 128;
  assign round_top_edge = prod_tl_edge + prod_tr_edge + 128;
  assign round_bottom_edge = prod_bl_edge + prod_br_edge + 128;

  always @(posedge clk) begin
    if (enable) begin
      sp_fy_s3 <= sp_fy_s2;
      sp_fy_s4 <= sp_fy_s3;
      across_top_sum_s5 <= round_top_sum[SUM_W+7:8];
      across_bottom_sum_s5 <= round_bottom_sum[SUM_W+7:8];
      across_top_edge_s5 <= round_top_edge[EDGE_W+7:8];
      across_bottom_edge_s5 <= round_bottom_edge[EDGE_W+7:8];
    end
  end

  // Interpolate down
  reg [FRAC_W-1:0] sp_fy_s5;
  wire [SUM_W+FRAC_W+1:0] prod_top_sum;
  wire [SUM_W+FRAC_W+1:0] prod_bottom_sum;
  wire [EDGE_W+FRAC_W+1:0] prod_top_edge;
  wire [EDGE_W+FRAC_W+1:0] prod_bottom_edge;

  always @(posedge clk) begin
    if (enable) begin
      sp_fy_s5 <= sp_fy_s4;
    end
  end

  assign weight_y1 = {1'b0, sp_fy_s5};
  assign weight_y0 = 10'd256 - weight_y1;

  amv_sal_mul #(
      .A_W  (SUM_W + 1),
      .B_W  (FRAC_W + 1),
      .LOW_W(5)
  ) u_mul_top_sum (
      .clk    (clk),
      .en     (enable),
      .a      ({1'b0, across_top_sum_s5}),
      .b      (weight_y0),
      .product(prod_top_sum)
  );

  amv_sal_mul #(
      .A_W  (SUM_W + 1),
      .B_W  (FRAC_W + 1),
      .LOW_W(5)
  ) u_mul_bottom_sum (
      .clk    (clk),
      .en     (enable),
      .a      ({1'b0, across_bottom_sum_s5}),
      .b      (weight_y1),
      .product(prod_bottom_sum)
  );

  amv_sal_mul #(
      .A_W  (EDGE_W + 1),
      .B_W  (FRAC_W + 1),
      .LOW_W(5)
  ) u_mul_top_edge (
      .clk    (clk),
      .en     (enable),
      .a      ({1'b0, across_top_edge_s5}),
      .b      (weight_y0),
      .product(prod_top_edge)
  );

  amv_sal_mul #(
      .A_W  (EDGE_W + 1),
      .B_W  (FRAC_W + 1),
      .LOW_W(5)
  ) u_mul_bottom_edge (
      .clk    (clk),
      .en     (enable),
      .a      ({1'b0, across_bottom_edge_s5}),
      .b      (weight_y1),
      .product(prod_bottom_edge)
  );

  reg [SUM_W-1:0] down_sum_s8;
  reg [EDGE_W-1:0] down_edge_s8;
  wire [SUM_W+FRAC_W+1:0] round_down_sum;
  wire [EDGE_W+FRAC_W+1:0] round_down_edge;

  assign round_down_sum  = prod_top_sum + prod_bottom_sum + 128;
  assign round_down_edge = prod_top_edge + prod_bottom_edge + 128;

  always @(posedge clk) begin
    if (enable) begin
      down_sum_s8  <= round_down_sum[SUM_W+7:8];
      down_edge_s8 <= round_down_edge[EDGE_W+7:8];
    end
  end

  // Scale to the map format
  wire [SUM_W+SCALE_W+1:0] scaled_sum;
  reg [EDGE_W-1:0] down_edge_s9;
  reg [EDGE_W-1:0] down_edge_s10;

  amv_sal_mul #(
      .A_W  (SUM_W + 1),
      .B_W  (SCALE_W + 1),
      .LOW_W(9)
  ) u_mul_scale (
      .clk    (clk),
      .en     (enable),
      .a      ({1'b0, down_sum_s8}),
      .b      ({1'b0, SALIENCY_SCALE}),
      .product(scaled_sum)
  );

  always @(posedge clk) begin
    if (enable) begin
      down_edge_s9  <= down_edge_s8;
      down_edge_s10 <= down_edge_s9;
    end
  end

  // Carry valid, last and vertex from stage 3 to stage 10
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_valid_pipe <= 8'd0;
      sp_last_pipe  <= 8'd0;
    end else if (state != ST_RUN) begin
      sp_valid_pipe <= 8'd0;
      sp_last_pipe  <= 8'd0;
    end else if (enable) begin
      sp_valid_pipe <= {sp_valid_pipe[6:0], sp_valid_s2};
      sp_last_pipe  <= {sp_last_pipe[6:0], sp_last_s2};
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      sp_vertex_pipe[0] <= sp_vertex_s2;
      for (i = 1; i < 8; i = i + 1) begin
        sp_vertex_pipe[i] <= sp_vertex_pipe[i-1];
      end
    end
  end

  // Hold the sample pair until the map store takes it
  wire [SUM_W+SCALE_W-21:0] saliency_full;

  assign saliency_full = scaled_sum[SUM_W+SCALE_W-1:20];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_wr_valid <= 1'b0;
      out_last     <= 1'b0;
      writes_done  <= 1'b0;
    end else if (state != ST_RUN) begin
      map_wr_valid <= 1'b0;
      out_last     <= 1'b0;
      writes_done  <= 1'b0;
    end else begin
      if (enable) begin
        map_wr_valid <= sp_valid_pipe[7];
        out_last     <= sp_last_pipe[7];
      end
      if (map_wr_valid && map_wr_ready && out_last) begin
        writes_done <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      map_wr_view     <= gs_view;
      map_wr_vertex   <= sp_vertex_pipe[7];
      map_wr_saliency <= (|saliency_full[SUM_W+SCALE_W-21:16]) ? MAP_MAX : saliency_full[15:0];
      map_wr_edge     <= (|down_edge_s10[EDGE_W-1:12]) ? MAP_MAX : {down_edge_s10[11:0], 4'd0};
    end
  end

  wire unused_product;
  assign unused_product = ^{scaled_sum[SUM_W+SCALE_W+1:SUM_W+SCALE_W], scaled_sum[19:0],
                            round_top_sum[SUM_W+FRAC_W+1:SUM_W+8], round_top_sum[7:0],
                            round_bottom_sum[SUM_W+FRAC_W+1:SUM_W+8], round_bottom_sum[7:0],
                            round_top_edge[EDGE_W+FRAC_W+1:EDGE_W+8], round_top_edge[7:0],
                            round_bottom_edge[EDGE_W+FRAC_W+1:EDGE_W+8], round_bottom_edge[7:0],
                            round_down_sum[SUM_W+FRAC_W+1:SUM_W+8], round_down_sum[7:0],
                            round_down_edge[EDGE_W+FRAC_W+1:EDGE_W+8], round_down_edge[7:0]};

endmodule
