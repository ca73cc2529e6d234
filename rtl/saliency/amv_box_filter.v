// Saliency box filter
module amv_box_filter (
    clk,
    rst_n,
    box_clear,
    box_width,
    in_valid,
    in_ready,
    in_value,
    in_edge,
    out_valid,
    out_ready,
    out_sum,
    out_edge
);

  `include "amv_sizes.vh"

  localparam integer VALUE_W = 20;
  localparam integer VSUM_W = 27;
  localparam integer EDGE_W = 13;

  input wire clk;
  input wire rst_n;
  input wire box_clear;
  input wire [AMV_ANA_SIZE_W-1:0] box_width;
  input wire in_valid;
  output wire in_ready;
  input wire [VALUE_W-1:0] in_value;
  input wire [EDGE_W-1:0] in_edge;
  output reg out_valid;
  input wire out_ready;
  output reg [VSUM_W-1:0] out_sum;
  output reg [EDGE_W-1:0] out_edge;

  localparam integer HSUM_W = 24;
  localparam integer COL_W = 9;
  localparam integer EXT_W = 10;
  localparam integer ROW_W = 9;
  localparam integer TAPS = 9;

  wire                  enable;
  wire                  accept;
  reg     [  EXT_W-1:0] ext_col;
  reg     [  ROW_W-1:0] ext_row;
  reg     [        3:0] slot;
  wire                  row_end;
  reg     [VALUE_W-1:0] window        [0:TAPS-1];
  reg     [ HSUM_W-1:0] hsum;
  wire    [ HSUM_W-1:0] hsum_next;
  integer               i;

  reg                   h_valid_s1;
  reg     [  COL_W-1:0] h_col_s1;
  reg     [  ROW_W-1:0] h_row_s1;
  reg     [        3:0] h_slot_s1;
  reg                   v_valid_s2;
  reg                   v_out_s2;
  reg                   v_first_s2;
  reg                   v_full_s2;
  reg     [  COL_W-1:0] v_col_s2;
  reg     [        3:0] v_slot_s2;
  reg     [ HSUM_W-1:0] v_hsum_s2;
  wire    [ HSUM_W-1:0] line_old;
  wire    [ VSUM_W-1:0] column_old;
  wire    [ VSUM_W-1:0] column_new;
  wire    [ EDGE_W-1:0] edge_delayed;
  wire                  edge_write;
  wire    [  EXT_W-1:0] edge_col;
  wire                  unused_high;
  wire    [  ROW_W-1:0] edge_row_read;

  // Stall the whole pipeline while the output waits
  assign enable   = !out_valid || out_ready;
  assign in_ready = enable && !box_clear;
  assign accept   = in_valid && in_ready;
  assign row_end  = (ext_col == box_width + 10'd7);

  // Count extended columns and rows; slot is the row modulo 9
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_col <= {EXT_W{1'b0}};
      ext_row <= {ROW_W{1'b0}};
      slot    <= 4'd0;
    end else if (box_clear) begin
      ext_col <= {EXT_W{1'b0}};
      ext_row <= {ROW_W{1'b0}};
      slot    <= 4'd0;
    end else if (accept) begin
      if (row_end) begin
        ext_col <= {EXT_W{1'b0}};
        ext_row <= ext_row + 1'b1;
        slot    <= (slot == 4'd8) ? 4'd0 : slot + 1'b1;
      end else begin
        ext_col <= ext_col + 1'b1;
      end
    end
  end

  // Slide the horizontal window
  assign hsum_next = ((ext_col == {EXT_W{1'b0}}) ? {HSUM_W{1'b0}} : hsum) + {4'd0, in_value}
                   - ((ext_col >= 10'd9) ? {4'd0, window[TAPS-1]} : {HSUM_W{1'b0}});

  always @(posedge clk) begin
    if (accept) begin
      window[0] <= in_value;
      for (i = 1; i < TAPS; i = i + 1) begin
        window[i] <= window[i-1];
      end
      hsum <= hsum_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid_s1 <= 1'b0;
      v_valid_s2 <= 1'b0;
    end else if (box_clear) begin
      h_valid_s1 <= 1'b0;
      v_valid_s2 <= 1'b0;
    end else if (enable) begin
      h_valid_s1 <= accept && (ext_col >= 10'd8);
      v_valid_s2 <= h_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      h_col_s1  <= ext_col[COL_W-1:0] - 9'd8;
      h_row_s1  <= ext_row;
      h_slot_s1 <= slot;
    end
  end

  // Delay the edges by four extended rows and columns
  assign edge_col = ext_col - 10'd4;
  assign edge_write = accept && (ext_col >= 10'd4) && (ext_col < box_width + 10'd4);
  assign edge_row_read = h_row_s1 - 9'd4;
  assign unused_high = ^{edge_col[EXT_W-1], edge_row_read[ROW_W-1:3]};

  amv_ram_1r1w #(
      .WIDTH (EDGE_W),
      .DEPTH (4096),
      .ADDR_W(12)
  ) u_edges (
      .clk    (clk),
      .wr_en  (edge_write),
      .wr_addr({ext_row[2:0], edge_col[COL_W-1:0]}),
      .wr_data(in_edge),
      .rd_en  (enable && h_valid_s1),
      .rd_addr({edge_row_read[2:0], h_col_s1}),
      .rd_data(edge_delayed)
  );

  // Read the row leaving the window and the column sum
  amv_ram_1r1w #(
      .WIDTH (HSUM_W),
      .DEPTH (4608),
      .ADDR_W(13)
  ) u_lines (
      .clk    (clk),
      .wr_en  (enable && v_valid_s2),
      .wr_addr({v_slot_s2, v_col_s2}),
      .wr_data(v_hsum_s2),
      .rd_en  (enable && h_valid_s1),
      .rd_addr({h_slot_s1, h_col_s1}),
      .rd_data(line_old)
  );

  amv_ram_1r1w #(
      .WIDTH (VSUM_W),
      .DEPTH (512),
      .ADDR_W(COL_W)
  ) u_columns (
      .clk    (clk),
      .wr_en  (enable && v_valid_s2),
      .wr_addr(v_col_s2),
      .wr_data(column_new),
      .rd_en  (enable && h_valid_s1),
      .rd_addr(h_col_s1),
      .rd_data(column_old)
  );

  always @(posedge clk) begin
    if (enable) begin
      v_col_s2   <= h_col_s1;
      v_slot_s2  <= h_slot_s1;
      v_hsum_s2  <= hsum;
      v_first_s2 <= (h_row_s1 == {ROW_W{1'b0}});
      v_full_s2  <= (h_row_s1 >= 9'd9);
      v_out_s2   <= (h_row_s1 >= 9'd8);
    end
  end

  // Update the column sum
  assign column_new = (v_first_s2 ? {VSUM_W{1'b0}} : column_old) + {3'd0, v_hsum_s2}
                    - (v_full_s2 ? {3'd0, line_old} : {VSUM_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (box_clear) begin
      out_valid <= 1'b0;
    end else if (enable) begin
      out_valid <= v_valid_s2 && v_out_s2;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      out_sum  <= column_new;
      out_edge <= edge_delayed;
    end
  end

endmodule
