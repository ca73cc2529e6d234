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
    input logic [ADDR_W-1:0] s1_addr,
    input logic              s1_from_s2,
    input logic              s1_from_s3,
    input logic              s1_from_s4,
    input logic              s2_valid,
    input logic [ADDR_W-1:0] s2_addr,
    input logic              s2_from_s3,
    input logic              s3_valid,
    input logic [ADDR_W-1:0] s3_addr
);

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_weight.delete();
      ref_value.delete();
      expect_weight.delete();
      expect_value.delete();
      expect_valid = '0;
      expect_known = '0;
      expect_sweep = '0;
      sums_error = 1'b0;
    end else begin
      sums_error = 1'b0;
      if (old_valid && expect_known[LATENCY-1]) begin
        want_weight = expect_weight.pop_front();
        want_value = expect_value.pop_front();
        sums_error = old_weight != want_weight || old_value != want_value;
      end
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
  logic              s4_valid;
  logic [ADDR_W-1:0] s4_addr;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s4_valid <= 1'b0;
    else s4_valid <= s3_valid;
  end

  always_ff @(posedge clk) s4_addr <= s3_addr;

  a_forward_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!s1_valid || (s1_from_s2 == (s2_valid && s2_addr == s1_addr) &&
                     s1_from_s3 == (s3_valid && s3_addr == s1_addr) &&
                     s1_from_s4 == (s4_valid && s4_addr == s1_addr))) &&
      (!s2_valid || s2_from_s3 == (s3_valid && s3_addr == s2_addr)))
  else $error("%m: a forwarding flag differs from the addresses in flight");

endmodule
