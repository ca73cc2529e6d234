// Analysis image scaler
module amv_scaler (
    clk,
    rst_n,
    cfg_view_w,
    cfg_view_h,
    cfg_small,
    cfg_step_x,
    cfg_step_y,
    cfg_grid_cols,
    cfg_grid_rows,
    cfg_recip_x,
    cfg_recip_y,
    sc_in_valid,
    sc_in_ready,
    sc_in_data,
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

  localparam integer UP_W = AMV_PIXEL_W + AMV_VIEW_X_W + AMV_VIEW_Y_W + 2;
  localparam integer STEP_W = 16;
  localparam integer ROW_COUNT_W = AMV_VIEW_Y_W + 1;
  localparam integer H_W = AMV_CHANNEL_W + 4;
  localparam integer RING_W = 3 * H_W;
  localparam integer RING_SLOTS = 3;
  localparam integer THUMB_W = AMV_LUMA_W + AMV_GRID_X_W + AMV_GRID_Y_W;

  input wire clk;
  input wire rst_n;
  input wire [AMV_VIEW_X_W-1:0] cfg_view_w;
  input wire [AMV_VIEW_Y_W-1:0] cfg_view_h;
  input wire cfg_small;
  input wire [STEP_W-1:0] cfg_step_x;
  input wire [STEP_W-1:0] cfg_step_y;
  input wire [AMV_GRID_X_W-1:0] cfg_grid_cols;
  input wire [AMV_GRID_Y_W-1:0] cfg_grid_rows;
  input wire [STEP_W-1:0] cfg_recip_x;
  input wire [STEP_W-1:0] cfg_recip_y;

  // Unpacked pixels from amv_unpack
  input wire sc_in_valid;
  output wire sc_in_ready;
  input wire [UP_W-1:0] sc_in_data;

  // Analysis stream
  output wire sc_pix_valid;
  input wire sc_pix_ready;
  output wire [AMV_APIX_W-1:0] sc_pix_data;

  // Thumbnail records
  output wire sc_thumb_valid;
  input wire sc_thumb_ready;
  output wire [THUMB_W-1:0] sc_thumb_data;

  output wire sc_done;

  wire [1:0] gate_free;
  wire [ROW_COUNT_W-1:0] gate_limit_left;
  wire [ROW_COUNT_W-1:0] gate_limit_right;
  wire out_idle;
  wire frame_start;
  wire [ROW_COUNT_W-1:0] rows_left;
  wire [ROW_COUNT_W-1:0] rows_right;
  wire ring_wr_en;
  wire ring_wr_view;
  wire [1:0] ring_wr_slot;
  wire [AMV_ANA_X_W-1:0] ring_wr_addr;
  wire [RING_W-1:0] ring_wr_data;
  wire [1:0] ring_rd_en;
  wire [AMV_ANA_X_W-1:0] ring_rd_addr;
  wire [2*RING_SLOTS*RING_W-1:0] ring_rd_data;

  amv_scaler_hpass u_hpass (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_view_w      (cfg_view_w),
      .cfg_view_h      (cfg_view_h),
      .cfg_small       (cfg_small),
      .cfg_step_x      (cfg_step_x),
      .sc_in_valid     (sc_in_valid),
      .sc_in_ready     (sc_in_ready),
      .sc_in_data      (sc_in_data),
      .gate_free       (gate_free),
      .gate_limit_left (gate_limit_left),
      .gate_limit_right(gate_limit_right),
      .out_idle        (out_idle),
      .frame_start     (frame_start),
      .rows_left       (rows_left),
      .rows_right      (rows_right),
      .ring_wr_en      (ring_wr_en),
      .ring_wr_view    (ring_wr_view),
      .ring_wr_slot    (ring_wr_slot),
      .ring_wr_addr    (ring_wr_addr),
      .ring_wr_data    (ring_wr_data)
  );

  // Ring of three rows per view, one RAM per row slot
  genvar view;
  genvar slot;
  generate
    for (view = 0; view < 2; view = view + 1) begin : g_view
      for (slot = 0; slot < RING_SLOTS; slot = slot + 1) begin : g_slot
        amv_ram_1r1w #(
            .WIDTH (RING_W),
            .DEPTH (AMV_ANA_W_MAX),
            .ADDR_W(AMV_ANA_X_W)
        ) u_ring (
            .clk    (clk),
            .wr_en  (ring_wr_en & (ring_wr_view == view) & (ring_wr_slot == slot)),
            .wr_addr(ring_wr_addr),
            .wr_data(ring_wr_data),
            .rd_en  (ring_rd_en[view]),
            .rd_addr(ring_rd_addr),
            .rd_data(ring_rd_data[(view*RING_SLOTS+slot)*RING_W+:RING_W])
        );
      end
    end
  endgenerate

  amv_scaler_vpass u_vpass (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_view_h      (cfg_view_h),
      .cfg_small       (cfg_small),
      .cfg_step_x      (cfg_step_x),
      .cfg_step_y      (cfg_step_y),
      .cfg_grid_cols   (cfg_grid_cols),
      .cfg_grid_rows   (cfg_grid_rows),
      .cfg_recip_x     (cfg_recip_x),
      .cfg_recip_y     (cfg_recip_y),
      .frame_start     (frame_start),
      .rows_left       (rows_left),
      .rows_right      (rows_right),
      .gate_free       (gate_free),
      .gate_limit_left (gate_limit_left),
      .gate_limit_right(gate_limit_right),
      .out_idle        (out_idle),
      .ring_rd_en      (ring_rd_en),
      .ring_rd_addr    (ring_rd_addr),
      .ring_rd_left    (ring_rd_data[0+:RING_SLOTS*RING_W]),
      .ring_rd_right   (ring_rd_data[RING_SLOTS*RING_W+:RING_SLOTS*RING_W]),
      .sc_pix_valid    (sc_pix_valid),
      .sc_pix_ready    (sc_pix_ready),
      .sc_pix_data     (sc_pix_data),
      .sc_thumb_valid  (sc_thumb_valid),
      .sc_thumb_ready  (sc_thumb_ready),
      .sc_thumb_data   (sc_thumb_data),
      .sc_done         (sc_done)
  );

endmodule
