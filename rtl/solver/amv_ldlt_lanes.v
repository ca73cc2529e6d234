// LDLT engine lane banks and operands
module amv_ldlt_lanes #(
    parameter integer LANES  = 112,
    parameter integer ADDR_W = 7,
    parameter integer GROUP  = 16,
    parameter integer GROUPS = (LANES + GROUP - 1) / GROUP
) (
    clk,
    rst_n,
    rd_en,
    rd_row,
    rd_base,
    rd_limit,
    rd_kind,
    rd_parity,
    operand_a,
    operand_b,
    l_wr_en,
    l_wr_bank,
    l_wr_row,
    l_wr_data,
    d_wr_en,
    d_wr_lane,
    d_wr_data,
    z_wr_en,
    z_wr_lane,
    z_wr_data,
    w_wr_en,
    w_wr_parity,
    w_wr_data
);

  `include "amv_fp.vh"

  input wire clk;
  input wire rst_n;
  // operand read, issue stage, with an enable and row copy for every group of lanes
  input wire [GROUPS-1:0] rd_en;
  input wire [GROUPS*ADDR_W-1:0] rd_row;
  input wire [ADDR_W-1:0] rd_base;
  input wire [ADDR_W:0] rd_limit;
  input wire [1:0] rd_kind;
  input wire rd_parity;
  // operands, one cycle later
  output wire [LANES*AMV_FP_W-1:0] operand_a;
  output wire [LANES*AMV_FP_W-1:0] operand_b;
  // write-back
  input wire l_wr_en;
  input wire [ADDR_W-1:0] l_wr_bank;
  input wire [ADDR_W-1:0] l_wr_row;
  input wire [AMV_FP_W-1:0] l_wr_data;
  input wire d_wr_en;
  input wire [ADDR_W-1:0] d_wr_lane;
  input wire [AMV_FP_W-1:0] d_wr_data;
  input wire z_wr_en;
  input wire [ADDR_W-1:0] z_wr_lane;
  input wire [AMV_FP_W-1:0] z_wr_data;
  input wire w_wr_en;
  input wire w_wr_parity;
  input wire [LANES*AMV_FP_W-1:0] w_wr_data;

  localparam [1:0] KIND_D = 2'd0;
  localparam [1:0] KIND_Z = 2'd1;
  localparam [1:0] KIND_L = 2'd2;
  localparam [1:0] KIND_W = 2'd3;
  localparam [ADDR_W-1:0] LANES_MOD = LANES[ADDR_W-1:0];

  reg  [      1:0] kind_s1;
  reg              parity_s1;

  genvar lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s1 <= KIND_D;
      parity_s1 <= 1'b0;
    end else if (rd_en[0]) begin
      kind_s1 <= rd_kind;
      parity_s1 <= rd_parity;
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [ADDR_W-1:0] LANE_INDEX = lane;
      localparam integer LANE_GROUP = lane / GROUP;

      reg  [31:0] d_word;
      reg  [31:0] z_word;
      reg  [31:0] w_word_even;
      reg  [31:0] w_word_odd;
      wire [31:0] bank_word;
      wire [ADDR_W:0] difference;
      wire [ADDR_W-1:0] distance;
      reg  [31:0] b_word;
      reg         active_s1;

      // Bank of column k = lane (mod LANES), addressed by row (mod LANES)
      amv_ram_1r1w #(
          .WIDTH (32),
          .DEPTH (LANES),
          .ADDR_W(ADDR_W)
      ) u_bank (
          .clk    (clk),
          .wr_en  (l_wr_en && (l_wr_bank == LANE_INDEX)),
          .wr_addr(l_wr_row),
          .wr_data(l_wr_data),
          .rd_en  (rd_en[LANE_GROUP]),
          .rd_addr(rd_row[LANE_GROUP*ADDR_W+:ADDR_W]),
          .rd_data(bank_word)
      );

      // Columns back from the newest one this lane may hold, wrapped at LANES on a borrow
      assign difference = {1'b0, rd_base} - {1'b0, LANE_INDEX};
      assign distance = difference[ADDR_W] ? (difference[ADDR_W-1:0] + LANES_MOD)
                      : difference[ADDR_W-1:0];

      always @(posedge clk) begin
        if (rd_en[LANE_GROUP]) begin
          active_s1 <= ({1'b0, distance} < rd_limit);
        end
      end

      // Lane registers
      always @(posedge clk) begin
        if (d_wr_en && (d_wr_lane == LANE_INDEX)) begin
          d_word <= d_wr_data;
        end
        if (z_wr_en && (z_wr_lane == LANE_INDEX)) begin
          z_word <= z_wr_data;
        end
        if (w_wr_en && !w_wr_parity) begin
          w_word_even <= w_wr_data[lane*32+:32];
        end
        if (w_wr_en && w_wr_parity) begin
          w_word_odd <= w_wr_data[lane*32+:32];
        end
      end

      // An inactive lane reads as zero through its zero bit
      assign operand_a[lane*32+:32] = {bank_word[AMV_FP_SIGN_BIT],
                                       bank_word[AMV_FP_ZERO_BIT] | ~active_s1,
                                       bank_word[AMV_FP_EXP_MSB:0]};

      always @(*) begin
        case (kind_s1)
          KIND_W:         b_word = d_word;
          KIND_Z:         b_word = z_word;
          KIND_D, KIND_L: b_word = parity_s1 ? w_word_odd : w_word_even;
        endcase
      end

      assign operand_b[lane*32+:32] = b_word;
    end
  endgenerate

endmodule
