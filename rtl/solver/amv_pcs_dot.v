// Fused scalar product with partial-carry-save adder tree
module amv_pcs_dot #(
    parameter integer LANES = 112,
    // Segments of eight bits keep two tree levels of carries inside one stage
    parameter integer SEG_W = 8,
    parameter integer TAG_W = 1
) (
    clk,
    rst_n,
    in_valid,
    in_a,
    in_b,
    in_negate,
    in_terms_en,
    in_addend,
    in_tag,
    out_valid,
    out_word,
    out_overflow,
    out_tag,
    prod_valid,
    prod_word,
    prod_overflow,
    prod_tag
);

  `include "amv_fp.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [LANES*AMV_FP_W-1:0] in_a;
  input wire [LANES*AMV_FP_W-1:0] in_b;
  input wire [LANES-1:0] in_negate;
  input wire in_terms_en;
  input wire [AMV_FP_W-1:0] in_addend;
  input wire [TAG_W-1:0] in_tag;
  output wire out_valid;
  output wire [AMV_FP_W-1:0] out_word;
  output wire out_overflow;
  output wire [TAG_W-1:0] out_tag;
  output wire prod_valid;
  output wire [LANES*AMV_FP_W-1:0] prod_word;
  output wire [LANES-1:0] prod_overflow;
  output wire [TAG_W-1:0] prod_tag;

  function integer log2_ceil;
    input integer value;
    integer remaining;
    begin
      log2_ceil = 0;
      remaining = value - 1;
      while (remaining > 0) begin
        log2_ceil = log2_ceil + 1;
        remaining = remaining >> 1;
      end
    end
  endfunction

  function integer level_nodes;
    input integer leaves;
    input integer level;
    begin
      level_nodes = ((leaves - 1) >> level) + 1;
    end
  endfunction

  // Terms and addend stay below 2^40, so up to 128 leaves never wrap the accumulator
  localparam integer LEAVES = LANES + 1;
  localparam integer LEVELS = log2_ceil(LEAVES);
  localparam integer SEGS = (AMV_ACC_W + SEG_W - 1) / SEG_W;
  localparam integer TREE_W = SEGS * SEG_W;
  localparam integer CARRY_W = 2 * SEGS;
  localparam integer NODE_W = TREE_W + CARRY_W;
  localparam integer LEVELS_PER_STAGE = 2;
  localparam integer TREE_STAGES = (LEVELS + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE;
  localparam integer FRONT_STAGES = 5;
  localparam integer TERM_EN_STAGE = 3;
  localparam integer ADDEND_SHIFT_W = 7;

  reg  [FRONT_STAGES-1:0] front_valid;
  reg  [ TERM_EN_STAGE:0] front_terms_en;
  reg  [       TAG_W-1:0] front_tag         [0:FRONT_STAGES-1];
  reg  [            31:0] addend_pipe       [0:3];
  reg  [      TREE_W-1:0] addend_leaf_s4;
  reg                     addend_carry_s4;

  reg  [ TREE_STAGES-1:0] tree_valid;
  reg  [ TREE_STAGES-1:0] tree_overflow;
  reg  [       TAG_W-1:0] tree_tag          [0:TREE_STAGES-1];

  reg                     resolve_valid_s1;
  reg                     resolve_overflow_s1;
  reg  [       TAG_W-1:0] resolve_tag_s1;
  reg  [      TREE_W-1:0] resolve_low_s1;
  reg  [        SEGS-1:0] resolve_carry_in_s1;
  reg                     resolve_valid_s2;
  reg                     resolve_overflow_s2;
  reg  [       TAG_W-1:0] resolve_tag_s2;
  reg  [      TREE_W-1:0] resolve_value_s2;

  wire [   LANES*TREE_W-1:0] lane_sum;
  wire [          LANES-1:0] lane_carry;
  wire [          LANES-1:0] lane_overflow;
  wire [      LEAVES*NODE_W-1:0] leaves;
  wire [             NODE_W-1:0] root;
  wire [             TREE_W-1:0] root_sum;
  wire [            CARRY_W-1:0] root_carry;
  wire [ADDEND_SHIFT_W-1:0] addend_shift;
  wire [      TREE_W-1:0] addend_magnitude;
  wire [        SEGS-1:0] segment_generate;
  wire [        SEGS-1:0] segment_propagate;
  wire [      TREE_W-1:0] segment_low;
  reg  [        SEGS-1:0] segment_carry_in;

  integer stage;
  integer segment;
  genvar lane;
  genvar level;
  genvar node;
  genvar seg;

  // Front control: valid, term enable and tag up to the leaves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid <= {FRONT_STAGES{1'b0}};
    end else begin
      front_valid <= {front_valid[FRONT_STAGES-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    front_terms_en <= {front_terms_en[TERM_EN_STAGE-1:0], in_terms_en};
    front_tag[0] <= in_tag;
    addend_pipe[0] <= in_addend;
    for (stage = 1; stage < FRONT_STAGES; stage = stage + 1) begin
      front_tag[stage] <= front_tag[stage-1];
    end
    for (stage = 1; stage < 4; stage = stage + 1) begin
      addend_pipe[stage] <= addend_pipe[stage-1];
    end
  end

  // Lanes
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      amv_pcs_lane #(
          .TREE_W(TREE_W)
      ) u_lane (
          .clk                (clk),
          .in_a               (in_a[lane*32+:32]),
          .in_b               (in_b[lane*32+:32]),
          .in_negate          (in_negate[lane]),
          .term_en_s3         (front_terms_en[TERM_EN_STAGE]),
          .leaf_sum_s4        (lane_sum[lane*TREE_W+:TREE_W]),
          .leaf_carry_s4      (lane_carry[lane]),
          .term_overflow_s4   (lane_overflow[lane]),
          .product_word_s4    (prod_word[lane*32+:32]),
          .product_overflow_s4(prod_overflow[lane])
      );

      assign leaves[lane*NODE_W+:NODE_W] = {{(CARRY_W - 1) {1'b0}}, lane_carry[lane],
                                            lane_sum[lane*TREE_W+:TREE_W]};
    end
  endgenerate

  assign prod_valid = front_valid[FRONT_STAGES-1];
  assign prod_tag = front_tag[FRONT_STAGES-1];

  // Align the addend exactly: m x 2^(e+1) in accumulator units
  assign addend_shift = {1'b0, addend_pipe[3][AMV_FP_EXP_MSB:AMV_FP_EXP_LSB]} + 1'b1;
  assign addend_magnitude = {{(TREE_W - AMV_FP_MAN_W) {1'b0}}, addend_pipe[3][AMV_FP_MAN_W-1:0]}
                          << addend_shift;

  always @(posedge clk) begin
    if (addend_pipe[3][AMV_FP_ZERO_BIT]) begin
      addend_leaf_s4 <= {TREE_W{1'b0}};
      addend_carry_s4 <= 1'b0;
    end else begin
      addend_leaf_s4 <= addend_pipe[3][AMV_FP_SIGN_BIT] ? ~addend_magnitude : addend_magnitude;
      addend_carry_s4 <= addend_pipe[3][AMV_FP_SIGN_BIT];
    end
  end

  assign leaves[LANES*NODE_W+:NODE_W] = {{(CARRY_W - 1) {1'b0}}, addend_carry_s4, addend_leaf_s4};

  // Adder tree, registered after every second level and after the root
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer COUNT = level_nodes(LEAVES, level);
      wire [COUNT*NODE_W-1:0] nodes;

      if (level == 0) begin : g_leaves
        assign nodes = leaves;
      end else begin : g_sums
        localparam integer BELOW = level_nodes(LEAVES, level - 1);
        wire [COUNT*NODE_W-1:0] sums;

        for (node = 0; node < COUNT; node = node + 1) begin : g_node
          if (2 * node + 1 < BELOW) begin : g_pair
            amv_pcs_add #(
                .SEG_W(SEG_W),
                .SEGS (SEGS)
            ) u_add (
                .a_sum  (g_level[level-1].nodes[(2*node)*NODE_W+:TREE_W]),
                .a_carry(g_level[level-1].nodes[(2*node)*NODE_W+TREE_W+:CARRY_W]),
                .b_sum  (g_level[level-1].nodes[(2*node+1)*NODE_W+:TREE_W]),
                .b_carry(g_level[level-1].nodes[(2*node+1)*NODE_W+TREE_W+:CARRY_W]),
                .sum    (sums[node*NODE_W+:TREE_W]),
                .carry  (sums[node*NODE_W+TREE_W+:CARRY_W])
            );
          end else begin : g_pass
            assign sums[node*NODE_W+:NODE_W] = g_level[level-1].nodes[(2*node)*NODE_W+:NODE_W];
          end
        end

        if ((level % LEVELS_PER_STAGE == 0) || (level == LEVELS)) begin : g_reg
          reg [COUNT*NODE_W-1:0] sums_q;
          always @(posedge clk) begin
            sums_q <= sums;
          end
          assign nodes = sums_q;
        end else begin : g_comb
          assign nodes = sums;
        end
      end
    end
  endgenerate

  assign root = g_level[LEVELS].nodes;
  assign root_sum = root[TREE_W-1:0];
  assign root_carry = root[NODE_W-1:TREE_W];

  // Tree control, one register per tree stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid <= {TREE_STAGES{1'b0}};
    end else begin
      tree_valid <= {tree_valid[TREE_STAGES-2:0], front_valid[FRONT_STAGES-1]};
    end
  end

  always @(posedge clk) begin
    tree_overflow <= {tree_overflow[TREE_STAGES-2:0], |lane_overflow};
    tree_tag[0] <= front_tag[FRONT_STAGES-1];
    for (stage = 1; stage < TREE_STAGES; stage = stage + 1) begin
      tree_tag[stage] <= tree_tag[stage-1];
    end
  end

  // Resolve the saved carries: segment generate and propagate, then a carry prefix
  generate
    for (seg = 0; seg < SEGS; seg = seg + 1) begin : g_resolve
      wire [SEG_W:0] total;
      assign total = {1'b0, root_sum[seg*SEG_W+:SEG_W]} + {{(SEG_W - 1) {1'b0}}, root_carry[2*seg+:2]};
      assign segment_low[seg*SEG_W+:SEG_W] = total[SEG_W-1:0];
      assign segment_generate[seg] = total[SEG_W];
      assign segment_propagate[seg] = &total[SEG_W-1:0];
    end
  endgenerate

  always @(*) begin
    segment_carry_in[0] = 1'b0;
    for (segment = 1; segment < SEGS; segment = segment + 1) begin
      segment_carry_in[segment] = segment_generate[segment-1]
                                | (segment_propagate[segment-1] & segment_carry_in[segment-1]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_valid_s1 <= 1'b0;
      resolve_valid_s2 <= 1'b0;
    end else begin
      resolve_valid_s1 <= tree_valid[TREE_STAGES-1];
      resolve_valid_s2 <= resolve_valid_s1;
    end
  end

  always @(posedge clk) begin
    resolve_overflow_s1 <= tree_overflow[TREE_STAGES-1];
    resolve_tag_s1 <= tree_tag[TREE_STAGES-1];
    resolve_low_s1 <= segment_low;
    resolve_carry_in_s1 <= segment_carry_in;
    resolve_overflow_s2 <= resolve_overflow_s1;
    resolve_tag_s2 <= resolve_tag_s1;
    for (segment = 0; segment < SEGS; segment = segment + 1) begin
      resolve_value_s2[segment*SEG_W+:SEG_W] <= resolve_low_s1[segment*SEG_W+:SEG_W]
                                              + {{(SEG_W - 1) {1'b0}}, resolve_carry_in_s1[segment]};
    end
  end

  // Normalize
  amv_fp_pack #(
      .IN_W (TREE_W),
      .FRAC (AMV_ACC_FRAC),
      .TAG_W(TAG_W)
  ) u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (resolve_valid_s2),
      .in_value    (resolve_value_s2),
      .in_overflow (resolve_overflow_s2),
      .in_tag      (resolve_tag_s2),
      .out_valid   (out_valid),
      .out_word    (out_word),
      .out_overflow(out_overflow),
      .out_tag     (out_tag)
  );

endmodule
