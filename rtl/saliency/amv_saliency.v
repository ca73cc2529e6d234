// Saliency and edge unit
module amv_saliency (
    clk,
    rst_n,
    sal_start,
    sal_small,
    sal_step_x,
    sal_step_y,
    sal_grid_cols,
    sal_grid_rows,
    sal_grid_step_x,
    sal_grid_step_y,
    sal_set,
    sal_done,
    sal_busy,
    apix_valid,
    apix_ready,
    apix_data,
    map_wr_valid,
    map_wr_ready,
    map_wr_set,
    map_wr_view,
    map_wr_vertex,
    map_wr_saliency,
    map_wr_edge
);

  `include "amv_if.vh"
  `include "amv_sizes.vh"

  localparam integer STEP_W = 16;

  input wire clk;
  input wire rst_n;
  input wire sal_start;
  input wire sal_small;
  input wire [STEP_W-1:0] sal_step_x;
  input wire [STEP_W-1:0] sal_step_y;
  input wire [AMV_GRID_X_W-1:0] sal_grid_cols;
  input wire [AMV_GRID_Y_W-1:0] sal_grid_rows;
  input wire [STEP_W-1:0] sal_grid_step_x;
  input wire [STEP_W-1:0] sal_grid_step_y;
  input wire sal_set;
  output reg sal_done;
  output reg sal_busy;
  input wire apix_valid;
  output wire apix_ready;
  input wire [AMV_APIX_W-1:0] apix_data;
  output wire map_wr_valid;
  input wire map_wr_ready;
  output wire map_wr_set;
  output wire map_wr_view;
  output wire [AMV_VERTEX_W-1:0] map_wr_vertex;
  output wire [AMV_MAP_W-1:0] map_wr_saliency;
  output wire [AMV_MAP_W-1:0] map_wr_edge;

  localparam integer COL_W = 9;
  localparam [9:0] RING_LINES = 10'd32;
  localparam integer RING_ADDR_W = 15;
  localparam integer PIXEL_W = 32;
  localparam integer VIEWS = 2;

  reg              cfg_small;
  wire [COL_W-1:0] width_last;
  wire [COL_W-1:0] image_h;

  assign width_last = cfg_small ? 9'd255 : 9'd511;
  assign image_h = cfg_small ? 9'd144 : 9'd288;

  // Frame control: done once the stripes and both samplers have finished
  wire             stripe_busy;
  wire             stripe_done;
  wire [VIEWS-1:0] sample_busy;
  wire [VIEWS-1:0] sample_done;
  reg              stripes_ended;
  reg  [VIEWS-1:0] samples_ended;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sal_busy      <= 1'b0;
      sal_done      <= 1'b0;
      cfg_small     <= 1'b0;
      stripes_ended <= 1'b0;
      samples_ended <= {VIEWS{1'b0}};
    end else begin
      sal_done <= 1'b0;
      if (sal_start && !sal_busy) begin
        sal_busy      <= 1'b1;
        cfg_small     <= sal_small;
        stripes_ended <= 1'b0;
        samples_ended <= {VIEWS{1'b0}};
      end else if (sal_busy) begin
        if (stripe_done) begin
          stripes_ended <= 1'b1;
        end
        samples_ended <= samples_ended | sample_done;
        if (stripes_ended && (&samples_ended)) begin
          sal_busy <= 1'b0;
          sal_done <= 1'b1;
        end
      end
    end
  end

  // Analysis pixels into the ring, left line b then right line b
  wire                   apix_take;
  reg  [      COL_W-1:0] apix_col;
  reg                    apix_view;
  reg  [      COL_W-1:0] apix_line;
  wire [      COL_W-1:0] ring_first_line;
  wire [        COL_W:0] ring_limit;
  wire                   ring_rd_en;
  wire [RING_ADDR_W-1:0] ring_rd_addr;
  wire [    PIXEL_W-1:0] ring_rd_data;
  wire                   ring_rd_valid;

  assign ring_limit = {1'b0, ring_first_line} + RING_LINES;
  assign apix_ready = sal_busy && (apix_line != image_h) && ({1'b0, apix_line} < ring_limit);
  assign apix_take  = apix_valid && apix_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apix_col  <= {COL_W{1'b0}};
      apix_view <= 1'b0;
      apix_line <= {COL_W{1'b0}};
    end else if (sal_start && !sal_busy) begin
      apix_col  <= {COL_W{1'b0}};
      apix_view <= 1'b0;
      apix_line <= {COL_W{1'b0}};
    end else if (apix_take) begin
      if (apix_col == width_last) begin
        apix_col  <= {COL_W{1'b0}};
        apix_view <= !apix_view;
        if (apix_view) begin
          apix_line <= apix_line + 1'b1;
        end
      end else begin
        apix_col <= apix_col + 1'b1;
      end
    end
  end

  amv_ram_tree #(
      .WIDTH      (PIXEL_W),
      .DEPTH      (VIEWS * RING_LINES * 512),
      .ADDR_W     (RING_ADDR_W),
      .GROUP_DEPTH(AMV_SAL_GROUP_DEPTH),
      .LEVELS     (AMV_SAL_LEVELS)
  ) u_ring (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (apix_take),
      .wr_addr ({apix_view, apix_line[4:0], apix_col}),
      .wr_data (apix_data[PIXEL_W-1:0]),
      .rd_en   (ring_rd_en),
      .rd_addr (ring_rd_addr),
      .rd_data (ring_rd_data),
      .rd_valid(ring_rd_valid)
  );

  // Stripe transforms, Sobel and readout
  wire             stripe_out_valid;
  wire             stripe_out_ready;
  wire             stripe_out_view;
  wire [     19:0] stripe_out_value;
  wire [     12:0] stripe_out_edge;
  wire [VIEWS-1:0] box_in_ready;

  amv_qft_stripe u_stripe (
      .clk            (clk),
      .rst_n          (rst_n),
      .qs_start       (sal_start && !sal_busy),
      .qs_small       (sal_small),
      .qs_busy        (stripe_busy),
      .qs_done        (stripe_done),
      .ring_lines     (apix_line),
      .ring_first_line(ring_first_line),
      .ring_rd_en     (ring_rd_en),
      .ring_rd_addr   (ring_rd_addr),
      .ring_rd_data   (ring_rd_data),
      .out_valid      (stripe_out_valid),
      .out_ready      (stripe_out_ready),
      .out_view       (stripe_out_view),
      .out_value      (stripe_out_value),
      .out_edge       (stripe_out_edge)
  );

  assign stripe_out_ready = box_in_ready[stripe_out_view];

  // Box filter and sampler of each view
  wire [VIEWS-1:0] view_wr_valid;
  wire [VIEWS-1:0] view_wr_ready;
  wire [VIEWS-1:0] view_wr_set;
  wire [VIEWS-1:0] view_wr_view;
  wire [     14:0] view_wr_vertex  [0:VIEWS-1];
  wire [     15:0] view_wr_saliency[0:VIEWS-1];
  wire [     15:0] view_wr_edge    [0:VIEWS-1];

  genvar view;
  generate
    for (view = 0; view < VIEWS; view = view + 1) begin : g_view
      wire        box_out_valid;
      wire        box_out_ready;
      wire [26:0] box_out_sum;
      wire [12:0] box_out_edge;

      amv_box_filter u_box (
          .clk      (clk),
          .rst_n    (rst_n),
          .box_clear(sal_start && !sal_busy),
          .box_width(cfg_small ? 10'd256 : 10'd512),
          .in_valid (stripe_out_valid && (stripe_out_view == view)),
          .in_ready (box_in_ready[view]),
          .in_value (stripe_out_value),
          .in_edge  (stripe_out_edge),
          .out_valid(box_out_valid),
          .out_ready(box_out_ready),
          .out_sum  (box_out_sum),
          .out_edge (box_out_edge)
      );

      amv_grid_sample u_sample (
          .clk            (clk),
          .rst_n          (rst_n),
          .gs_start       (sal_start && !sal_busy),
          .gs_small       (sal_small),
          .gs_step_x      (sal_step_x),
          .gs_step_y      (sal_step_y),
          .gs_grid_cols   (sal_grid_cols),
          .gs_grid_rows   (sal_grid_rows),
          .gs_grid_step_x (sal_grid_step_x),
          .gs_grid_step_y (sal_grid_step_y),
          .gs_set         (sal_set),
          .gs_view        (view[0]),
          .gs_busy        (sample_busy[view]),
          .gs_done        (sample_done[view]),
          .in_valid       (box_out_valid),
          .in_ready       (box_out_ready),
          .in_sum         (box_out_sum),
          .in_edge        (box_out_edge),
          .map_wr_valid   (view_wr_valid[view]),
          .map_wr_ready   (view_wr_ready[view]),
          .map_wr_set     (view_wr_set[view]),
          .map_wr_view    (view_wr_view[view]),
          .map_wr_vertex  (view_wr_vertex[view]),
          .map_wr_saliency(view_wr_saliency[view]),
          .map_wr_edge    (view_wr_edge[view])
      );
    end
  endgenerate

  // Share the map store port, alternating between the views and holding a grant until taken
  reg  grant_locked;
  reg  grant_view_held;
  reg  priority_view;
  wire grant_view;

  assign grant_view = grant_locked ? grant_view_held :
      (&view_wr_valid) ? priority_view : view_wr_valid[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_locked    <= 1'b0;
      grant_view_held <= 1'b0;
      priority_view   <= 1'b0;
    end else begin
      grant_locked    <= map_wr_valid && !map_wr_ready;
      grant_view_held <= grant_view;
      if (map_wr_valid && map_wr_ready) begin
        priority_view <= !grant_view;
      end
    end
  end

  assign map_wr_valid = view_wr_valid[grant_view];
  assign view_wr_ready[0] = map_wr_ready && (grant_view == 1'b0);
  assign view_wr_ready[1] = map_wr_ready && (grant_view == 1'b1);
  assign map_wr_set = view_wr_set[grant_view];
  assign map_wr_view = view_wr_view[grant_view];
  assign map_wr_vertex = view_wr_vertex[grant_view];
  assign map_wr_saliency = view_wr_saliency[grant_view];
  assign map_wr_edge = view_wr_edge[grant_view];

  wire unused_top;
  assign unused_top = ^{stripe_busy, sample_busy, ring_rd_valid, apix_data[AMV_APIX_W-1:PIXEL_W]};

endmodule
