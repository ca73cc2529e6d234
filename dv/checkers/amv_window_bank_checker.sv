// Window bank checker
module amv_window_bank_checker #(
    parameter int ADDR_W = 16,
    parameter int LATENCY = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              op_valid,
    input logic              op_clear,
    input logic              op_sweep,
    input logic [ADDR_W-1:0] op_addr,
    input logic [      15:0] op_weight,
    input logic [      25:0] op_value,
    input logic              old_valid,
    input logic              old_sweep,
    input logic [      23:0] old_weight,
    input logic [      33:0] old_value,
    input logic              s1_valid,
    input logic              s1_clear,
    input logic              s1_sweep,
    input logic [ADDR_W-1:0] s1_addr,
    input logic [      15:0] s1_weight,
    input logic [      25:0] s1_value,
    input logic              s1_from_s2,
    input logic              s1_from_s3,
    input logic              s1_from_s4,
    input logic              s2_valid,
    input logic              s2_clear,
    input logic              s2_sweep,
    input logic [ADDR_W-1:0] s2_addr,
    input logic [      15:0] s2_weight,
    input logic [      25:0] s2_value,
    input logic              s2_from_s3,
    input logic [      57:0] s2_base,
    input logic              s3_valid,
    input logic [ADDR_W-1:0] s3_addr,
    input logic [      57:0] s3_word,
    input logic [      57:0] s4_word,
    input logic [      57:0] ram_word,
    input logic [      57:0] base_word
);

  localparam int WORD_W = 58;

  // Reference sums of every address cleared since reset, applied in arrival order
  logic [23:0] ref_weight[int unsigned];
  logic [33:0] ref_value [int unsigned];
  logic [23:0] expect_weight[$];
  logic [33:0] expect_value [$];
  logic [LATENCY-1:0] expect_valid;
  logic [LATENCY-1:0] expect_known;
  logic [LATENCY-1:0] expect_sweep;
  logic [23:0] want_weight;
  logic [33:0] want_value;
  logic        sums_error;

  // Write of the cycle before, which a read issued with it cannot see
  logic              s4_valid;
  logic [ADDR_W-1:0] s4_addr;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s4_valid <= 1'b0;
    else s4_valid <= s3_valid;
  end

  always_ff @(posedge clk) s4_addr <= s3_addr;

  // Words the bank has written, kept across resets because the RAM keeps them. A word read
  // before any write is taken as the RAM's power-up contents.
  logic [WORD_W-1:0] written[int unsigned];
  logic [WORD_W-1:0] clear_word[2];
  logic              sums_kept_error;
  logic              expect_error;
  logic              ram_error;

  // Add or clear one operation on a word, bit WORD_W telling whether the word is known
  function automatic logic [WORD_W:0] apply(logic [WORD_W:0] word, logic hit, logic clear,
                                            logic [15:0] weight, logic [25:0] value);
    if (!hit) return word;
    if (clear) return {1'b1, {WORD_W{1'b0}}};
    return {word[WORD_W], word[WORD_W-1:24] + {8'd0, value}, word[23:0] + {8'd0, weight}};
  endfunction

  // Stored word of an address, with the write of the third stage in place
  function automatic logic [WORD_W:0] stored(int unsigned address);
    if (s3_valid && s3_addr == ADDR_W'(address)) return {1'b1, s3_word};
    if (written.exists(address)) return {1'b1, written[address]};
    return '0;
  endfunction

  function automatic logic [WORD_W:0] before_s1(int unsigned address);
    return apply(stored(address), s2_valid && s2_addr == ADDR_W'(address), s2_clear, s2_weight, s2_value);
  endfunction

  function automatic logic [WORD_W:0] current(int unsigned address);
    return apply(before_s1(address), s1_valid && s1_addr == ADDR_W'(address), s1_clear, s1_weight,
                 s1_value);
  endfunction

  // Compare the stages with the reference and the written words, on the state before this edge.
  // Only an address in flight can change its stored word or its reference sums, so checking
  // those four addresses in every cycle covers every address.
  task automatic check_stages();
    logic [ADDR_W-1:0] address[4];
    logic [3:0] in_flight;
    address = '{s1_addr, s2_addr, s3_addr, s4_addr};
    in_flight = {s4_valid, s3_valid, s2_valid, s1_valid};
    sums_kept_error = 1'b0;
    for (int stage = 0; stage < 4; stage++) begin
      if (in_flight[stage] && ref_weight.exists(address[stage]) &&
          current(address[stage]) != {1'b1, ref_value[address[stage]], ref_weight[address[stage]]}) begin
        sums_kept_error = 1'b1;
      end
    end

    expect_error = (expect_known[0] && before_s1(s1_addr) != {1'b1, clear_word[0]}) ||
        (expect_known[1] && base_word != clear_word[1]);

    ram_error = 1'b0;
    if (s1_valid && !s1_from_s4) begin
      if (!written.exists(s1_addr)) written[s1_addr] = ram_word;
      else if (ram_word != written[s1_addr]) ram_error = 1'b1;
    end
    if (s2_valid && !s2_from_s3 && (!written.exists(s2_addr) || s2_base != written[s2_addr])) ram_error = 1'b1;
    if (s4_valid && (!written.exists(s4_addr) || s4_word != written[s4_addr])) ram_error = 1'b1;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_kept_error = 1'b0;
      expect_error = 1'b0;
      ram_error = 1'b0;
      ref_weight.delete();
      ref_value.delete();
      expect_weight.delete();
      expect_value.delete();
      expect_valid = '0;
      expect_known = '0;
      expect_sweep = '0;
      sums_error = 1'b0;
    end else begin
      // Check only while a stage or an expected clear is in flight, because an idle bank can set
      // none of the three flags and the check costs simulation time in every bank and cycle
      if (s1_valid || s2_valid || s3_valid || s4_valid || expect_known[1:0] != '0) begin
        check_stages();
      end else begin
        sums_kept_error = 1'b0;
        expect_error = 1'b0;
        ram_error = 1'b0;
      end
      sums_error = 1'b0;
      if (old_valid && expect_known[LATENCY-1]) begin
        want_weight = expect_weight.pop_front();
        want_value = expect_value.pop_front();
        sums_error = old_weight != want_weight || old_value != want_value;
      end
      clear_word[1] = clear_word[0];
      if (op_valid && op_clear && ref_weight.exists(op_addr)) clear_word[0] = {ref_value[op_addr], ref_weight[op_addr]};
      if (s3_valid) written[s3_addr] = s3_word;
      expect_valid = {expect_valid[LATENCY-2:0], op_valid && op_clear};
      expect_sweep = {expect_sweep[LATENCY-2:0], op_valid && op_clear && op_sweep};
      expect_known = {expect_known[LATENCY-2:0], op_valid && op_clear && ref_weight.exists(op_addr)};
      if (op_valid && op_clear) begin
        if (ref_weight.exists(op_addr)) begin
          expect_weight.push_back(ref_weight[op_addr]);
          expect_value.push_back(ref_value[op_addr]);
        end
        ref_weight[op_addr] = '0;
        ref_value[op_addr] = '0;
      end else if (op_valid && ref_weight.exists(op_addr)) begin
        ref_weight[op_addr] = ref_weight[op_addr] + op_weight;
        ref_value[op_addr] = ref_value[op_addr] + op_value;
      end
    end
  end

  // A clear returns the sums of every operation before it, and leaves zero
  a_clear_output :
  assert property (@(posedge clk) disable iff (!rst_n) old_valid == expect_valid[LATENCY-1])
  else $error("%m: old sums without a clear, or a clear without them");

  a_old_sums :
  assert property (@(posedge clk) disable iff (!rst_n) !sums_error)
  else $error("%m: a clear returned weight sum %0d, expected %0d", $past(old_weight), want_weight);

  // The sweep flag of a clear leaves with its old sums
  a_sweep_flag :
  assert property (@(posedge clk) disable iff (!rst_n) old_valid |-> old_sweep == expect_sweep[LATENCY-1])
  else $error("%m: old sums left with the wrong sweep flag");

  // Each stage knows which older writes in flight share its address, as the proof's invariant
  // states it
  a_forward_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!s1_valid || (s1_from_s2 == (s2_valid && s2_addr == s1_addr) &&
                     s1_from_s3 == (s3_valid && s3_addr == s1_addr) &&
                     s1_from_s4 == (s4_valid && s4_addr == s1_addr))) &&
      (!s2_valid || s2_from_s3 == (s3_valid && s3_addr == s2_addr)))
  else $error("%m: a forwarding flag differs from the addresses in flight");

  // A word read from the RAM, or taken into the second stage, without a forwarding flag is the
  // stored one, and so is the word written last
  a_forward_ram :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_error)
  else $error("%m: a word read from the RAM differs from the word written to that address");

  // The stored word, with the operations in flight applied, gives the reference sums
  a_sums_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !sums_kept_error)
  else $error("%m: a stored word with the stages applied differs from the reference sums");

  // The clear flags, sweep flags and expected sums follow the first two stages
  a_stages_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid == {old_valid, s2_valid && s2_clear, s1_valid && s1_clear} &&
      (expect_sweep & expect_valid) == (expect_valid & {old_sweep, s2_sweep, s1_sweep}) &&
      (expect_known & ~expect_valid) == '0 && (expect_sweep & ~expect_valid) == '0)
  else $error("%m: the clear flags of the stages differ from the clears issued");

  a_expect_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !expect_error)
  else $error("%m: the sums ahead of a clear in the first two stages differ from the reference");

endmodule
