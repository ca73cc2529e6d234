// L1 cache checker
module amv_l1_cache_checker #(
    parameter int ENTRIES = 32,
    parameter int ENTRY_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               l1_in_valid,
    input logic               l1_in_ready,
    input logic [       23:0] l1_in_mask,
    input logic [     1655:0] l1_in_data,
    input logic               l1_out_valid,
    input logic               l1_out_ready,
    input logic [       68:0] l1_out_data,
    input logic [ENTRIES-1:0] entry_valid,
    input logic [       25:0] entry_addr  [ENTRIES],
    input logic [       15:0] entry_weight[ENTRIES],
    input logic               group_accept,
    input logic               group_eor,
    input logic [       23:0] group_mask,
    input logic [     1655:0] group_data,
    input logic               evict,
    input logic [ENTRY_W-1:0] head,
    input logic [  ENTRY_W:0] used
);

  localparam int LANES = 24;
  localparam int RECORD_W = 69;
  localparam int WEIGHT_LSB = 26;

  logic             duplicate;
  logic [     63:0] weight_in;
  logic [     63:0] weight_out;
  logic [     63:0] resident;
  logic [     63:0] group_weight;
  logic [ENTRY_W:0] valid_count;

  // Look for two entries holding one subpixel, and sum what is resident
  always_comb begin
    duplicate = 1'b0;
    resident = '0;
    valid_count = '0;
    for (int first = 0; first < ENTRIES; first++) begin
      if (entry_valid[first]) begin
        resident += entry_weight[first];
        valid_count++;
      end
      for (int second = first + 1; second < ENTRIES; second++) begin
        if (entry_valid[first] && entry_valid[second] && entry_addr[first] == entry_addr[second]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  always_comb begin
    group_weight = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (group_mask[lane]) begin
        group_weight += group_data[lane*RECORD_W+WEIGHT_LSB+:16];
      end
    end
  end

  // Keep running weight sums of what was taken and evicted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_in  <= '0;
      weight_out <= '0;
    end else begin
      if (group_accept && !group_eor) begin
        weight_in <= weight_in + group_weight;
      end
      if (evict) begin
        weight_out <= weight_out + entry_weight[head];
      end
    end
  end

  // Invariants
  a_unique_entries :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate)
  else $error("L1 holds two entries for one subpixel");

  a_weight_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) weight_in == weight_out + resident)
  else
    $error(
        "L1 weight lost or duplicated: in %0d out %0d resident %0d", weight_in, weight_out, resident
    );

  a_used_matches :
  assert property (@(posedge clk) disable iff (!rst_n) valid_count == used && used <= ENTRIES)
  else $error("L1 entry count %0d differs from valid entries %0d", used, valid_count);

  a_no_accept_and_evict :
  assert property (@(posedge clk) disable iff (!rst_n) !(group_accept && evict))
  else $error("L1 accepted a group and evicted in one cycle");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1_out_valid && !l1_out_ready |=> l1_out_valid && $stable(
      l1_out_data
  ))
  else $error("L1 output dropped or changed before it was taken");

  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1_in_valid && !l1_in_ready |=> l1_in_valid && $stable(
      l1_in_mask
  ) && $stable(
      l1_in_data
  ))
  else $error("L1 input dropped or changed before it was taken");

  // A token leaves only once every entry is out, and eviction takes the oldest entry
  logic [25:0] evicted_addr;
  logic [15:0] evicted_weight;

  always_ff @(posedge clk) begin
    if (evict) begin
      evicted_addr   <= entry_addr[head];
      evicted_weight <= entry_weight[head];
    end
  end

  a_token_flushes :
  assert property (@(posedge clk) disable iff (!rst_n) group_accept && group_eor |-> used == 0)
  else $error("L1 passed a token with %0d entries held", used);

  a_evict_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict |-> entry_valid[head] ##1 l1_out_valid && !l1_out_data[68] &&
      l1_out_data[25:0] == evicted_addr && l1_out_data[41:26] == evicted_weight)
  else $error("L1 evicted other than its oldest entry");

endmodule
