// Sobel edge magnitude
module amv_sobel (
    clk,
    rst_n,
    sobel_clear,
    sobel_width,
    in_valid,
    in_ready,
    in_luma,
    out_valid,
    out_ready,
    out_edge
);

  `include "amv_sizes.vh"

  localparam integer LUMA_W = 8;
  localparam integer EDGE_W = 13;

  input wire clk;
  input wire rst_n;
  input wire sobel_clear;
  input wire [AMV_ANA_SIZE_W-1:0] sobel_width;
  input wire in_valid;
  output wire in_ready;
  input wire [LUMA_W-1:0] in_luma;
  output reg out_valid;
  input wire out_ready;
  output reg [EDGE_W-1:0] out_edge;

  localparam integer COL_W = 9;
  localparam integer GRAD_W = 12;

  wire                    enable;
  wire                    accept;
  reg                     tail_pending;
  reg        [ COL_W-1:0] column;
  reg        [       1:0] rows_seen;
  wire                    last_column;

  reg                     col_valid_s1;
  reg                     col_tail_s1;
  reg                     col_first_s1;
  reg                     col_output_s1;
  reg        [ COL_W-1:0] col_x_s1;
  reg        [LUMA_W-1:0] col_cur_s1;
  wire       [      15:0] line_rd_data;
  wire       [LUMA_W-1:0] col_top_s1;
  wire       [LUMA_W-1:0] col_mid_s1;

  reg        [LUMA_W-1:0] win_top       [0:1];
  reg        [LUMA_W-1:0] win_mid       [0:1];
  reg        [LUMA_W-1:0] win_bot       [0:1];
  wire       [LUMA_W-1:0] left_top;
  wire       [LUMA_W-1:0] left_mid;
  wire       [LUMA_W-1:0] left_bot;
  wire       [LUMA_W-1:0] right_top;
  wire       [LUMA_W-1:0] right_mid;
  wire       [LUMA_W-1:0] right_bot;
  wire                    emit_s1;

  reg                     grad_valid_s2;
  reg signed [GRAD_W-1:0] gx_s2;
  reg signed [GRAD_W-1:0] gy_s2;
  reg                     mag_valid_s3;
  reg        [GRAD_W-1:0] big_s3;
  reg        [GRAD_W-1:0] small_s3;
  wire       [GRAD_W-1:0] abs_x;
  wire       [GRAD_W-1:0] abs_y;
  wire       [      17:0] weighted;

  // Stall the whole pipeline while the output waits
  assign enable = !out_valid || out_ready;
  assign in_ready = enable && !tail_pending && !sobel_clear;
  assign accept = in_valid && in_ready;
  assign last_column = (column == sobel_width[COL_W-1:0] - 1'b1);

  // Count columns and rows, and add one cycle after each row for the mirrored last column
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column       <= {COL_W{1'b0}};
      rows_seen    <= 2'd0;
      tail_pending <= 1'b0;
    end else if (sobel_clear) begin
      column       <= {COL_W{1'b0}};
      rows_seen    <= 2'd0;
      tail_pending <= 1'b0;
    end else if (enable) begin
      if (tail_pending) begin
        tail_pending <= 1'b0;
        if (rows_seen != 2'd3) begin
          rows_seen <= rows_seen + 1'b1;
        end
      end else if (accept) begin
        if (last_column) begin
          column       <= {COL_W{1'b0}};
          tail_pending <= 1'b1;
        end else begin
          column <= column + 1'b1;
        end
      end
    end
  end

  // Read the two rows above
  amv_ram_1r1w #(
      .WIDTH (16),
      .DEPTH (512),
      .ADDR_W(COL_W)
  ) u_lines (
      .clk    (clk),
      .wr_en  (enable && col_valid_s1 && !col_tail_s1),
      .wr_addr(col_x_s1),
      .wr_data({col_mid_s1, col_cur_s1}),
      .rd_en  (enable && accept),
      .rd_addr(column),
      .rd_data(line_rd_data)
  );

  assign col_top_s1 = line_rd_data[15:8];
  assign col_mid_s1 = line_rd_data[7:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_valid_s1 <= 1'b0;
      col_tail_s1  <= 1'b0;
    end else if (sobel_clear) begin
      col_valid_s1 <= 1'b0;
      col_tail_s1  <= 1'b0;
    end else if (enable) begin
      col_valid_s1 <= accept || tail_pending;
      col_tail_s1  <= tail_pending;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      col_first_s1  <= (column == {COL_W{1'b0}});
      col_output_s1 <= (rows_seen >= 2'd2);
      col_x_s1      <= column;
      col_cur_s1    <= in_luma;
    end
  end

  // Keep the last two columns; win index 0 is the centre, 1 the one to its left
  always @(posedge clk) begin
    if (enable && col_valid_s1 && !col_tail_s1) begin
      win_top[0] <= col_top_s1;
      win_mid[0] <= col_mid_s1;
      win_bot[0] <= col_cur_s1;
      win_top[1] <= win_top[0];
      win_mid[1] <= win_mid[0];
      win_bot[1] <= win_bot[0];
    end
  end

  // Mirror at the row ends: column 0 is its own left, the last column its own right
  assign emit_s1   = col_valid_s1 && col_output_s1 && (col_tail_s1 || !col_first_s1);
  assign left_top  = (col_x_s1 == 9'd1) ? win_top[0] : win_top[1];
  assign left_mid  = (col_x_s1 == 9'd1) ? win_mid[0] : win_mid[1];
  assign left_bot  = (col_x_s1 == 9'd1) ? win_bot[0] : win_bot[1];
  assign right_top = col_tail_s1 ? win_top[0] : col_top_s1;
  assign right_mid = col_tail_s1 ? win_mid[0] : col_mid_s1;
  assign right_bot = col_tail_s1 ? win_bot[0] : col_cur_s1;

  // Form both gradients
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grad_valid_s2 <= 1'b0;
      mag_valid_s3  <= 1'b0;
    end else if (sobel_clear) begin
      grad_valid_s2 <= 1'b0;
      mag_valid_s3  <= 1'b0;
    end else if (enable) begin
      grad_valid_s2 <= emit_s1;
      mag_valid_s3  <= grad_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      gx_s2 <= $signed(
          {4'd0, right_top}
      ) + $signed(
          {3'd0, right_mid, 1'b0}
      ) + $signed(
          {4'd0, right_bot}
      ) - $signed(
          {4'd0, left_top}
      ) - $signed(
          {3'd0, left_mid, 1'b0}
      ) - $signed(
          {4'd0, left_bot}
      );
      gy_s2 <= $signed(
          {4'd0, left_bot}
      ) + $signed(
          {3'd0, win_bot[0], 1'b0}
      ) + $signed(
          {4'd0, right_bot}
      ) - $signed(
          {4'd0, left_top}
      ) - $signed(
          {3'd0, win_top[0], 1'b0}
      ) - $signed(
          {4'd0, right_top}
      );
    end
  end

  // Order the magnitudes
  assign abs_x = gx_s2[GRAD_W-1] ? -gx_s2 : gx_s2;
  assign abs_y = gy_s2[GRAD_W-1] ? -gy_s2 : gy_s2;

  always @(posedge clk) begin
    if (enable) begin
      big_s3   <= (abs_x >= abs_y) ? abs_x : abs_y;
      small_s3 <= (abs_x >= abs_y) ? abs_y : abs_x;
    end
  end

  // Alpha max plus beta min, in quarter units
  assign weighted = ({6'd0, big_s3} << 5) - ({6'd0, big_s3} << 1) + ({6'd0, small_s3} << 4) - {6'd0, small_s3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (sobel_clear) begin
      out_valid <= 1'b0;
    end else if (enable) begin
      out_valid <= mag_valid_s3;
    end
  end

  wire unused_weighted;
  assign unused_weighted = ^{weighted[17:EDGE_W+3], weighted[2:0], sobel_width[COL_W]};

  always @(posedge clk) begin
    if (enable) begin
      out_edge <= weighted[EDGE_W+2:3];
    end
  end

endmodule
