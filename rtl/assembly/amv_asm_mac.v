// Assembly core multiply-accumulate unit
module amv_asm_mac (
    clk,
    rst_n,
    clear,
    op_valid,
    op_code,
    op_negate,
    op_acc,
    op_dst,
    op_a,
    op_b,
    load_valid_s1,
    load_acc_s1,
    load_word_s1,
    mul_wb_valid,
    mul_wb_reg,
    mul_wb_data,
    pack_wb_valid,
    pack_wb_reg,
    pack_wb_data,
    overflow,
    busy
);

  `include "amv_fp.vh"

  localparam integer OP_W = 2;
  localparam integer ACC_INDEX_W = 4;
  localparam integer REG_W = 6;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire op_valid;
  input wire [OP_W-1:0] op_code;
  input wire op_negate;
  input wire [ACC_INDEX_W-1:0] op_acc;
  input wire [REG_W-1:0] op_dst;
  input wire [AMV_FP_W-1:0] op_a;
  input wire [AMV_FP_W-1:0] op_b;
  input wire load_valid_s1;
  input wire [ACC_INDEX_W-1:0] load_acc_s1;
  input wire [AMV_FP_W-1:0] load_word_s1;
  output reg mul_wb_valid;
  output reg [REG_W-1:0] mul_wb_reg;
  output reg [AMV_FP_W-1:0] mul_wb_data;
  output wire pack_wb_valid;
  output wire [REG_W-1:0] pack_wb_reg;
  output wire [AMV_FP_W-1:0] pack_wb_data;
  output reg overflow;
  output wire busy;

  localparam [1:0] AOP_MAC = 2'd1;
  localparam [1:0] AOP_MACP = 2'd2;
  localparam [1:0] AOP_MUL = 2'd3;

  localparam integer ACCS = 16;
  localparam integer SEG_W = 12;
  localparam integer SEGS = AMV_ACC_W / SEG_W;
  localparam integer CARRY_W = 2 * SEGS;
  localparam integer FRONT_STAGES = 5;
  localparam integer RESOLVE_W = 32;
  localparam integer ADDEND_W = 4 + AMV_ACC_W + 1;

  // Control beside the lane: {mac, pack, mul, negate, acc, dst}
  localparam integer SIDE_W = 14;

  reg  [       SIDE_W-1:0] side_pipe       [0:FRONT_STAGES-1];
  reg  [FRONT_STAGES-1:0] front_valid;

  wire                    term_en_s3;
  wire [   AMV_ACC_W-1:0] leaf_sum_s4;
  wire                    leaf_carry_s4;
  wire                    term_overflow_s4;
  wire [    AMV_FP_W-1:0] product_word_s4;
  wire                    product_overflow_s4;
  wire [       SIDE_W-1:0] side_s4;
  wire                    mac_s4;
  wire                    pack_s4;
  wire                    mul_s4;
  wire                    negate_s4;
  wire [             3:0] acc_s4;
  wire [             5:0] dst_s4;

  reg  [   AMV_ACC_W-1:0] addend_s2;
  reg                     addend_carry_s2;
  reg                     addend_valid_s2;
  reg  [             3:0] addend_acc_s2;
  reg  [    ADDEND_W-1:0] addend_s3;
  reg  [    ADDEND_W-1:0] addend_s3b;
  reg  [    ADDEND_W-1:0] addend_s4_bus;
  reg                     addend_valid_s3;
  reg                     addend_valid_s3b;
  reg                     addend_valid_s4_q;
  wire [   AMV_ACC_W-1:0] addend_s4;
  wire                    addend_carry_s4;
  wire                    addend_valid_s4;
  wire [             3:0] addend_acc_s4;

  wire [   AMV_ACC_W-1:0] merged_sum;
  wire [     CARRY_W-1:0] merged_carry;
  wire                    same_acc;

  reg                     port0_valid_s5;
  reg                     port0_pack_s5;
  reg  [             3:0] port0_acc_s5;
  reg  [             5:0] port0_dst_s5;
  reg  [   AMV_ACC_W-1:0] port0_sum_s5;
  reg  [     CARRY_W-1:0] port0_carry_s5;
  reg                     port1_valid_s5;
  reg  [             3:0] port1_acc_s5;
  reg  [   AMV_ACC_W-1:0] port1_sum_s5;
  reg  [     CARRY_W-1:0] port1_carry_s5;

  reg  [   AMV_ACC_W-1:0] acc_sum         [0:ACCS-1];
  reg  [     CARRY_W-1:0] acc_carry       [0:ACCS-1];
  wire [   AMV_ACC_W-1:0] port0_new_sum;
  wire [     CARRY_W-1:0] port0_new_carry;
  wire [   AMV_ACC_W-1:0] port1_new_sum;
  wire [     CARRY_W-1:0] port1_new_carry;

  reg                     resolve_valid_s6;
  reg  [             5:0] resolve_dst_s6;
  reg  [   AMV_ACC_W-1:0] resolve_sum_s6;
  reg  [   AMV_ACC_W-1:0] resolve_carry_s6;
  reg                     resolve_valid_s7;
  reg  [             5:0] resolve_dst_s7;
  reg  [AMV_ACC_W-1:RESOLVE_W] resolve_sum_s7;
  reg  [AMV_ACC_W-1:RESOLVE_W] resolve_carry_s7;
  reg  [RESOLVE_W-1:0]    resolve_low_s7;
  reg                     resolve_c1_s7;
  reg                     resolve_valid_s8;
  reg  [             5:0] resolve_dst_s8;
  reg  [AMV_ACC_W-1:2*RESOLVE_W] resolve_sum_s8;
  reg  [AMV_ACC_W-1:2*RESOLVE_W] resolve_carry_s8;
  reg  [2*RESOLVE_W-1:0]  resolve_low_s8;
  reg                     resolve_c2_s8;
  reg                     resolve_valid_s9;
  reg  [             5:0] resolve_dst_s9;
  reg  [   AMV_ACC_W-1:0] resolve_value_s9;
  wire                    pack_overflow;
  wire [RESOLVE_W:0]      low_total;
  wire [RESOLVE_W:0]      mid_total;
  wire [RESOLVE_W-1:0]    high_total;
  wire [   AMV_ACC_W-1:0] carry_vector;

  wire [   AMV_ACC_W-1:0] addend_magnitude;
  wire                    addend_zero;
  wire                    addend_sign;

  integer stage;
  integer index;
  genvar segment;

  // Issue into the lane
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid <= {FRONT_STAGES{1'b0}};
    end else begin
      front_valid <= {front_valid[FRONT_STAGES-2:0], op_valid};
    end
  end

  always @(posedge clk) begin
    side_pipe[0] <= {(op_code == AOP_MAC) || (op_code == AOP_MACP),
                     op_code == AOP_MACP,
                     op_code == AOP_MUL,
                     op_negate,
                     op_acc,
                     op_dst};
    for (stage = 1; stage < FRONT_STAGES; stage = stage + 1) begin
      side_pipe[stage] <= side_pipe[stage-1];
    end
  end

  // The lane registers its operands, so its stage s3 is side stage 3
  assign term_en_s3 = front_valid[3] & side_pipe[3][13];

  amv_pcs_lane #(
      .TREE_W(AMV_ACC_W)
  ) u_lane (
      .clk                (clk),
      .in_a               (op_a),
      .in_b               (op_b),
      .in_negate          (op_negate),
      .term_en_s3         (term_en_s3),
      .leaf_sum_s4        (leaf_sum_s4),
      .leaf_carry_s4      (leaf_carry_s4),
      .term_overflow_s4   (term_overflow_s4),
      .product_word_s4    (product_word_s4),
      .product_overflow_s4(product_overflow_s4)
  );

  assign side_s4 = side_pipe[FRONT_STAGES-1];
  assign mac_s4 = front_valid[FRONT_STAGES-1] & side_s4[13];
  assign pack_s4 = side_s4[12];
  assign mul_s4 = front_valid[FRONT_STAGES-1] & side_s4[11];
  assign negate_s4 = side_s4[10];
  assign acc_s4 = side_s4[9:6];
  assign dst_s4 = side_s4[5:0];

  // Write a multiply straight back, with the negation applied to a nonzero word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_wb_valid <= 1'b0;
    end else begin
      mul_wb_valid <= mul_s4;
    end
  end

  always @(posedge clk) begin
    mul_wb_reg <= dst_s4;
    mul_wb_data <= product_word_s4
                 ^ {negate_s4 & ~product_word_s4[AMV_FP_ZERO_BIT], {AMV_FP_SIGN_BIT{1'b0}}};
  end

  // Convert a loaded matrix word to an accumulator addend
  assign addend_zero = load_word_s1[AMV_FP_ZERO_BIT];
  assign addend_sign = load_word_s1[AMV_FP_SIGN_BIT];
  assign addend_magnitude = {{(AMV_ACC_W - AMV_FP_MAN_W) {1'b0}}, load_word_s1[AMV_FP_MAN_W-1:0]}
                         << ({1'b0, load_word_s1[AMV_FP_EXP_MSB:AMV_FP_EXP_LSB]} + 7'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addend_valid_s2 <= 1'b0;
    end else begin
      addend_valid_s2 <= load_valid_s1;
    end
  end

  always @(posedge clk) begin
    addend_acc_s2 <= load_acc_s1;
    addend_carry_s2 <= !addend_zero && addend_sign;
    if (addend_zero) begin
      addend_s2 <= {AMV_ACC_W{1'b0}};
    end else if (addend_sign) begin
      addend_s2 <= ~addend_magnitude;
    end else begin
      addend_s2 <= addend_magnitude;
    end
  end

  // Delay the addend three cycles to meet the product term of its instruction
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addend_valid_s3 <= 1'b0;
      addend_valid_s3b <= 1'b0;
      addend_valid_s4_q <= 1'b0;
    end else begin
      addend_valid_s3 <= addend_valid_s2;
      addend_valid_s3b <= addend_valid_s3;
      addend_valid_s4_q <= addend_valid_s3b;
    end
  end

  always @(posedge clk) begin
    addend_s3 <= {addend_acc_s2, addend_carry_s2, addend_s2};
    addend_s3b <= addend_s3;
    addend_s4_bus <= addend_s3b;
  end

  assign addend_valid_s4 = addend_valid_s4_q;
  assign addend_acc_s4 = addend_s4_bus[ADDEND_W-1-:4];
  assign addend_carry_s4 = addend_s4_bus[AMV_ACC_W];
  assign addend_s4 = addend_s4_bus[AMV_ACC_W-1:0];

  // Merge the addend into the term when both go to one accumulator
  assign same_acc = mac_s4 && addend_valid_s4 && (acc_s4 == addend_acc_s4);

  amv_pcs_add #(
      .SEG_W(SEG_W),
      .SEGS (SEGS)
  ) u_merge (
      .a_sum  (leaf_sum_s4),
      .a_carry({{(CARRY_W - 1) {1'b0}}, leaf_carry_s4}),
      .b_sum  (addend_s4),
      .b_carry({{(CARRY_W - 1) {1'b0}}, addend_carry_s4}),
      .sum    (merged_sum),
      .carry  (merged_carry)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port0_valid_s5 <= 1'b0;
      port1_valid_s5 <= 1'b0;
    end else begin
      port0_valid_s5 <= mac_s4;
      port1_valid_s5 <= addend_valid_s4 && !same_acc;
    end
  end

  always @(posedge clk) begin
    port0_pack_s5 <= pack_s4;
    port0_acc_s5 <= acc_s4;
    port0_dst_s5 <= dst_s4;
    port0_sum_s5 <= same_acc ? merged_sum : leaf_sum_s4;
    port0_carry_s5 <= same_acc ? merged_carry : {{(CARRY_W - 1) {1'b0}}, leaf_carry_s4};
    port1_acc_s5 <= addend_acc_s4;
    port1_sum_s5 <= addend_s4;
    port1_carry_s5 <= {{(CARRY_W - 1) {1'b0}}, addend_carry_s4};
  end

  // Accumulate, one update per port and cycle
  amv_pcs_add #(
      .SEG_W(SEG_W),
      .SEGS (SEGS)
  ) u_port0 (
      .a_sum  (acc_sum[port0_acc_s5]),
      .a_carry(acc_carry[port0_acc_s5]),
      .b_sum  (port0_sum_s5),
      .b_carry(port0_carry_s5),
      .sum    (port0_new_sum),
      .carry  (port0_new_carry)
  );

  amv_pcs_add #(
      .SEG_W(SEG_W),
      .SEGS (SEGS)
  ) u_port1 (
      .a_sum  (acc_sum[port1_acc_s5]),
      .a_carry(acc_carry[port1_acc_s5]),
      .b_sum  (port1_sum_s5),
      .b_carry(port1_carry_s5),
      .sum    (port1_new_sum),
      .carry  (port1_new_carry)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < ACCS; index = index + 1) begin
        acc_sum[index]   <= {AMV_ACC_W{1'b0}};
        acc_carry[index] <= {CARRY_W{1'b0}};
      end
    end else if (clear) begin
      for (index = 0; index < ACCS; index = index + 1) begin
        acc_sum[index]   <= {AMV_ACC_W{1'b0}};
        acc_carry[index] <= {CARRY_W{1'b0}};
      end
    end else begin
      if (port1_valid_s5) begin
        acc_sum[port1_acc_s5]   <= port1_new_sum;
        acc_carry[port1_acc_s5] <= port1_new_carry;
      end
      if (port0_valid_s5) begin
        acc_sum[port0_acc_s5]   <= port0_pack_s5 ? {AMV_ACC_W{1'b0}} : port0_new_sum;
        acc_carry[port0_acc_s5] <= port0_pack_s5 ? {CARRY_W{1'b0}} : port0_new_carry;
      end
    end
  end

  // Place each segment's saved carries at the segment's low bits
  generate
    for (segment = 0; segment < SEGS; segment = segment + 1) begin : g_carry
      assign carry_vector[segment*SEG_W+:SEG_W] = {{(SEG_W - 2) {1'b0}}, port0_new_carry[2*segment+:2]};
    end
  endgenerate

  // Resolve the packed sum in three 32-bit carry steps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_valid_s6 <= 1'b0;
      resolve_valid_s7 <= 1'b0;
      resolve_valid_s8 <= 1'b0;
      resolve_valid_s9 <= 1'b0;
    end else begin
      resolve_valid_s6 <= port0_valid_s5 && port0_pack_s5 && !clear;
      resolve_valid_s7 <= resolve_valid_s6;
      resolve_valid_s8 <= resolve_valid_s7;
      resolve_valid_s9 <= resolve_valid_s8;
    end
  end

  assign low_total = {1'b0, resolve_sum_s6[RESOLVE_W-1:0]} + {1'b0, resolve_carry_s6[RESOLVE_W-1:0]};
  assign mid_total = {1'b0, resolve_sum_s7[2*RESOLVE_W-1:RESOLVE_W]}
                   + {1'b0, resolve_carry_s7[2*RESOLVE_W-1:RESOLVE_W]}
                   + {{RESOLVE_W{1'b0}}, resolve_c1_s7};
  assign high_total = resolve_sum_s8[3*RESOLVE_W-1:2*RESOLVE_W]
                    + resolve_carry_s8[3*RESOLVE_W-1:2*RESOLVE_W]
                    + {{(RESOLVE_W - 1) {1'b0}}, resolve_c2_s8};

  always @(posedge clk) begin
    resolve_dst_s6 <= port0_dst_s5;
    resolve_sum_s6 <= port0_new_sum;
    resolve_carry_s6 <= carry_vector;
    resolve_dst_s7 <= resolve_dst_s6;
    resolve_sum_s7 <= resolve_sum_s6[AMV_ACC_W-1:RESOLVE_W];
    resolve_carry_s7 <= resolve_carry_s6[AMV_ACC_W-1:RESOLVE_W];
    resolve_low_s7 <= low_total[RESOLVE_W-1:0];
    resolve_c1_s7 <= low_total[RESOLVE_W];
    resolve_dst_s8 <= resolve_dst_s7;
    resolve_sum_s8 <= resolve_sum_s7[AMV_ACC_W-1:2*RESOLVE_W];
    resolve_carry_s8 <= resolve_carry_s7[AMV_ACC_W-1:2*RESOLVE_W];
    resolve_low_s8 <= {mid_total[RESOLVE_W-1:0], resolve_low_s7};
    resolve_c2_s8 <= mid_total[RESOLVE_W];
    resolve_dst_s9 <= resolve_dst_s8;
    resolve_value_s9 <= {high_total, resolve_low_s8};
  end

  amv_fp_pack #(
      .IN_W (AMV_ACC_W),
      .FRAC (AMV_ACC_FRAC),
      .TAG_W(6)
  ) u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (resolve_valid_s9),
      .in_value    (resolve_value_s9),
      .in_overflow (1'b0),
      .in_tag      (resolve_dst_s9),
      .out_valid   (pack_wb_valid),
      .out_word    (pack_wb_data),
      .out_overflow(pack_overflow),
      .out_tag     (pack_wb_reg)
  );

  // Collect overflow from terms, products and packed sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow <= 1'b0;
    end else if (clear) begin
      overflow <= 1'b0;
    end else if ((mac_s4 && term_overflow_s4) || (mul_s4 && product_overflow_s4)
                 || (pack_wb_valid && pack_overflow)) begin
      overflow <= 1'b1;
    end
  end

  assign busy = op_valid || (|front_valid) || addend_valid_s2 || addend_valid_s3
              || addend_valid_s3b || addend_valid_s4 || load_valid_s1 || port0_valid_s5 || port1_valid_s5 || mul_wb_valid
              || resolve_valid_s6 || resolve_valid_s7 || resolve_valid_s8
              || resolve_valid_s9 || pack_wb_valid;

endmodule
