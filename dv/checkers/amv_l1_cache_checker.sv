// L1 cache checker
module amv_l1_cache_checker #(
    parameter int ENTRIES   = 64,
    parameter int ENTRY_W   = 6,
    parameter int MERGE_MAX = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               l1_in_valid,
    input logic               l1_in_ready,
    input logic [       23:0] l1_in_mask,
    input logic [     1655:0] l1_in_data,
    input logic               l1_out_valid,
    input logic               l1_out_ready,
    input logic [        3:0] l1_out_mask,
    input logic [      279:0] l1_out_data,
    input logic [ENTRIES-1:0] entry_valid,
    input logic [       25:0] entry_addr  [ENTRIES],
    input logic [       15:0] entry_weight[ENTRIES],
    input logic [        3:0] entry_count [ENTRIES],
    input logic               next_valid,
    input logic               next_take,
    input logic [       23:0] next_mask,
    input logic [     1655:0] next_data,
    input logic [       23:0] compare_mask,
    input logic [      623:0] compare_addr,
    input logic               group_valid,
    input logic               group_stale,
    input logic               group_merge,
    input logic               token_go,
    input logic [       23:0] group_mask,
    input logic [     1655:0] group_data,
    input logic [       23:0] group_miss,
    input logic [ENTRY_W-1:0] group_slot  [     24],
    input logic               evict_valid,
    input logic [ENTRY_W-1:0] evict_base,
    input logic [        2:0] evict_count,
    input logic               pend_valid,
    input logic               pend_read,
    input logic [ENTRY_W-1:0] pend_base,
    input logic [        2:0] pend_count,
    input logic [        3:0] read_mask,
    input logic [  ENTRY_W:0] used,
    input logic [  ENTRY_W:0] l1_level
);

  localparam int LANES = 24;
  localparam int CONTRIB_W = 69;
  localparam int REC_W = 70;
  localparam int RECORDS = 4;
  localparam int FRAME_END = 4095;
  localparam int ADDR_W = 26;

  logic             duplicate;
  logic             count_bad;
  logic [     63:0] resident_count;
  logic [     63:0] resident_weight;
  logic [     63:0] pending_count;
  logic [     63:0] pending_weight;
  logic [     63:0] read_group_count;
  logic [     63:0] read_group_weight;
  logic [     63:0] group_count;
  logic [     63:0] group_weight;
  logic [ENTRY_W:0] valid_entries;
  logic [    623:0] compare_expected;

  // Look for two open entries of one subpixel, and sum what the entries hold
  always_comb begin
    duplicate = 1'b0;
    count_bad = 1'b0;
    resident_count = '0;
    resident_weight = '0;
    valid_entries = '0;
    for (int first = 0; first < ENTRIES; first++) begin
      if (entry_valid[first]) begin
        resident_count += entry_count[first];
        resident_weight += entry_weight[first];
        valid_entries++;
        if (entry_count[first] == 0 || entry_count[first] > MERGE_MAX) count_bad = 1'b1;
      end
      for (int second = first + 1; second < ENTRIES; second++) begin
        if (entry_valid[first] && entry_valid[second] && entry_count[first] < MERGE_MAX &&
            entry_count[second] < MERGE_MAX && entry_addr[first] == entry_addr[second]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // Sum the evicted entries not yet read and the group being merged
  always_comb begin
    pending_count = '0;
    pending_weight = '0;
    read_group_count = '0;
    read_group_weight = '0;
    for (int index = 0; index < RECORDS; index++) begin
      if (evict_valid && index < evict_count) begin
        pending_count += entry_count[ENTRY_W'(evict_base+index)];
        pending_weight += entry_weight[ENTRY_W'(evict_base+index)];
      end
      if (pend_valid && index < pend_count) begin
        pending_count += entry_count[ENTRY_W'(pend_base+index)];
        pending_weight += entry_weight[ENTRY_W'(pend_base+index)];
        read_group_count += entry_count[ENTRY_W'(pend_base+index)];
        read_group_weight += entry_weight[ENTRY_W'(pend_base+index)];
      end
    end
    group_count  = '0;
    group_weight = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (group_mask[lane]) begin
        group_count += 1;
        group_weight += group_data[lane*CONTRIB_W+26+:16];
      end
    end
  end

  // Count contributions and weight merged and read out, groups in and out, records out
  logic [63:0] merged_count;
  logic [63:0] merged_weight;
  logic [63:0] read_count;
  logic [63:0] read_weight;
  logic [63:0] groups_in;
  logic [63:0] groups_done;
  logic [63:0] groups_read;
  logic [63:0] groups_out;
  logic [63:0] records_read;
  logic [63:0] records_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merged_count <= '0;
      merged_weight <= '0;
      read_count <= '0;
      read_weight <= '0;
      groups_in <= '0;
      groups_done <= '0;
      groups_read <= '0;
      groups_out <= '0;
      records_read <= '0;
      records_out <= '0;
    end else begin
      if (group_merge) begin
        merged_count  <= merged_count + group_count;
        merged_weight <= merged_weight + group_weight;
      end
      if (pend_read) begin
        read_count   <= read_count + read_group_count;
        read_weight  <= read_weight + read_group_weight;
        groups_read  <= groups_read + 1;
        records_read <= records_read + $countones(read_mask);
      end
      if (l1_in_valid && l1_in_ready) groups_in <= groups_in + 1;
      if (group_merge || token_go) groups_done <= groups_done + 1;
      if (l1_out_valid && l1_out_ready) begin
        groups_out  <= groups_out + 1;
        records_out <= records_out + $countones(l1_out_mask);
      end
    end
  end

  // Give every allocation a sequence number and check that entries are read in that order
  logic [31:0] entry_sequence [ENTRIES];
  logic [31:0] allocated;
  logic [31:0] read_sequence;
  logic        order_bad;

  logic [31:0] lane_sequence  [  LANES];
  logic [31:0] allocated_next;

  always_comb begin
    allocated_next = allocated;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_sequence[lane] = allocated_next;
      if (group_miss[lane]) allocated_next = allocated_next + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated <= '0;
      read_sequence <= '0;
    end else begin
      if (group_merge) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (group_miss[lane]) entry_sequence[group_slot[lane]] <= lane_sequence[lane];
        end
        allocated <= allocated_next;
      end
      if (pend_read) read_sequence <= read_sequence + pend_count;
    end
  end

  always_comb begin
    order_bad = 1'b0;
    for (int index = 0; index < RECORDS; index++) begin
      if (pend_read && index < pend_count && entry_sequence[ENTRY_W'(pend_base+index)] != read_sequence + index) begin
        order_bad = 1'b1;
      end
    end
  end

  // Track the frame tag at the port
  logic out_tag;
  logic mask_bad;
  logic token_bad;
  logic tag_bad;
  logic frame_end_out;

  always_comb begin
    mask_bad = !(l1_out_mask inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});
    token_bad = 1'b0;
    tag_bad = 1'b0;
    frame_end_out = 1'b0;
    for (int index = 0; index < RECORDS; index++) begin
      if (l1_out_mask[index]) begin
        if (l1_out_data[index*REC_W+69] != out_tag) tag_bad = 1'b1;
        if (l1_out_data[index*REC_W+68]) begin
          if (index != RECORDS - 1 && l1_out_mask[index+1]) token_bad = 1'b1;
          if (l1_out_data[index*REC_W+14+:12] == 12'(FRAME_END)) frame_end_out = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_tag <= 1'b0;
    else if (l1_out_valid && l1_out_ready && frame_end_out) out_tag <= ~out_tag;
  end

  // Handshakes
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1_in_valid && !l1_in_ready |=> l1_in_valid && $stable(
      l1_in_mask
  ) && $stable(
      l1_in_data
  ))
  else $error("L1 input dropped or changed before it was taken");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1_out_valid && !l1_out_ready |=> l1_out_valid && $stable(
      l1_out_mask
  ) && $stable(
      l1_out_data
  ))
  else $error("L1 output dropped or changed before it was taken");

  // Output groups
  a_out_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) l1_out_valid |-> !mask_bad)
  else $error("L1 output mask %b is not a prefix", l1_out_mask);

  a_token_last :
  assert property (@(posedge clk) disable iff (!rst_n) l1_out_valid |-> !token_bad)
  else $error("L1 token is not the last record of its group");

  a_frame_tag :
  assert property (@(posedge clk) disable iff (!rst_n) l1_out_valid |-> !tag_bad)
  else $error("L1 record carries the wrong frame tag");

  // Entries
  a_unique_entries :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate)
  else $error("L1 holds two open entries for one subpixel");

  a_merge_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !count_bad)
  else $error("L1 entry holds no contribution or more than %0d", MERGE_MAX);

  a_used_matches :
  assert property (@(posedge clk) disable iff (!rst_n) valid_entries == used && used <= ENTRIES)
  else $error("L1 entry count %0d differs from valid entries %0d", used, valid_entries);

  a_level_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1_level == used + (evict_valid ? evict_count : 0) + (pend_valid ? pend_count : 0))
  else $error("L1 level %0d differs from the entries held", l1_level);

  a_token_flushes :
  assert property (@(posedge clk) disable iff (!rst_n) token_go |-> used < RECORDS)
  else $error("L1 passed a token with %0d entries held", used);

  // Nothing lost or duplicated
  a_contributions_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merged_count == resident_count + pending_count + read_count)
  else
    $error(
        "L1 contributions lost or duplicated: merged %0d, held %0d, pending %0d, read %0d",
        merged_count,
        resident_count,
        pending_count,
        read_count
    );

  a_weight_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merged_weight == resident_weight + pending_weight + read_weight)
  else $error("L1 weight lost or duplicated");

  a_groups_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   groups_in - groups_done <= 3 && (next_valid || group_valid || groups_in == groups_done))
  else $error("L1 groups lost: %0d in, %0d merged or passed", groups_in, groups_done);

  a_records_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   groups_read - groups_out <= 2 && records_read >= records_out &&
                   (l1_out_valid || (groups_read == groups_out && records_read == records_out)))
  else $error("L1 output records lost or duplicated: %0d read, %0d out", records_read, records_out);

  // Compare register
  always_comb begin
    compare_expected = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      compare_expected[lane*ADDR_W+:ADDR_W] =
          group_stale ? group_data[lane*CONTRIB_W+:ADDR_W] : next_data[lane*CONTRIB_W+:ADDR_W];
    end
  end

  a_compare_source :
  assert property (@(posedge clk) disable iff (!rst_n)
                   group_stale || next_valid |->
                   compare_mask == (group_stale ? group_mask : next_mask) &&
                   compare_addr == compare_expected)
  else $error("L1 compare register differs from the group it should compare");

  a_next_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   next_valid && !next_take |=> next_valid && $stable(
      next_mask
  ) && $stable(
      next_data
  ))
  else $error("L1 input buffer dropped or changed a group before it was taken");

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_bad)
  else $error("L1 read an entry out of allocation order");

  // Weight and value still owed to each subpixel of each row segment, keyed by segment and
  // address, and the rows of the tokens inside
  longint unsigned owed_weight  [longint unsigned];
  longint unsigned owed_value   [longint unsigned];
  longint unsigned group_owed_w [longint unsigned];
  longint unsigned group_owed_v [longint unsigned];
  longint unsigned segment_keys [$];
  longint unsigned in_segment;
  longint unsigned out_segment;
  logic [11:0]     token_rows   [$];
  logic            address_error;
  logic            sums_error;
  logic            row_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_weight.delete();
      owed_value.delete();
      segment_keys.delete();
      token_rows.delete();
      in_segment = 0;
      out_segment = 0;
      address_error = 1'b0;
      sums_error = 1'b0;
      row_error = 1'b0;
    end else begin
      address_error = 1'b0;
      sums_error = 1'b0;
      row_error = 1'b0;

      // Pay the output group against its segment
      if (l1_out_valid && l1_out_ready) begin
        logic group_token;
        group_token = 1'b0;
        group_owed_w.delete();
        group_owed_v.delete();
        for (int index = 0; index < RECORDS; index++) begin
          if (l1_out_mask[index]) begin
            logic [REC_W-1:0] record;
            longint unsigned key;
            record = l1_out_data[index*REC_W+:REC_W];
            key = (out_segment << ADDR_W) | record[ADDR_W-1:0];
            if (record[68]) begin
              group_token = 1'b1;
              if (token_rows.size() == 0 || token_rows.pop_front() != record[25:14]) row_error = 1'b1;
            end else if (!owed_weight.exists(key)) begin
              address_error = 1'b1;
            end else begin
              if (!group_owed_w.exists(key)) begin
                group_owed_w[key] = 0;
                group_owed_v[key] = 0;
              end
              group_owed_w[key] += record[41:26];
              group_owed_v[key] += record[67:42];
            end
          end
        end
        foreach (group_owed_w[key]) begin
          if (group_owed_w[key] > owed_weight[key]) sums_error = 1'b1;
          owed_weight[key] -= group_owed_w[key];
          owed_value[key] -= group_owed_v[key];
        end
        if (group_token) begin
          while (segment_keys.size() != 0 && (segment_keys[0] >> ADDR_W) == out_segment) begin
            longint unsigned key;
            key = segment_keys.pop_front();
            if (owed_weight[key] != 0 || owed_value[key] != 0) sums_error = 1'b1;
            owed_weight.delete(key);
            owed_value.delete(key);
          end
          out_segment++;
        end
      end

      // Owe every contribution taken to its segment, and close the segment at a token
      if (l1_in_valid && l1_in_ready) begin
        if (l1_in_data[CONTRIB_W-1]) begin
          token_rows.push_back(l1_in_data[25:14]);
          in_segment++;
        end else begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (l1_in_mask[lane]) begin
              logic [CONTRIB_W-1:0] contribution;
              longint unsigned key;
              contribution = l1_in_data[lane*CONTRIB_W+:CONTRIB_W];
              key = (in_segment << ADDR_W) | contribution[ADDR_W-1:0];
              if (!owed_weight.exists(key)) begin
                owed_weight[key] = 0;
                owed_value[key] = 0;
                segment_keys.push_back(key);
              end
              owed_weight[key] += contribution[41:26];
              owed_value[key] += contribution[67:42];
            end
          end
        end
      end
    end
  end

  // Every record is for a subpixel sent in its segment, no group pays more weight than owed,
  // and a token leaves only when its segment is paid in full, with the row it came in with
  a_address_sent :
  assert property (@(posedge clk) disable iff (!rst_n) !address_error)
  else $error("L1 sent a record for a subpixel not sent in its row segment");

  a_sums_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !sums_error)
  else $error("L1 paid a subpixel more than it was owed, or a token left before its segment was paid");

  a_token_row :
  assert property (@(posedge clk) disable iff (!rst_n) !row_error)
  else $error("L1 token left with another row than it came in with");

endmodule
