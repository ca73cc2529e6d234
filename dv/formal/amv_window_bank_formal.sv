// Window bank proof harness
module amv_window_bank_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       op_valid,
    input logic       op_clear,
    input logic       op_sweep,
    input logic [1:0] op_addr,
    input logic [3:0] weight,
    input logic [3:0] value
);

  localparam int DEPTH = 4;
  localparam int ADDR_W = 2;
  localparam int LATENCY = 3;

  logic old_valid;
  logic old_sweep;
  logic [23:0] old_weight;
  logic [33:0] old_value;

  amv_window_bank #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .op_valid  (op_valid),
      .op_clear  (op_clear),
      .op_sweep  (op_sweep),
      .op_addr   (op_addr),
      .op_weight ({12'd0, weight}),
      .op_value  ({22'd0, value}),
      .old_valid (old_valid),
      .old_sweep (old_sweep),
      .old_weight(old_weight),
      .old_value (old_value)
  );

  // Start in reset, then clear every address before adding, as the window does. The first
  // clear of an address returns the power-up contents, which are not checked.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  logic [DEPTH-1:0] cleared;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cleared <= '0;
    else if (op_valid && op_clear) cleared[op_addr] <= 1'b1;
  end

  always_comb begin
    if (op_valid && !op_clear) assume (cleared[op_addr]);
  end

  // Reference sums, applied in arrival order
  logic [23:0] ref_weight [DEPTH];
  logic [33:0] ref_value [DEPTH];
  logic [LATENCY-1:0] expect_valid;
  logic [LATENCY-1:0] expect_known;
  logic [LATENCY-1:0] expect_sweep;
  logic [23:0] expect_weight [LATENCY];
  logic [33:0] expect_value [LATENCY];

  always_ff @(posedge clk) begin
    if (op_valid) begin
      if (op_clear) begin
        ref_weight[op_addr] <= '0;
        ref_value[op_addr] <= '0;
      end else begin
        ref_weight[op_addr] <= ref_weight[op_addr] + weight;
        ref_value[op_addr] <= ref_value[op_addr] + value;
      end
    end
    expect_weight[0] <= ref_weight[op_addr];
    expect_value[0] <= ref_value[op_addr];
    for (int stage = 1; stage < LATENCY; stage++) begin
      expect_weight[stage] <= expect_weight[stage-1];
      expect_value[stage] <= expect_value[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= '0;
      expect_known <= '0;
      expect_sweep <= '0;
    end else begin
      expect_sweep <= {expect_sweep[LATENCY-2:0], op_valid && op_clear && op_sweep};
      expect_valid <= {expect_valid[LATENCY-2:0], op_valid && op_clear};
      expect_known <= {expect_known[LATENCY-2:0], op_valid && op_clear && cleared[op_addr]};
    end
  end

`ifdef INVARIANTS
  // Strengthening invariants of the induction. The reference sums are those of every operation
  // issued, so the bank's stored word, overwritten by the write of the third stage, must give
  // them once the operations of the first and second stages are applied to it.
  localparam int WORD_W = 58;

  logic s4_valid;
  logic [ADDR_W-1:0] s4_addr;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s4_valid <= 1'b0;
    else s4_valid <= dut.s3_valid;
  end

  always_ff @(posedge clk) s4_addr <= dut.s3_addr;

  function automatic logic [WORD_W-1:0] apply(logic [WORD_W-1:0] word, logic hit, logic clear,
                                              logic [15:0] op_weight, logic [25:0] op_value);
    if (!hit) return word;
    if (clear) return '0;
    return {word[WORD_W-1:24] + {8'd0, op_value}, word[23:0] + {8'd0, op_weight}};
  endfunction

  logic [WORD_W-1:0] stored [DEPTH];
  logic [WORD_W-1:0] before_s1 [DEPTH];
  logic [WORD_W-1:0] current [DEPTH];
  logic sums_kept;
  always_comb begin
    sums_kept = 1'b1;
    for (int address = 0; address < DEPTH; address++) begin
      stored[address] = dut.s3_valid && dut.s3_addr == ADDR_W'(address) ? dut.s3_word :
                        dut.u_ram.g_flop.mem[address];
      before_s1[address] = apply(stored[address], dut.s2_valid && dut.s2_addr == ADDR_W'(address),
                                 dut.s2_clear, dut.s2_weight, dut.s2_value);
      current[address] = apply(before_s1[address], dut.s1_valid && dut.s1_addr == ADDR_W'(address),
                               dut.s1_clear, dut.s1_weight, dut.s1_value);
      if (cleared[address] && current[address] != {ref_value[address], ref_weight[address]}) sums_kept = 1'b0;
    end
  end

  always_comb begin
    if (rst_n && started) begin
      p_sums_kept : assert (sums_kept);
      p_stages_kept : assert (expect_valid == {old_valid, dut.s2_valid && dut.s2_clear, dut.s1_valid && dut.s1_clear} &&
                              (expect_sweep & expect_valid) == (expect_valid & {old_sweep, dut.s2_sweep, dut.s1_sweep}) &&
                              (expect_known & ~expect_valid) == '0 && (expect_sweep & ~expect_valid) == '0);
      p_forward_kept : assert ((!dut.s1_valid ||
                                (dut.s1_from_s2 == (dut.s2_valid && dut.s2_addr == dut.s1_addr) &&
                                 dut.s1_from_s3 == (dut.s3_valid && dut.s3_addr == dut.s1_addr) &&
                                 dut.s1_from_s4 == (s4_valid && s4_addr == dut.s1_addr) &&
                                 (dut.s1_from_s4 || dut.ram_word == dut.u_ram.g_flop.mem[dut.s1_addr]))) &&
                               (!dut.s2_valid ||
                                (dut.s2_from_s3 == (dut.s3_valid && dut.s3_addr == dut.s2_addr) &&
                                 (dut.s2_from_s3 || dut.s2_base == dut.u_ram.g_flop.mem[dut.s2_addr]))) &&
                               (!s4_valid || dut.s4_word == dut.u_ram.g_flop.mem[s4_addr]));
      p_expect_kept : assert ((!expect_known[0] ||
                               {expect_value[0], expect_weight[0]} == before_s1[dut.s1_addr]) &&
                              (!expect_known[1] || {expect_value[1], expect_weight[1]} == dut.base_word));
    end
  end
`endif

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_clear_output : assert (old_valid == expect_valid[LATENCY-1]);
      p_sweep_flag : assert (!old_valid || old_sweep == expect_sweep[LATENCY-1]);
      p_old_sums : assert (!expect_known[LATENCY-1] || (old_weight == expect_weight[LATENCY-1] &&
                                          old_value == expect_value[LATENCY-1]));
    end
  end

endmodule
