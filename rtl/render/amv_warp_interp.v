// Warp interpolation
module amv_warp_interp #(
    parameter integer FIFO_DEPTH  = 32,
    parameter integer FIFO_ADDR_W = 5
) (
    clk,
    rst_n,
    wi_start,
    wi_abort,
    wi_set,
    wi_warp_slot,
    wi_warp_valid,
    wi_scratch,
    wi_retire_row,
    wi_done,
    tex_valid,
    tex_ready,
    tex_data,
    splat_valid,
    splat_ready,
    splat_data,
    rd_arvalid,
    rd_arready,
    rd_araddr,
    rd_arlen,
    rd_rvalid,
    rd_rdata,
    rd_rresp,
    rd_rlast
);

  `include "amv_sizes.vh"
  `include "amv_regs.vh"
  `include "amv_if.vh"
  `include "amv_axi.vh"
  `include "amv_render.vh"

  input wire clk;
  input wire rst_n;
  input wire wi_start;
  input wire wi_abort;
  input wire [AMV_SET_W-1:0] wi_set;
  input wire [AMV_WARP_SLOT_W-1:0] wi_warp_slot;
  input wire wi_warp_valid;
  input wire [AMV_SCRATCH_PAGE_W-1:0] wi_scratch;
  input wire [AMV_PANEL_Y_W-1:0] wi_retire_row;
  output reg wi_done;
  input wire tex_valid;
  output wire tex_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMV_VID_DATA_W-1:0] tex_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [AMV_RENDER_UNITS-1:0] splat_valid;
  input wire [AMV_RENDER_UNITS-1:0] splat_ready;
  output wire [AMV_SPLATS_W-1:0] splat_data;
  output wire rd_arvalid;
  input wire rd_arready;
  output wire [AMV_AXI_ADDR_W-1:0] rd_araddr;
  output wire [AMV_AXI_LEN_W-1:0] rd_arlen;
  input wire rd_rvalid;
  input wire [AMV_AXI_DATA_W-1:0] rd_rdata;
  input wire [AMV_AXI_RESP_W-1:0] rd_rresp;
  input wire rd_rlast;

  localparam integer UNITS = AMV_RENDER_UNITS;
  localparam integer PHASES = 3;
  localparam integer PHASE_SLOTS = 4;
  localparam integer K_W = 16;
  localparam integer VIEW_K_ENTRIES = 1 << AMV_VIEW_ID_W;
  localparam integer VIEW_K_TABLE_W = VIEW_K_ENTRIES * K_W;
  localparam integer ACC_W = 27;
  localparam integer FRAC_W = 17;
  localparam integer STEP_W = 20;
  localparam integer CREDIT_W = FIFO_ADDR_W + 1;
  localparam integer SIDE_W = UNITS * (AMV_VIEW_ID_W + K_W) + 1 + 2 * ACC_W + AMV_PIXEL_W + 1 +
                              AMV_PANEL_Y_W;
  localparam integer AXIS_LATENCY = 14;
  localparam integer LANE_LATENCY = 6;
  localparam integer VALID_DEPTH = 3 + AXIS_LATENCY + LANE_LATENCY;
  localparam integer SETUP_STEPS = 14;
  localparam integer SETUP_LAST = SETUP_STEPS + 3;
  localparam integer SETUP_K_LAST = AMV_VIEWS_MAX - 1;
  localparam [11:0] ROW_END = 12'd4095;
  localparam [11:0] ROW_CAP = 12'd4094;

  // Register set words
  localparam integer WORD_GRID_RECIP = ({16'd0, AMV_REG_GRID_RECIP} - {16'd0, AMV_REG_SHADOW_FIRST}) / 4;
  localparam integer WORD_VIEW_K0 = ({16'd0, AMV_REG_VIEW_K0} - {16'd0, AMV_REG_SHADOW_FIRST}) / 4;

  // States
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_ROW_CALC = 3'd2;
  localparam [2:0] ST_ROW_WAIT = 3'd3;
  localparam [2:0] ST_PIXELS = 3'd4;
  localparam [2:0] ST_TOKEN = 3'd5;
  localparam [2:0] ST_DRAIN = 3'd6;

  // Frame fields
  wire [AMV_VIEW_X_W-1:0] cfg_width;
  wire [AMV_VIEW_Y_W-1:0] cfg_height;
  wire [AMV_GRID_X_W-1:0] cfg_grid_w;
  wire [AMV_GRID_Y_W-1:0] cfg_grid_h;
  wire [15:0] cfg_recip_x;
  wire [15:0] cfg_recip_y;
  wire [3:0] cfg_views;
  wire [15:0] cfg_baseline;
  wire [15:0] cfg_scale_x;
  wire [15:0] cfg_scale_y;
  wire [5:0] cfg_margin;
  wire [AMV_VIEWS_MAX-1:0] cfg_source;
  wire [15:0] cfg_position[0:AMV_VIEWS_MAX-1];

  // Frame terms held in registers
  reg [AMV_GRID_X_W-1:0] grid_col_last;
  reg [AMV_GRID_Y_W-1:0] grid_row_last;
  reg [AMV_VIEW_X_W-1:0] view_col_last;
  reg [AMV_VIEW_Y_W-1:0] view_row_last;
  reg [15:0] walk_recip_x;
  reg [15:0] walk_recip_y;
  reg [15:0] walk_scale_x;
  reg [15:0] walk_scale_y;

  // Control
  reg [2:0] state;
  reg warp_valid;
  reg [1:0] warp_slot;
  reg [4:0] setup_count;
  reg [AMV_VIEW_Y_W-1:0] row;
  reg source;
  reg [AMV_VIEW_X_W-1:0] column;
  reg [1:0] phase;
  reg [ACC_W-1:0] grid_x;
  reg [ACC_W-1:0] grid_y;
  reg [ACC_W-1:0] panel_x;
  reg [ACC_W-1:0] panel_y;
  reg [AMV_GRID_Y_W-1:0] cell_row;
  reg [FRAC_W-1:0] frac_y;
  reg [AMV_PANEL_Y_W-1:0] row_nominal;
  reg [AMV_PANEL_Y_W-1:0] token_row;
  reg [CREDIT_W-1:0] credit[0:UNITS-1];
  reg fetch_start;
  reg [AMV_GRID_Y_W-1:0] band_last;

  // Frame constants
  reg [K_W-1:0] view_k[0:AMV_VIEWS_MAX-1];
  reg [STEP_W-1:0] step_xu;
  reg [STEP_W-1:0] step_xv;
  reg [STEP_W-1:0] step_yu;
  reg [STEP_W-1:0] step_yv;
  reg [1:0] phase_count[0:1];
  reg [UNITS-1:0] slot_used[0:1][0:PHASES-1];
  reg [AMV_VIEW_ID_W-1:0] slot_view[0:1][0:PHASES-1][0:UNITS-1];
  reg [1:0] table_count[0:1];
  reg [UNITS-1:0] table_used[0:1][0:PHASES-1];
  reg [AMV_VIEW_ID_W-1:0] table_view[0:1][0:PHASES-1][0:UNITS-1];
  reg [16:0] setup_a;
  reg [15:0] setup_b;
  wire [4:0] capture_index;

  // The low product bits fall below every result
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] setup_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [21:0] setup_k_wide;
  wire [3:0] setup_index;

  // Issue
  wire band_ok;
  wire band_wait;
  wire throttle_ok;
  wire [UNITS-1:0] phase_used[0:PHASE_SLOTS-1];
  wire [AMV_VIEW_ID_W-1:0] phase_view[0:PHASE_SLOTS-1][0:UNITS-1];
  wire [VIEW_K_TABLE_W-1:0] view_k_table;
  wire [UNITS-1:0] job_mask;
  reg credit_ok;
  reg token_ok;
  reg all_credits;
  wire pixel_issue;
  wire token_issue;
  wire last_phase;
  wire row_end;
  wire [UNITS-1:0] issue_mask;
  wire [ACC_W-1:0] panel_y_next;
  wire [AMV_VIEW_Y_W-1:0] gy_cell;
  wire [AMV_PANEL_Y_W-1:0] py_row;
  wire [AMV_PANEL_Y_W-1:0] py_next;

  // Pipeline
  reg [UNITS-1:0] mask_pipe[1:VALID_DEPTH];
  reg [ACC_W-1:0] grid_x_s1;
  reg [FRAC_W-1:0] frac_y_s1;
  reg source_s1;
  reg [SIDE_W-1:0] side_s1;
  wire [AMV_VIEW_X_W-1:0] gx_cell_s1;
  wire [AMV_GRID_X_W-1:0] cell_col_s1;
  wire [FRAC_W-1:0] frac_x_s1;
  reg [FRAC_W-1:0] frac_x_s2;
  reg [FRAC_W-1:0] frac_y_s2;
  reg [FRAC_W-1:0] frac_x_s3;
  reg [FRAC_W-1:0] frac_y_s3;
  wire [AMV_WARP_BAND_W-1:0] band_s3;
  wire [SIDE_W-1:0] side_s17;
  wire [AMV_WARP_DISP_W-1:0] disp_x_s17;
  wire [AMV_WARP_DISP_W-1:0] disp_y_s17;
  wire [AMV_WARP_GRAD_W-1:0] grad_xu_s17;
  wire [AMV_WARP_GRAD_W-1:0] grad_xv_s17;
  wire [AMV_WARP_GRAD_W-1:0] grad_yu_s17;
  wire [AMV_WARP_GRAD_W-1:0] grad_yv_s17;
  wire [UNITS*AMV_VIEW_ID_W-1:0] views_s17;
  wire [UNITS*K_W-1:0] k_s17;
  wire source_s17;
  wire [ACC_W-1:0] pos_u_s17;
  wire [ACC_W-1:0] pos_v_s17;
  wire [AMV_PIXEL_W-1:0] rgb_s17;
  wire [AMV_PIXEL_W-1:0] tex_rgb;
  wire token_s17;
  wire [AMV_PANEL_Y_W-1:0] token_row_s17;
  wire [UNITS*AMV_SPLAT_W-1:0] lane_splat;

  // Credits keep every FIFO from filling, so its ready is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UNITS-1:0] fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fetch
  wire wf_busy;
  wire wf_band_ready;
  wire [AMV_GRID_Y_W-1:0] wf_band_row;
  wire [UNITS*AMV_VIEW_ID_W-1:0] issue_views;
  wire [UNITS*K_W-1:0] issue_k;

  integer unit;
  integer view;
  integer stage;
  integer src;
  integer slot;
  integer filled;
  integer most;

  // Read the frame fields
  assign cfg_width = wi_set[32*AMV_WORD_IN_SIZE+AMV_IN_SIZE_W_LSB+:AMV_VIEW_X_W];
  assign cfg_height = wi_set[32*AMV_WORD_IN_SIZE+AMV_IN_SIZE_H_LSB+:AMV_VIEW_Y_W];
  assign cfg_grid_w = wi_set[32*AMV_WORD_GRID_SIZE+AMV_GRID_SIZE_COLS_LSB+:AMV_GRID_X_W];
  assign cfg_grid_h = wi_set[32*AMV_WORD_GRID_SIZE+AMV_GRID_SIZE_ROWS_LSB+:AMV_GRID_Y_W];
  assign cfg_recip_x = wi_set[32*WORD_GRID_RECIP+:16];
  assign cfg_recip_y = wi_set[32*WORD_GRID_RECIP+16+:16];
  assign cfg_views = wi_set[32*AMV_WORD_VIEW_CFG+AMV_VIEW_CFG_COUNT_LSB+:AMV_VIEW_CFG_COUNT_W];
  assign cfg_baseline = wi_set[32*AMV_WORD_VIEW_CFG+16+:16];
  assign cfg_scale_x = wi_set[32*AMV_WORD_PANEL_STEP+:16];
  assign cfg_scale_y = wi_set[32*AMV_WORD_PANEL_STEP+AMV_PANEL_STEP_Y_LSB+:AMV_PANEL_STEP_Y_W];
  assign cfg_margin = wi_set[32*AMV_WORD_OUT_DELAY+AMV_OUT_DELAY_MARGIN_LSB+:AMV_OUT_DELAY_FIELD_W];

  genvar gv;
  genvar gu;
  generate
    for (gv = 0; gv < AMV_VIEWS_MAX; gv = gv + 1) begin : g_source
      assign cfg_source[gv]   = wi_set[32*(WORD_VIEW_K0+gv)+16];
      assign cfg_position[gv] = wi_set[32*(WORD_VIEW_K0+gv)+:16];
    end
  endgenerate

  // Register the terms of the row walk and the clamps. The copies run a cycle behind the set,
  // which keeps the set's input paths off the fetch column and the walk's adders. The set holds
  // from before the start until the done, and the copies are first read late in the setup.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_col_last <= {AMV_GRID_X_W{1'b0}};
      grid_row_last <= {AMV_GRID_Y_W{1'b0}};
      view_col_last <= {AMV_VIEW_X_W{1'b0}};
      view_row_last <= {AMV_VIEW_Y_W{1'b0}};
      walk_recip_x  <= 16'd0;
      walk_recip_y  <= 16'd0;
      walk_scale_x  <= 16'd0;
      walk_scale_y  <= 16'd0;
    end else begin
      grid_col_last <= cfg_grid_w - 8'd2;
      grid_row_last <= cfg_grid_h - 7'd2;
      view_col_last <= cfg_width - 11'd1;
      view_row_last <= cfg_height - 11'd1;
      walk_recip_x  <= cfg_recip_x;
      walk_recip_y  <= cfg_recip_y;
      walk_scale_x  <= cfg_scale_x;
      walk_scale_y  <= cfg_scale_y;
    end
  end

  // Choose the setup product: view factors, step constants, last band row
  assign setup_index = setup_count[3:0];

  always @(posedge clk) begin
    setup_a <= 17'd0;
    setup_b <= cfg_baseline;
    if (setup_index <= SETUP_K_LAST[3:0]) begin
      if (cfg_source[setup_index]) begin
        setup_a <= 17'd4096 - {cfg_position[setup_index][15], cfg_position[setup_index]};
      end else begin
        setup_a <= {cfg_position[setup_index][15], cfg_position[setup_index]};
      end
    end else begin
      case (setup_index)
        4'd9: begin
          setup_a <= {1'b0, cfg_recip_x};
          setup_b <= cfg_scale_x;
        end
        4'd10: begin
          setup_a <= {1'b0, cfg_recip_y};
          setup_b <= cfg_scale_x;
        end
        4'd11: begin
          setup_a <= {1'b0, cfg_recip_x};
          setup_b <= cfg_scale_y;
        end
        4'd12: begin
          setup_a <= {1'b0, cfg_recip_y};
          setup_b <= cfg_scale_y;
        end
        default: begin
          setup_a <= {6'd0, cfg_height - 11'd1};
          setup_b <= cfg_recip_y;
        end
      endcase
    end
  end

  amv_ewa_mul #(
      .A_W(17),
      .B_W(16),
      .A_SIGNED(1),
      .B_SIGNED(0)
  ) u_setup_mul (
      .clk    (clk),
      .en     (1'b1),
      .a      (setup_a),
      .b      (setup_b),
      .product(setup_product)
  );

  assign setup_k_wide  = setup_product[32:11];
  assign capture_index = setup_count - 5'd4;

  // Capture each product four cycles after its step
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (view = 0; view < AMV_VIEWS_MAX; view = view + 1) begin
        view_k[view] <= {K_W{1'b0}};
      end
      step_xu   <= {STEP_W{1'b0}};
      step_xv   <= {STEP_W{1'b0}};
      step_yu   <= {STEP_W{1'b0}};
      step_yv   <= {STEP_W{1'b0}};
      band_last <= {AMV_GRID_Y_W{1'b0}};
    end else if ((state == ST_SETUP) && (setup_count >= 5'd4)) begin
      case (capture_index)
        5'd9:  step_xu <= setup_product[31:12];
        5'd10: step_xv <= setup_product[31:12];
        5'd11: step_yu <= setup_product[31:12];
        5'd12: step_yv <= setup_product[31:12];
        5'd13: begin
          if (setup_product[32:16] > {10'd0, grid_row_last}) begin
            band_last <= grid_row_last;
          end else begin
            band_last <= setup_product[22:16];
          end
        end
        default: begin
          if ($signed(setup_k_wide) > 22'sd32767) begin
            view_k[capture_index[3:0]] <= 16'h7FFF;
          end else if ($signed(setup_k_wide) < -22'sd32768) begin
            view_k[capture_index[3:0]] <= 16'h8000;
          end else begin
            view_k[capture_index[3:0]] <= setup_k_wide[15:0];
          end
        end
      endcase
    end
  end

  // List each unit's views per source view, packed into phases
  always @(*) begin
    for (src = 0; src < 2; src = src + 1) begin
      most = 0;
      for (slot = 0; slot < PHASES; slot = slot + 1) begin
        table_used[src][slot] = {UNITS{1'b0}};
        for (unit = 0; unit < UNITS; unit = unit + 1) begin
          table_view[src][slot][unit] = {AMV_VIEW_ID_W{1'b0}};
        end
      end
      for (unit = 0; unit < UNITS; unit = unit + 1) begin
        filled = 0;
        for (view = unit; view < AMV_VIEWS_MAX; view = view + UNITS) begin
          if ((view < cfg_views) && (cfg_source[view] == src[0])) begin
            table_used[src][filled][unit] = 1'b1;
            table_view[src][filled][unit] = view[AMV_VIEW_ID_W-1:0];
            filled = filled + 1;
          end
        end
        if (filled > most) begin
          most = filled;
        end
      end
      table_count[src] = most[1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (src = 0; src < 2; src = src + 1) begin
        phase_count[src] <= 2'd0;
        for (slot = 0; slot < PHASES; slot = slot + 1) begin
          slot_used[src][slot] <= {UNITS{1'b0}};
          for (unit = 0; unit < UNITS; unit = unit + 1) begin
            slot_view[src][slot][unit] <= {AMV_VIEW_ID_W{1'b0}};
          end
        end
      end
    end else if (state == ST_SETUP) begin
      for (src = 0; src < 2; src = src + 1) begin
        phase_count[src] <= table_count[src];
        for (slot = 0; slot < PHASES; slot = slot + 1) begin
          slot_used[src][slot] <= table_used[src][slot];
          for (unit = 0; unit < UNITS; unit = unit + 1) begin
            slot_view[src][slot][unit] <= table_view[src][slot][unit];
          end
        end
      end
    end
  end

  // Check the band and the window throttle
  assign band_ok = ~warp_valid | (wf_band_ready & (wf_band_row == cell_row));
  assign band_wait = (state == ST_ROW_WAIT) & warp_valid;
  assign throttle_ok = {1'b0, row_nominal} + {7'd0, cfg_margin} < {1'b0, wi_retire_row} + 13'd48;

  // Pad the phase slots of the source to every phase index so that no read passes their end
  generate
    for (gv = 0; gv < PHASE_SLOTS; gv = gv + 1) begin : g_phase
      if (gv < PHASES) begin : g_slot
        assign phase_used[gv] = slot_used[source][gv];
        for (gu = 0; gu < UNITS; gu = gu + 1) begin : g_unit
          assign phase_view[gv][gu] = slot_view[source][gv][gu];
        end
      end else begin : g_pad
        assign phase_used[gv] = {UNITS{1'b0}};
        for (gu = 0; gu < UNITS; gu = gu + 1) begin : g_unit
          assign phase_view[gv][gu] = {AMV_VIEW_ID_W{1'b0}};
        end
      end
    end
  endgenerate

  // Check the credits of the units that take a job
  assign job_mask = phase_used[phase];
  assign last_phase = (phase_count[source] == 2'd0) | (phase == phase_count[source] - 2'd1);
  assign row_end = column == view_col_last;

  always @(*) begin
    credit_ok = 1'b1;
    token_ok = 1'b1;
    all_credits = 1'b1;
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      if (credit[unit] == {CREDIT_W{1'b0}}) begin
        credit_ok = credit_ok & ~job_mask[unit];
        token_ok  = 1'b0;
      end
      if (credit[unit] != FIFO_DEPTH[CREDIT_W-1:0]) begin
        all_credits = 1'b0;
      end
    end
  end

  assign tex_rgb = tex_data[AMV_PIXEL_W-1:0];
  assign pixel_issue = (state == ST_PIXELS) & tex_valid & credit_ok & ~wi_abort;
  assign token_issue = (state == ST_TOKEN) & token_ok;
  assign tex_ready = pixel_issue & last_phase;

  // Walk rows, source views, pixels and phases
  assign gy_cell = grid_y[ACC_W-1:16];
  assign py_row = panel_y[ACC_W-1:12] > {3'd0, ROW_CAP} ? ROW_CAP : panel_y[23:12];
  assign panel_y_next = panel_y + {11'd0, walk_scale_y};
  assign py_next = panel_y_next[ACC_W-1:12] > {3'd0, ROW_CAP} ? ROW_CAP : panel_y_next[23:12];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      warp_valid <= 1'b0;
      warp_slot <= 2'd0;
      setup_count <= 5'd0;
      row <= {AMV_VIEW_Y_W{1'b0}};
      source <= 1'b0;
      column <= {AMV_VIEW_X_W{1'b0}};
      phase <= 2'd0;
      grid_x <= {ACC_W{1'b0}};
      grid_y <= {ACC_W{1'b0}};
      panel_x <= {ACC_W{1'b0}};
      panel_y <= {ACC_W{1'b0}};
      cell_row <= {AMV_GRID_Y_W{1'b0}};
      frac_y <= {FRAC_W{1'b0}};
      row_nominal <= {AMV_PANEL_Y_W{1'b0}};
      token_row <= {AMV_PANEL_Y_W{1'b0}};
      fetch_start <= 1'b0;
      wi_done <= 1'b0;
    end else begin
      fetch_start <= 1'b0;
      wi_done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (wi_start) begin
            state <= ST_SETUP;
            warp_valid <= wi_warp_valid;
            warp_slot <= wi_warp_slot;
            setup_count <= 5'd0;
          end
        end
        ST_SETUP: begin
          setup_count <= setup_count + 5'd1;
          if (setup_count == SETUP_LAST[4:0]) begin
            state <= ST_ROW_CALC;
            fetch_start <= warp_valid;
            row <= {AMV_VIEW_Y_W{1'b0}};
            grid_y <= {ACC_W{1'b0}};
            panel_y <= {ACC_W{1'b0}};
          end
        end
        ST_ROW_CALC: begin
          state <= ST_ROW_WAIT;
          if (gy_cell > {4'd0, grid_row_last}) begin
            cell_row <= grid_row_last;
            frac_y   <= 17'h1_0000;
          end else begin
            cell_row <= gy_cell[AMV_GRID_Y_W-1:0];
            frac_y   <= {1'b0, grid_y[15:0]};
          end
          row_nominal <= py_row;
          token_row   <= (row == view_row_last) ? ROW_END : py_next;
        end
        ST_ROW_WAIT: begin
          if (band_ok & throttle_ok) begin
            state   <= ST_PIXELS;
            source  <= 1'b0;
            column  <= {AMV_VIEW_X_W{1'b0}};
            phase   <= 2'd0;
            grid_x  <= {ACC_W{1'b0}};
            panel_x <= {ACC_W{1'b0}};
          end
        end
        ST_PIXELS: begin
          if (pixel_issue) begin
            if (!last_phase) begin
              phase <= phase + 2'd1;
            end else begin
              phase <= 2'd0;
              if (row_end) begin
                column  <= {AMV_VIEW_X_W{1'b0}};
                grid_x  <= {ACC_W{1'b0}};
                panel_x <= {ACC_W{1'b0}};
                if (source) begin
                  state <= ST_TOKEN;
                end else begin
                  source <= 1'b1;
                end
              end else begin
                column  <= column + 11'd1;
                grid_x  <= grid_x + {11'd0, walk_recip_x};
                panel_x <= panel_x + {11'd0, walk_scale_x};
              end
            end
          end
        end
        ST_TOKEN: begin
          if (token_issue) begin
            if (row == view_row_last) begin
              state <= ST_DRAIN;
            end else begin
              state <= ST_ROW_CALC;
              row <= row + 11'd1;
              grid_y <= grid_y + {11'd0, walk_recip_y};
              panel_y <= panel_y_next;
            end
          end
        end
        ST_DRAIN: begin
          if (all_credits & ~wf_busy) begin
            state   <= ST_IDLE;
            wi_done <= 1'b1;
          end
        end
        default: state <= ST_IDLE;
      endcase

      // End the frame at the next job boundary with the frame-end token
      if (wi_abort && (state == ST_ROW_CALC || state == ST_ROW_WAIT || state == ST_PIXELS)) begin
        state <= ST_TOKEN;
        row <= view_row_last;
        token_row <= ROW_END;
      end
    end
  end

  // Count the free places of each unit FIFO
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (unit = 0; unit < UNITS; unit = unit + 1) begin
        credit[unit] <= FIFO_DEPTH[CREDIT_W-1:0];
      end
    end else begin
      for (unit = 0; unit < UNITS; unit = unit + 1) begin
        if (issue_mask[unit] & ~(splat_valid[unit] & splat_ready[unit])) begin
          credit[unit] <= credit[unit] - 1'b1;
        end else if (~issue_mask[unit] & splat_valid[unit] & splat_ready[unit]) begin
          credit[unit] <= credit[unit] + 1'b1;
        end
      end
    end
  end

  // Look up the view and its factor for every unit
  assign issue_mask = token_issue ? {UNITS{1'b1}} : (pixel_issue ? job_mask : {UNITS{1'b0}});

  // Pad the view factors to every view index so that no read passes their end
  generate
    for (gv = 0; gv < VIEW_K_ENTRIES; gv = gv + 1) begin : g_view_k
      if (gv < AMV_VIEWS_MAX) begin : g_view
        assign view_k_table[gv*K_W+:K_W] = view_k[gv];
      end else begin : g_pad
        assign view_k_table[gv*K_W+:K_W] = {K_W{1'b0}};
      end
    end
  endgenerate

  generate
    for (gv = 0; gv < UNITS; gv = gv + 1) begin : g_issue
      assign issue_views[gv*AMV_VIEW_ID_W+:AMV_VIEW_ID_W] = phase_view[phase][gv];
      assign issue_k[gv*K_W+:K_W] = view_k_table[phase_view[phase][gv]*K_W+:K_W];
    end
  endgenerate

  // Carry the job masks; every other stage register holds data only
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= VALID_DEPTH; stage = stage + 1) begin
        mask_pipe[stage] <= {UNITS{1'b0}};
      end
    end else begin
      mask_pipe[1] <= issue_mask;
      for (stage = 2; stage <= VALID_DEPTH; stage = stage + 1) begin
        mask_pipe[stage] <= mask_pipe[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    grid_x_s1 <= grid_x;
    frac_y_s1 <= frac_y;
    source_s1 <= source;
    side_s1   <= {token_row, token_issue, tex_rgb, panel_y, panel_x, source, issue_k, issue_views};
  end

  // Find the cell column and read its band words
  assign gx_cell_s1 = grid_x_s1[ACC_W-1:16];
  assign cell_col_s1 = (gx_cell_s1 > {3'd0, grid_col_last}) ? grid_col_last : gx_cell_s1[AMV_GRID_X_W-1:0];
  assign frac_x_s1 = (gx_cell_s1 > {3'd0, grid_col_last}) ? 17'h1_0000 : {1'b0, grid_x_s1[15:0]};

  always @(posedge clk) begin
    frac_x_s2 <= frac_x_s1;
    frac_y_s2 <= frac_y_s1;
    frac_x_s3 <= frac_x_s2;
    frac_y_s3 <= frac_y_s2;
  end

  amv_warp_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .wf_start       (fetch_start),
      .wf_abort       (wi_abort),
      .wf_slot        (warp_slot),
      .wf_scratch     (wi_scratch),
      .wf_grid_w      (cfg_grid_w),
      .wf_row_last    (band_last),
      .wf_busy        (wf_busy),
      .wf_band_ready  (wf_band_ready),
      .wf_band_row    (wf_band_row),
      .wf_band_wait   (band_wait),
      .wf_band_want   (cell_row),
      .wf_rd_en       (|mask_pipe[1]),
      .wf_rd_col      (cell_col_s1),
      .wf_rd_view     (source_s1),
      .wf_rd_data     (band_s3),
      .rd_arvalid     (rd_arvalid),
      .rd_arready     (rd_arready),
      .rd_araddr      (rd_araddr),
      .rd_arlen       (rd_arlen),
      .rd_rvalid      (rd_rvalid),
      .rd_rdata       (rd_rdata),
      .rd_rresp       (rd_rresp),
      .rd_rlast       (rd_rlast)
  );

  // Upsample both displacement axes
  amv_warp_axis u_axis_x (
      .clk      (clk),
      .wa_left  (band_s3[0*AMV_WARP_PAIR_W+:AMV_WARP_PAIR_W]),
      .wa_right (band_s3[1*AMV_WARP_PAIR_W+:AMV_WARP_PAIR_W]),
      .wa_zero  (~warp_valid),
      .wa_fx    (frac_x_s3),
      .wa_fy    (frac_y_s3),
      .wa_step_u(step_xu),
      .wa_step_v(step_xv),
      .wa_scale (cfg_scale_x),
      .wa_disp  (disp_x_s17),
      .wa_grad_u(grad_xu_s17),
      .wa_grad_v(grad_xv_s17)
  );

  amv_warp_axis u_axis_y (
      .clk      (clk),
      .wa_left  (band_s3[2*AMV_WARP_PAIR_W+:AMV_WARP_PAIR_W]),
      .wa_right (band_s3[3*AMV_WARP_PAIR_W+:AMV_WARP_PAIR_W]),
      .wa_zero  (~warp_valid),
      .wa_fx    (frac_x_s3),
      .wa_fy    (frac_y_s3),
      .wa_step_u(step_yu),
      .wa_step_v(step_yv),
      .wa_scale (cfg_scale_y),
      .wa_disp  (disp_y_s17),
      .wa_grad_u(grad_yu_s17),
      .wa_grad_v(grad_yv_s17)
  );

  amv_render_delay #(
      .WIDTH(SIDE_W),
      .DEPTH(2 + AXIS_LATENCY)
  ) u_side_delay (
      .clk(clk),
      .en (1'b1),
      .d  (side_s1),
      .q  (side_s17)
  );

  assign {token_row_s17, token_s17, rgb_s17, pos_v_s17, pos_u_s17, source_s17, k_s17, views_s17} = side_s17;

  // Place every view in the panel, one lane per unit
  generate
    for (gv = 0; gv < UNITS; gv = gv + 1) begin : g_lane
      amv_warp_view u_view (
          .clk         (clk),
          .wv_k        (k_s17[gv*K_W+:K_W]),
          .wv_disp_x   (disp_x_s17),
          .wv_disp_y   (disp_y_s17),
          .wv_grad_xu  (grad_xu_s17),
          .wv_grad_xv  (grad_xv_s17),
          .wv_grad_yu  (grad_yu_s17),
          .wv_grad_yv  (grad_yv_s17),
          .wv_pos_u    (pos_u_s17),
          .wv_pos_v    (pos_v_s17),
          .wv_scale_x  (cfg_scale_x),
          .wv_scale_y  (cfg_scale_y),
          .wv_rgb      (rgb_s17),
          .wv_view     (views_s17[gv*AMV_VIEW_ID_W+:AMV_VIEW_ID_W]),
          .wv_source   (source_s17),
          .wv_token    (token_s17),
          .wv_token_row(token_row_s17),
          .wv_splat    (lane_splat[gv*AMV_SPLAT_W+:AMV_SPLAT_W])
      );

      /* verilator lint_off PINCONNECTEMPTY */
      amv_sync_fifo #(
          .WIDTH (AMV_SPLAT_W),
          .DEPTH (FIFO_DEPTH),
          .ADDR_W(FIFO_ADDR_W)
      ) u_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (mask_pipe[VALID_DEPTH][gv]),
          .in_ready (fifo_in_ready[gv]),
          .in_data  (lane_splat[gv*AMV_SPLAT_W+:AMV_SPLAT_W]),
          .out_valid(splat_valid[gv]),
          .out_ready(splat_ready[gv]),
          .out_data (splat_data[gv*AMV_SPLAT_W+:AMV_SPLAT_W]),
          .level    ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

endmodule
