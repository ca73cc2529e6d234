// Feature unit
module amv_features (
    clk,
    rst_n,
    cfg_small,
    cfg_threshold,
    cfg_cap,
    pix_valid,
    pix_ready,
    pix_data,
    feat_valid,
    feat_ready,
    feat_data
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_small;
  input wire [AMV_FEAT_SCORE_W-1:0] cfg_threshold;
  input wire [AMV_TILE_CAP_W-1:0] cfg_cap;
  input wire pix_valid;
  output wire pix_ready;
  input wire [AMV_APIX_W-1:0] pix_data;
  output wire feat_valid;
  input wire feat_ready;
  output wire [AMV_FEAT_W-1:0] feat_data;

  localparam integer LUMA_W = 8;
  localparam integer LINES = 4;
  localparam integer LINE_ADDR_W = 10;
  localparam integer POS_W = 19;
  localparam integer DESC_COLUMN_W = 32;
  localparam integer CORNER_LATENCY = 10;
  localparam integer NMS_LATENCY = 4;
  localparam integer DESC_LATENCY = 4;
  localparam integer ALIGN = CORNER_LATENCY + NMS_LATENCY - DESC_LATENCY;

  integer                        stage;

  reg                            running;
  reg                            synced;
  reg     [     AMV_ANA_X_W-1:0] x_count;
  reg     [     AMV_ANA_Y_W-1:0] y_count      [    0:1];
  reg                            valid_p0;
  reg     [           POS_W-1:0] pos_p0;
  reg     [          LUMA_W-1:0] luma_p0;
  reg     [             ALIGN:1] align_valid;
  reg     [           POS_W-1:0] align_pos    [1:ALIGN];
  reg     [   DESC_COLUMN_W-1:0] align_column [1:ALIGN];

  wire                           en;
  wire                           accept;
  wire                           pix_view;
  wire                           pix_sof;
  wire                           pix_eol;
  wire                           take;
  wire    [     AMV_ANA_X_W-1:0] pix_x;
  wire    [     AMV_ANA_Y_W-1:0] pix_y;
  wire    [    LINES*LUMA_W-1:0] line_rd_data;
  wire    [        5*LUMA_W-1:0] column;
  wire    [  AMV_ANA_SIZE_W-1:0] width;
  wire    [  AMV_ANA_SIZE_W-1:0] height;

  wire                           corner_valid;
  wire    [     AMV_ANA_X_W-1:0] corner_x;
  wire    [     AMV_ANA_Y_W-1:0] corner_y;
  wire                           corner_view;
  wire    [AMV_FEAT_SCORE_W-1:0] corner_score;
  wire                           nms_valid;
  wire    [     AMV_ANA_X_W-1:0] nms_x;
  wire    [     AMV_ANA_Y_W-1:0] nms_y;
  wire                           nms_view;
  wire    [AMV_FEAT_SCORE_W-1:0] nms_score;
  wire    [      AMV_DESC_W-1:0] descriptor;

  assign width = cfg_small ? 10'd256 : 10'd512;
  assign height = cfg_small ? 10'd144 : 10'd288;

  // Ready only out of reset and while the beat pipeline moves
  assign pix_ready = running & en;
  assign accept = pix_valid & pix_ready;
  assign pix_view = pix_data[AMV_APIX_VIEW_BIT];
  assign pix_sof = pix_data[AMV_APIX_SOF_BIT];
  assign pix_eol = pix_data[AMV_APIX_EOL_BIT];

  // Count positions; after a reset, wait for a start of frame
  assign take = accept & (synced | pix_sof);
  assign pix_x = pix_sof ? 9'd0 : x_count;
  assign pix_y = pix_sof ? 9'd0 : y_count[pix_view];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      synced <= 1'b0;
      x_count <= 9'd0;
      y_count[0] <= 9'd0;
      y_count[1] <= 9'd0;
    end else begin
      running <= 1'b1;
      if (take) begin
        synced <= 1'b1;
        x_count <= pix_eol ? 9'd0 : pix_x + 9'd1;
        y_count[pix_view] <= pix_eol ? pix_y + 9'd1 : pix_y;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p0 <= 1'b0;
    end else if (en) begin
      valid_p0 <= take;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      pos_p0  <= {pix_view, pix_y, pix_x};
      luma_p0 <= pix_data[AMV_APIX_LUMA_LSB+:LUMA_W];
    end
  end

  // Four previous lines per view, the newest in the low byte
  amv_ram_1r1w #(
      .WIDTH (LINES * LUMA_W),
      .DEPTH (1 << LINE_ADDR_W),
      .ADDR_W(LINE_ADDR_W)
  ) u_luma_lines (
      .clk    (clk),
      .wr_en  (en & valid_p0),
      .wr_addr({pos_p0[18], pos_p0[8:0]}),
      .wr_data({line_rd_data[(LINES-1)*LUMA_W-1:0], luma_p0}),
      .rd_en  (en & take),
      .rd_addr({pix_view, pix_x}),
      .rd_data(line_rd_data)
  );

  // Column of lines y - 4 .. y, oldest in the low byte
  assign column = {
    luma_p0,
    line_rd_data[LUMA_W-1:0],
    line_rd_data[2*LUMA_W-1:LUMA_W],
    line_rd_data[3*LUMA_W-1:2*LUMA_W],
    line_rd_data[4*LUMA_W-1:3*LUMA_W]
  };

  amv_corner u_corner (
      .clk       (clk),
      .rst_n     (rst_n),
      .en        (en),
      .cfg_width (width),
      .cfg_height(height),
      .in_valid  (valid_p0),
      .in_x      (pos_p0[8:0]),
      .in_y      (pos_p0[17:9]),
      .in_view   (pos_p0[18]),
      .in_column (column),
      .out_valid (corner_valid),
      .out_x     (corner_x),
      .out_y     (corner_y),
      .out_view  (corner_view),
      .out_score (corner_score)
  );

  amv_nms u_nms (
      .clk          (clk),
      .rst_n        (rst_n),
      .en           (en),
      .cfg_threshold(cfg_threshold),
      .in_valid     (corner_valid),
      .in_x         (corner_x),
      .in_y         (corner_y),
      .in_view      (corner_view),
      .in_score     (corner_score),
      .out_valid    (nms_valid),
      .out_x        (nms_x),
      .out_y        (nms_y),
      .out_view     (nms_view),
      .out_score    (nms_score)
  );

  // Delay the descriptor input to meet the score at the tile cap
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid <= {ALIGN{1'b0}};
    end else if (en) begin
      align_valid <= {align_valid[ALIGN-1:1], valid_p0};
    end
  end

  always @(posedge clk) begin
    if (en) begin
      align_pos[1] <= pos_p0;
      align_column[1] <= column[5*LUMA_W-1:LUMA_W];
      for (stage = 2; stage <= ALIGN; stage = stage + 1) begin
        align_pos[stage] <= align_pos[stage-1];
        align_column[stage] <= align_column[stage-1];
      end
    end
  end

  amv_wh_desc u_wh_desc (
      .clk           (clk),
      .rst_n         (rst_n),
      .en            (en),
      .in_valid      (align_valid[ALIGN]),
      .in_x          (align_pos[ALIGN][8:0]),
      .in_y          (align_pos[ALIGN][17:9]),
      .in_view       (align_pos[ALIGN][18]),
      .in_column     (align_column[ALIGN]),
      .out_descriptor(descriptor)
  );

  amv_tile_cap u_tile_cap (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_small    (cfg_small),
      .cfg_cap      (cfg_cap),
      .en           (en),
      .in_valid     (nms_valid),
      .in_x         (nms_x),
      .in_y         (nms_y),
      .in_view      (nms_view),
      .in_score     (nms_score),
      .in_descriptor(descriptor),
      .feat_valid   (feat_valid),
      .feat_ready   (feat_ready),
      .feat_data    (feat_data)
  );

endmodule
