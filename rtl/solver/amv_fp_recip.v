// Solver-format reciprocal
module amv_fp_recip #(
    parameter integer TAG_W = 1
) (
    clk,
    rst_n,
    in_valid,
    in_word,
    in_tag,
    out_valid,
    out_word,
    out_overflow,
    out_tag
);

  `include "amv_fp.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [AMV_FP_W-1:0] in_word;
  input wire [TAG_W-1:0] in_tag;
  output reg out_valid;
  output reg [AMV_FP_W-1:0] out_word;
  output reg out_overflow;
  output reg [TAG_W-1:0] out_tag;

  // Register stages: seed 1, first error 5, first estimate 9, second error 13,
  // second estimate 17, remainder 21, result 22
  localparam integer LAST_SIDE = 21;
  localparam integer SIDE_W = TAG_W + AMV_FP_EXP_W + 2;
  localparam integer MAN_W = AMV_FP_MAN_W;
  localparam integer SEED_W = 12;
  localparam integer REM_W = 26;
  localparam integer EXP_CALC_W = 8;
  localparam [MAN_W-1:0] MAN_ONE = 24'h80_0000;

  reg  [LAST_SIDE:1] valid_pipe;
  reg  [ SIDE_W-1:0] side_pipe           [1:LAST_SIDE];
  reg  [  MAN_W-1:0] man_pipe            [1:LAST_SIDE];
  reg  [ SEED_W-1:0] seed_pipe           [1:8];
  reg  [        8:5] error0_neg_pipe;
  reg  [  MAN_W-1:0] error0_s5;
  reg  [  MAN_W-1:0] estimate1_pipe      [9:16];
  reg  [       16:13] error1_neg_pipe;
  reg  [  MAN_W-1:0] error1_s13;
  reg  [  MAN_W-1:0] quotient_pipe       [17:21];
  reg  [  REM_W-1:0] remainder_s21;
  reg  [  MAN_W-1:0] quotient_up_s21;
  reg  [  MAN_W-1:0] quotient_down_s21;

  wire [ SEED_W-1:0] seed;
  wire [       47:0] product_a;
  wire [       47:0] product_b;
  wire [       47:0] product_c;
  wire [       47:0] product_d;
  wire [       47:0] product_e;
  wire [       26:0] error0_low;
  wire [       29:0] error1_low;
  wire [       15:0] step1;
  wire [  MAN_W-1:0] estimate1;
  wire [       14:0] step2;
  wire [       31:0] estimate2;

  wire [  TAG_W-1:0] final_tag;
  wire [AMV_FP_EXP_W-1:0] final_exp;
  wire               final_sign;
  wire               final_zero;
  wire [  MAN_W-1:0] final_man;
  wire               exact_power;
  wire [  MAN_W-1:0] final_quotient;
  wire [EXP_CALC_W-1:0] result_exp;
  wire               unused_window_bits;

  integer stage;

  // Look up the seed
  amv_fp_recip_seed u_seed (
      .index(in_word[MAN_W-2-:8]),
      .seed (seed)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {LAST_SIDE{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[LAST_SIDE-1:1], in_valid};
    end
  end

  always @(posedge clk) begin
    side_pipe[1] <= {in_tag, in_word[AMV_FP_EXP_MSB:AMV_FP_EXP_LSB], in_word[AMV_FP_SIGN_BIT],
                     in_word[AMV_FP_ZERO_BIT]};
    man_pipe[1] <= in_word[MAN_W-1:0];
    seed_pipe[1] <= seed;
    for (stage = 2; stage <= LAST_SIDE; stage = stage + 1) begin
      side_pipe[stage] <= side_pipe[stage-1];
      man_pipe[stage] <= man_pipe[stage-1];
    end
    for (stage = 2; stage <= 8; stage = stage + 1) begin
      seed_pipe[stage] <= seed_pipe[stage-1];
    end
  end

  // First error e0 = 1 - m t, kept as magnitude and sign in units of 2^-32
  amv_mul_24x24 u_mul_a (
      .clk    (clk),
      .a      (man_pipe[1]),
      .b      ({{(MAN_W - SEED_W) {1'b0}}, seed_pipe[1]}),
      .product(product_a)
  );

  assign error0_low = ~product_a[26:0] + 1'b1;

  always @(posedge clk) begin
    error0_neg_pipe[5] <= product_a[35];
    error0_s5 <= product_a[35] ? product_a[26:3] : error0_low[26:3];
    for (stage = 6; stage <= 8; stage = stage + 1) begin
      error0_neg_pipe[stage] <= error0_neg_pipe[stage-1];
    end
  end

  // First estimate y1 = t + t e0, 24 fraction bits
  amv_mul_24x24 u_mul_b (
      .clk    (clk),
      .a      ({{(MAN_W - SEED_W) {1'b0}}, seed_pipe[5]}),
      .b      (error0_s5),
      .product(product_b)
  );

  assign step1 = product_b[35:20];
  assign estimate1 = error0_neg_pipe[8] ? ({seed_pipe[8], 12'd0} - {8'd0, step1})
                                        : ({seed_pipe[8], 12'd0} + {8'd0, step1});

  always @(posedge clk) begin
    estimate1_pipe[9] <= estimate1;
    for (stage = 10; stage <= 16; stage = stage + 1) begin
      estimate1_pipe[stage] <= estimate1_pipe[stage-1];
    end
  end

  // Second error e1 = 1 - m y1, in units of 2^-39
  amv_mul_24x24 u_mul_c (
      .clk    (clk),
      .a      (man_pipe[9]),
      .b      (estimate1_pipe[9]),
      .product(product_c)
  );

  assign error1_low = ~product_c[29:0] + 1'b1;

  always @(posedge clk) begin
    error1_neg_pipe[13] <= product_c[47];
    error1_s13 <= {2'b00, product_c[47] ? product_c[29:8] : error1_low[29:8]};
    for (stage = 14; stage <= 16; stage = stage + 1) begin
      error1_neg_pipe[stage] <= error1_neg_pipe[stage-1];
    end
  end

  // Second estimate y2 = y1 + y1 e1, 32 fraction bits, and its truncation q0
  amv_mul_24x24 u_mul_d (
      .clk    (clk),
      .a      (estimate1_pipe[13]),
      .b      (error1_s13),
      .product(product_d)
  );

  assign step2 = product_d[45:31];
  assign estimate2 = error1_neg_pipe[16] ? ({estimate1_pipe[16], 8'd0} - {17'd0, step2})
                                         : ({estimate1_pipe[16], 8'd0} + {17'd0, step2});

  always @(posedge clk) begin
    quotient_pipe[17] <= estimate2[31:8];
    for (stage = 18; stage <= 21; stage = stage + 1) begin
      quotient_pipe[stage] <= quotient_pipe[stage-1];
    end
  end

  // Remainder r = 2^47 - q0 m, which lies in [-m, 2m)
  amv_mul_24x24 u_mul_e (
      .clk    (clk),
      .a      (quotient_pipe[17]),
      .b      (man_pipe[17]),
      .product(product_e)
  );

  always @(posedge clk) begin
    remainder_s21 <= ~product_e[REM_W-1:0] + 1'b1;
    quotient_up_s21 <= quotient_pipe[20] + 1'b1;
    quotient_down_s21 <= quotient_pipe[20] - 1'b1;
  end

  // Each step reads only its window of a product. The bits above it are zero or
  // follow from the estimate being close to the reciprocal, and those below it
  // are truncated.
  assign unused_window_bits = ^{product_a[47:36], product_a[34:27], product_b[47:36], product_b[19:0],
                                product_c[46:30], product_d[47:46], product_d[30:0], product_e[47:26],
                                error0_low[2:0], error1_low[7:0], estimate2[7:0]};

  // Correct q0 by one step and pack
  assign {final_tag, final_exp, final_sign, final_zero} = side_pipe[LAST_SIDE];
  assign final_man = man_pipe[LAST_SIDE];
  assign exact_power = (final_man == MAN_ONE);
  assign final_quotient = exact_power ? MAN_ONE
                        : remainder_s21[REM_W-1] ? quotient_down_s21
                        : (remainder_s21 >= {2'b00, final_man}) ? quotient_up_s21
                        : quotient_pipe[LAST_SIDE];
  assign result_exp = 8'd47 + {7'd0, exact_power} - {2'b00, final_exp};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_pipe[LAST_SIDE];
    end
  end

  always @(posedge clk) begin
    out_tag <= final_tag;
    out_overflow <= final_zero;
    if (final_zero) begin
      out_word <= AMV_FP_MAX;
    end else if (result_exp[EXP_CALC_W-1]) begin
      out_word <= AMV_FP_ZERO;
    end else begin
      out_word <= {final_sign, 1'b0, result_exp[AMV_FP_EXP_W-1:0], final_quotient};
    end
  end

endmodule
