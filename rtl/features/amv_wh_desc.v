// Walsh-Hadamard cell descriptor
module amv_wh_desc (
    clk,
    rst_n,
    en,
    in_valid,
    in_x,
    in_y,
    in_view,
    in_column,
    out_descriptor
);

  `include "amv_sizes.vh"

  localparam integer COLUMN_LINES = 4;

  input wire clk;
  input wire rst_n;
  input wire en;
  input wire in_valid;
  input wire [AMV_ANA_X_W-1:0] in_x;
  input wire [AMV_ANA_Y_W-1:0] in_y;
  input wire in_view;
  input wire [COLUMN_LINES*AMV_LUMA_W-1:0] in_column;
  output wire [AMV_DESC_W-1:0] out_descriptor;

  // Beat pipeline: column of lines y - 3 .. y in, descriptor of (x - 7, y - 7) out
  localparam integer LATENCY = 4;
  localparam integer POS_W = 19;
  localparam integer LUMA_W = 8;
  localparam integer VERT_W = 11;
  localparam integer HORIZ_W = 13;
  localparam integer KERNELS = 16;
  localparam integer CELL_ROWS = 4;
  localparam integer COLUMN_W = KERNELS * CELL_ROWS;
  localparam integer SPAN = 12;
  localparam integer SIGN_ADDR_W = 12;
  localparam integer DESC_W = AMV_DESC_W;
  localparam [3:0] SEQUENCY_0 = 4'b1111;
  localparam [3:0] SEQUENCY_1 = 4'b1100;
  localparam [3:0] SEQUENCY_2 = 4'b1001;
  localparam [3:0] SEQUENCY_3 = 4'b1010;

  integer                    stage;
  integer                    u;
  integer                    v;
  integer                    k;
  integer                    cell_column;
  integer                    cell_row;

  reg        [  LATENCY-1:1] valid_s;
  reg        [    POS_W-1:0] pos_s            [1:LATENCY-1];
  reg signed [   VERT_W-1:0] vert_s1          [        0:3];
  reg signed [   VERT_W-1:0] vert_prev        [        1:3] [0:3];
  reg        [  KERNELS-1:0] sign_s2;
  reg        [  KERNELS-1:0] sign_s3;
  reg        [ COLUMN_W-1:0] column_prev      [     1:SPAN];
  reg        [   DESC_W-1:0] desc_s4;

  wire       [   LUMA_W-1:0] luma             [        0:3];
  wire       [3*KERNELS-1:0] sign_rd_data;
  wire       [ COLUMN_W-1:0] column_now;
  reg signed [   VERT_W-1:0] vert_sum         [        0:3];
  reg        [  KERNELS-1:0] sign_word;
  reg signed [  HORIZ_W-1:0] response;
  reg        [   VERT_W-1:0] term;
  reg        [   DESC_W-1:0] descriptor;
  reg        [ COLUMN_W-1:0] cell_column_word;

  genvar lane;

  // Hadamard row n, position m: a clear pattern bit subtracts
  function automatic is_minus;
    input integer n;
    input integer m;
    reg [3:0] pattern;
    begin
      case (n)
        0: pattern = ~SEQUENCY_0;
        1: pattern = ~SEQUENCY_1;
        2: pattern = ~SEQUENCY_2;
        default: pattern = ~SEQUENCY_3;
      endcase
      is_minus = pattern[3-m];
    end
  endfunction

  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_luma
      assign luma[lane] = in_column[lane*LUMA_W+:LUMA_W];
    end
  endgenerate

  // Carry valid and position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= {(LATENCY - 1) {1'b0}};
    end else if (en) begin
      valid_s <= {valid_s[LATENCY-2:1], in_valid};
    end
  end

  always @(posedge clk) begin
    if (en) begin
      pos_s[1] <= {in_view, in_y, in_x};
      for (stage = 2; stage < LATENCY; stage = stage + 1) begin
        pos_s[stage] <= pos_s[stage-1];
      end
    end
  end

  // Transform the column, line y - 3 first
  always @* begin
    for (u = 0; u < 4; u = u + 1) begin
      vert_sum[u] = {VERT_W{1'b0}};
      for (k = 0; k < 4; k = k + 1) begin
        if (is_minus(u, k)) begin
          vert_sum[u] = vert_sum[u] - $signed({3'b000, luma[k]});
        end else begin
          vert_sum[u] = vert_sum[u] + $signed({3'b000, luma[k]});
        end
      end
    end
  end

  always @(posedge clk) begin
    if (en) begin
      for (u = 0; u < 4; u = u + 1) begin
        vert_s1[u] <= vert_sum[u];
      end
    end
  end

  always @(posedge clk) begin
    if (en && valid_s[1]) begin
      for (u = 0; u < 4; u = u + 1) begin
        vert_prev[1][u] <= vert_s1[u];
        vert_prev[2][u] <= vert_prev[1][u];
        vert_prev[3][u] <= vert_prev[2][u];
      end
    end
  end

  // Transform along the line: the cell spans columns x - 3 .. x
  always @* begin
    for (u = 0; u < 4; u = u + 1) begin
      for (v = 0; v < 4; v = v + 1) begin
        response = {HORIZ_W{1'b0}};
        for (k = 0; k < 4; k = k + 1) begin
          term = (k == 3) ? vert_s1[u] : vert_prev[3-k][u];
          if (is_minus(v, k)) begin
            response = response - {{(HORIZ_W - VERT_W) {term[VERT_W-1]}}, term};
          end else begin
            response = response + {{(HORIZ_W - VERT_W) {term[VERT_W-1]}}, term};
          end
        end
        sign_word[4*u+v] = (response > 0);
      end
    end
  end

  always @(posedge clk) begin
    if (en) begin
      sign_s2 <= sign_word;
      sign_s3 <= sign_s2;
    end
  end

  // Sign words of the cells 4, 8 and 12 lines up, newest in the upper third
  amv_ram_1r1w #(
      .WIDTH (3 * KERNELS),
      .DEPTH (1 << SIGN_ADDR_W),
      .ADDR_W(SIGN_ADDR_W)
  ) u_sign_lines (
      .clk    (clk),
      .wr_en  (en & valid_s[3]),
      .wr_addr({pos_s[3][18], pos_s[3][10:9], pos_s[3][8:0]}),
      .wr_data({sign_s3, sign_rd_data[3*KERNELS-1:KERNELS]}),
      .rd_en  (en & valid_s[2]),
      .rd_addr({pos_s[2][18], pos_s[2][10:9], pos_s[2][8:0]}),
      .rd_data(sign_rd_data)
  );

  // Cell rows 0 .. 3 of the patch, cell row 3 from this line
  assign column_now = {sign_s3, sign_rd_data};

  always @(posedge clk) begin
    if (en && valid_s[3]) begin
      column_prev[1] <= column_now;
      for (stage = 2; stage <= SPAN; stage = stage + 1) begin
        column_prev[stage] <= column_prev[stage-1];
      end
    end
  end

  // Gather cell (i, j) from 12 - 4 i columns back
  always @* begin
    for (cell_column = 0; cell_column < 4; cell_column = cell_column + 1) begin
      cell_column_word = (cell_column == 3) ? column_now : column_prev[12-4*cell_column];
      for (cell_row = 0; cell_row < 4; cell_row = cell_row + 1) begin
        descriptor[16*(4*cell_row+cell_column)+:KERNELS] =
            cell_column_word[KERNELS*cell_row+:KERNELS];
      end
    end
  end

  always @(posedge clk) begin
    if (en) begin
      desc_s4 <= descriptor;
    end
  end

  assign out_descriptor = desc_s4;

endmodule
