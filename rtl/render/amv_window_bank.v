// Window bank with read-modify-write
module amv_window_bank #(
    parameter integer DEPTH  = 34560,
    parameter integer ADDR_W = 16
) (
    clk,
    rst_n,
    op_valid,
    op_clear,
    op_sweep,
    op_addr,
    op_weight,
    op_value,
    old_valid,
    old_sweep,
    old_weight,
    old_value
);

  `include "amv_if.vh"

  input wire clk;
  input wire rst_n;
  input wire op_valid;
  input wire op_clear;
  input wire op_sweep;
  input wire [ADDR_W-1:0] op_addr;
  input wire [AMV_WEIGHT_W-1:0] op_weight;
  input wire [AMV_VALUE_W-1:0] op_value;
  output reg old_valid;
  output reg old_sweep;
  output reg [AMV_WSUM_W-1:0] old_weight;
  output reg [AMV_VSUM_W-1:0] old_value;

  localparam integer WSUM_W = AMV_WSUM_W;
  localparam integer VSUM_W = AMV_VSUM_W;
  localparam integer WORD_W = WSUM_W + VSUM_W;

  reg                     s1_valid;
  reg                     s1_clear;
  reg                     s1_sweep;
  reg  [      ADDR_W-1:0] s1_addr;
  reg  [AMV_WEIGHT_W-1:0] s1_weight;
  reg  [ AMV_VALUE_W-1:0] s1_value;
  reg                     s1_from_s2;
  reg                     s1_from_s3;
  reg                     s1_from_s4;
  reg                     s2_valid;
  reg                     s2_clear;
  reg                     s2_sweep;
  reg  [      ADDR_W-1:0] s2_addr;
  reg  [AMV_WEIGHT_W-1:0] s2_weight;
  reg  [ AMV_VALUE_W-1:0] s2_value;
  reg                     s2_from_s3;
  reg  [      WORD_W-1:0] s2_base;
  reg                     s3_valid;
  reg  [      ADDR_W-1:0] s3_addr;
  reg  [      WORD_W-1:0] s3_word;
  reg  [      WORD_W-1:0] s4_word;

  wire [      WORD_W-1:0] ram_word;
  wire [      WORD_W-1:0] base_word;
  wire [      WSUM_W-1:0] base_weight;
  wire [      VSUM_W-1:0] base_value;

  amv_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (s3_valid),
      .wr_addr(s3_addr),
      .wr_data(s3_word),
      .rd_en  (op_valid),
      .rd_addr(op_addr),
      .rd_data(ram_word)
  );

  // Issue the read and note which older writes it cannot see
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s1_valid <= op_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always @(posedge clk) begin
    s1_clear   <= op_clear;
    s1_sweep   <= op_sweep;
    s1_addr    <= op_addr;
    s1_weight  <= op_weight;
    s1_value   <= op_value;
    s1_from_s2 <= s1_valid & (s1_addr == op_addr);
    s1_from_s3 <= s2_valid & (s2_addr == op_addr);
    s1_from_s4 <= s3_valid & (s3_addr == op_addr);
  end

  // Register the stored sums, or those of the two older writes still in flight. The write just
  // ahead is not done yet, so its sums are forwarded at the adder in the next stage.
  always @(posedge clk) begin
    s2_clear   <= s1_clear;
    s2_sweep   <= s1_sweep;
    s2_addr    <= s1_addr;
    s2_weight  <= s1_weight;
    s2_value   <= s1_value;
    s2_from_s3 <= s1_from_s2;
    s2_base    <= s1_from_s3 ? s3_word : (s1_from_s4 ? s4_word : ram_word);
  end

  // Add or clear
  assign base_word   = s2_from_s3 ? s3_word : s2_base;
  assign base_weight = base_word[WSUM_W-1:0];
  assign base_value  = base_word[WORD_W-1:WSUM_W];

  always @(posedge clk) begin
    s3_addr <= s2_addr;
    if (s2_clear) begin
      s3_word <= {WORD_W{1'b0}};
    end else begin
      s3_word <= {base_value + {8'd0, s2_value}, base_weight + {8'd0, s2_weight}};
    end
    s4_word <= s3_word;
  end

  // Old sums of a read-and-clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_valid <= 1'b0;
    end else begin
      old_valid <= s2_valid & s2_clear;
    end
  end

  always @(posedge clk) begin
    old_sweep  <= s2_sweep;
    old_weight <= base_weight;
    old_value  <= base_value;
  end

endmodule
