// Quaternion phase normalization
module amv_phase_norm (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire signed [21:0] in_a0,
    input  wire signed [21:0] in_b0,
    input  wire signed [21:0] in_a1,
    input  wire signed [21:0] in_b1,
    output wire               out_valid,
    output reg signed  [21:0] out_a0,
    output reg signed  [21:0] out_b0,
    output reg signed  [21:0] out_a1,
    output reg signed  [21:0] out_b1
);

  localparam integer DATA_W = 22;
  localparam integer SQ_W = 2 * DATA_W;
  localparam integer MAG_W = 45;
  localparam integer EXP_W = 5;
  localparam integer G_W = 18;
  localparam integer SEED_W = 17;
  localparam integer PROD_W = DATA_W + SEED_W + 1;
  localparam integer LATENCY = 19;
  localparam integer PART_DELAY = 15;

  integer i;

  // Carry the valid bit and the parts alongside the reciprocal
  reg [LATENCY-1:0] valid_pipe;
  reg signed [DATA_W-1:0] part_pipe[0:PART_DELAY-1][0:3];
  wire signed [DATA_W-1:0] part_in[0:3];

  assign part_in[0] = in_a0;
  assign part_in[1] = in_b0;
  assign part_in[2] = in_a1;
  assign part_in[3] = in_b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {LATENCY{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[LATENCY-1];

  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      part_pipe[0][i] <= part_in[i];
    end
    for (i = 1; i < PART_DELAY; i = i + 1) begin
      part_pipe[i][0] <= part_pipe[i-1][0];
      part_pipe[i][1] <= part_pipe[i-1][1];
      part_pipe[i][2] <= part_pipe[i-1][2];
      part_pipe[i][3] <= part_pipe[i-1][3];
    end
  end

  // Square the four parts
  wire signed [SQ_W-1:0] square[0:3];

  genvar p;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_square
      amv_sal_mul #(
          .A_W  (DATA_W),
          .B_W  (DATA_W),
          .LOW_W(11)
      ) u_square (
          .clk    (clk),
          .en     (1'b1),
          .a      (part_in[p]),
          .b      (part_in[p]),
          .product(square[p])
      );
    end
  endgenerate

  // Sum the squares in two stages
  reg [ SQ_W-1:0] pair_lo_s3;
  reg [ SQ_W-1:0] pair_hi_s3;
  reg [MAG_W-1:0] mag_s4;

  always @(posedge clk) begin
    pair_lo_s3 <= square[0] + square[1];
    pair_hi_s3 <= square[2] + square[3];
    mag_s4     <= {1'b0, pair_lo_s3} + {1'b0, pair_hi_s3};
  end

  // Find the leading one, e = h / 2
  reg [EXP_W-1:0] lead;
  reg [EXP_W-1:0] exp_s5;
  reg [MAG_W-1:0] mag_s5;
  reg             zero_s5;

  always @(*) begin
    lead = {EXP_W{1'b0}};
    for (i = 0; i < MAG_W; i = i + 1) begin
      if (mag_s4[i]) begin
        lead = i[EXP_W:1];
      end
    end
  end

  always @(posedge clk) begin
    exp_s5  <= lead;
    mag_s5  <= mag_s4;
    zero_s5 <= (mag_s4 == {MAG_W{1'b0}});
  end

  // Bring m into [1, 4) with 16 fraction bits
  reg [G_W-1:0] g_s6;
  reg [EXP_W-1:0] exp_s6;
  reg zero_s6;
  wire [EXP_W:0] exp_twice;
  wire [MAG_W-1:0] mag_down;

  assign exp_twice = {exp_s5, 1'b0};
  assign mag_down  = mag_s5 >> (exp_twice - 6'd16);

  always @(posedge clk) begin
    if (exp_twice <= 6'd16) begin
      g_s6 <= mag_s5[G_W-1:0] << (6'd16 - exp_twice);
    end else begin
      g_s6 <= mag_down[G_W-1:0];
    end
    exp_s6  <= exp_s5;
    zero_s6 <= zero_s5;
  end

  // Seed from the table
  wire [SEED_W-1:0] seed_s7;
  reg [G_W-1:0] g_s7;

  amv_phase_seed u_seed (
      .clk  (clk),
      .index(g_s6[G_W-1:10]),
      .seed (seed_s7)
  );

  always @(posedge clk) begin
    g_s7 <= g_s6;
  end

  // One Newton step: q = y0 y0, t = q g, y1 = y0 (3 - t) / 2
  wire [2*SEED_W+1:0] seed_square;
  wire [SEED_W+G_W+1:0] q_times_g;
  wire [SEED_W+G_W+1:0] seed_times_w;
  reg [G_W-1:0] g_s8;
  reg [G_W-1:0] g_s9;
  reg [SEED_W-1:0] seed_pipe[0:4];
  reg [G_W-1:0] w_s12;
  wire [G_W-1:0] t_s11;

  always @(posedge clk) begin
    g_s8 <= g_s7;
    g_s9 <= g_s8;
    seed_pipe[0] <= seed_s7;
    for (i = 1; i < 5; i = i + 1) begin
      seed_pipe[i] <= seed_pipe[i-1];
    end
  end

  amv_sal_mul #(
      .A_W  (SEED_W + 1),
      .B_W  (SEED_W + 1),
      .LOW_W(9)
  ) u_seed_square (
      .clk    (clk),
      .en     (1'b1),
      .a      ({1'b0, seed_s7}),
      .b      ({1'b0, seed_s7}),
      .product(seed_square)
  );

  amv_sal_mul #(
      .A_W  (SEED_W + 1),
      .B_W  (G_W + 1),
      .LOW_W(9)
  ) u_q_times_g (
      .clk    (clk),
      .en     (1'b1),
      .a      ({1'b0, seed_square[SEED_W+15:16]}),
      .b      ({1'b0, g_s9}),
      .product(q_times_g)
  );

  assign t_s11 = q_times_g[G_W+15:16];

  always @(posedge clk) begin
    w_s12 <= 18'd196608 - t_s11;
  end

  amv_sal_mul #(
      .A_W  (SEED_W + 1),
      .B_W  (G_W + 1),
      .LOW_W(9)
  ) u_seed_times_w (
      .clk    (clk),
      .en     (1'b1),
      .a      ({1'b0, seed_pipe[4]}),
      .b      ({1'b0, w_s12}),
      .product(seed_times_w)
  );

  // Carry e and the zero flag to the final shift
  reg [EXP_W-1:0] exp_pipe[0:10];
  reg [10:0] zero_pipe;

  always @(posedge clk) begin
    exp_pipe[0] <= exp_s6;
    for (i = 1; i < 11; i = i + 1) begin
      exp_pipe[i] <= exp_pipe[i-1];
    end
    zero_pipe <= {zero_pipe[9:0], zero_s6};
  end

  // Scale each part by y1. Each multiplier takes its own register copy of y1,
  // because one register driving all four left no room for the partial products.
  wire [SEED_W-1:0] recip_s14;
  (* keep *) reg [SEED_W-1:0] recip_s15[0:3];
  wire signed [PROD_W-1:0] scaled[0:3];

  assign recip_s14 = seed_times_w[SEED_W+16:17];

  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      recip_s15[i] <= recip_s14;
    end
  end

  generate
    for (p = 0; p < 4; p = p + 1) begin : g_scale
      amv_sal_mul #(
          .A_W  (DATA_W),
          .B_W  (SEED_W + 1),
          .LOW_W(9)
      ) u_scale (
          .clk    (clk),
          .en     (1'b1),
          .a      (part_pipe[PART_DELAY-1][p]),
          .b      ({1'b0, recip_s15[p]}),
          .product(scaled[p])
      );
    end
  endgenerate

  // Add the rounding bit, then shift by 4 - e
  wire [EXP_W-1:0] exp_s17;
  wire zero_s17;
  wire [EXP_W-1:0] down_s17;
  reg [PROD_W-1:0] round_bit;
  reg signed [PROD_W-1:0] rounded_s18[0:3];
  reg [EXP_W-1:0] down_s18;
  reg [2:0] up_s18;
  reg zero_s18;

  assign exp_s17  = exp_pipe[10];
  assign zero_s17 = zero_pipe[10];
  assign down_s17 = (exp_s17 > 5'd4) ? exp_s17 - 5'd4 : 5'd0;

  always @(*) begin
    round_bit = {PROD_W{1'b0}};
    if (down_s17 != 5'd0) begin
      round_bit[down_s17-1] = 1'b1;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      rounded_s18[i] <= scaled[i] + $signed(round_bit);
    end
    down_s18 <= down_s17;
    up_s18   <= (exp_s17 <= 5'd4) ? 3'd4 - exp_s17[2:0] : 3'd0;
    zero_s18 <= zero_s17;
  end

  wire signed [PROD_W-1:0] shifted[0:3];

  generate
    for (p = 0; p < 4; p = p + 1) begin : g_shift
      assign shifted[p] = (rounded_s18[p] <<< up_s18) >>> down_s18;
    end
  endgenerate

  always @(posedge clk) begin
    out_a0 <= zero_s18 ? {DATA_W{1'b0}} : shifted[0][DATA_W-1:0];
    out_b0 <= zero_s18 ? {DATA_W{1'b0}} : shifted[1][DATA_W-1:0];
    out_a1 <= zero_s18 ? {DATA_W{1'b0}} : shifted[2][DATA_W-1:0];
    out_b1 <= zero_s18 ? {DATA_W{1'b0}} : shifted[3][DATA_W-1:0];
  end

  wire unused_products;
  assign unused_products = ^{mag_down[MAG_W-1:G_W], seed_square[2*SEED_W+1:SEED_W+16],
                             seed_square[15:0], q_times_g[SEED_W+G_W+1:G_W+16], q_times_g[15:0],
                             seed_times_w[SEED_W+G_W+1:SEED_W+17], seed_times_w[16:0]};

endmodule
