// Render L1 subpixel cache
module amv_l1_cache #(
    parameter integer ENTRIES = 32,
    parameter integer ENTRY_W = 5
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             l1_in_valid,
    output wire             l1_in_ready,
    input  wire [     23:0] l1_in_mask,
    input  wire [   1655:0] l1_in_data,
    output reg              l1_out_valid,
    input  wire             l1_out_ready,
    output reg  [     68:0] l1_out_data,
    output wire [ENTRY_W:0] l1_level
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"
  `include "amv_render.vh"

  localparam integer LANES = AMV_GROUP_LANES;
  localparam integer LANE_W = 5;
  localparam integer ADDR_W = AMV_PANEL_Y_W + AMV_SUBPIX_X_W;
  localparam integer COUNT_W = 4;
  localparam integer SLICE_W = LANES + LANES * AMV_CONTRIB_W;
  localparam integer BLOCK_LANES = 6;
  localparam integer BLOCKS = LANES / BLOCK_LANES;

  // Entries, oldest at the head
  reg  [             ENTRIES-1:0] entry_valid;
  reg  [              ADDR_W-1:0] entry_addr        [0:ENTRIES-1];
  reg  [        AMV_WEIGHT_W-1:0] entry_weight      [0:ENTRIES-1];
  reg  [         AMV_VALUE_W-1:0] entry_value       [0:ENTRIES-1];
  reg  [             COUNT_W-1:0] entry_count       [0:ENTRIES-1];
  reg  [             ENTRY_W-1:0] head;
  reg  [               ENTRY_W:0] used;

  // Compare stage: the next group against the entries and the group being merged
  wire                            next_valid;
  wire [               LANES-1:0] next_mask;
  wire [LANES*AMV_CONTRIB_W-1:0] next_data;
  wire                            next_take;
  reg  [             ENTRIES-1:0] next_hit          [0:LANES-1];
  reg  [               LANES-1:0] next_miss;
  reg  [               LANES-1:0] next_fresh;
  reg  [             ENTRIES-1:0] next_resident_hit      [0:LANES-1];
  reg  [                     2:0] block_count       [0:BLOCKS-1];
  reg  [                     2:0] block_below       [0:LANES-1];
  reg  [               ENTRY_W:0] block_base        [0:BLOCKS];
  reg  [             ENTRIES-1:0] next_entry_hit;
  reg  [              LANE_W-1:0] next_entry_lane   [0:ENTRIES-1];
  reg  [        AMV_WEIGHT_W-1:0] next_entry_weight [0:ENTRIES-1];
  reg  [         AMV_VALUE_W-1:0] next_entry_value  [0:ENTRIES-1];
  reg  [               ENTRY_W:0] next_below        [0:LANES-1];
  reg  [               ENTRY_W:0] next_miss_count;
  reg  [             ENTRY_W-1:0] group_slot        [0:LANES-1];

  // Merge stage: the group whose hits and misses are known
  reg                             group_valid;

  // The mask of the merged group is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [               LANES-1:0] group_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [LANES*AMV_CONTRIB_W-1:0] group_data;
  reg  [               LANES-1:0] group_miss;
  reg  [             ENTRIES-1:0] group_entry_hit;
  reg  [              LANE_W-1:0] group_entry_lane  [0:ENTRIES-1];
  reg  [        AMV_WEIGHT_W-1:0] group_entry_weight[0:ENTRIES-1];
  reg  [         AMV_VALUE_W-1:0] group_entry_value [0:ENTRIES-1];
  reg  [               ENTRY_W:0] group_below       [0:LANES-1];
  reg  [               ENTRY_W:0] group_miss_count;

  wire                            group_eor;
  wire [       AMV_PANEL_Y_W-1:0] group_token_row;
  reg                             full_hit;
  wire [               ENTRY_W:0] free_count;
  wire                            out_free;
  reg                             group_accept;
  reg                             group_merge;
  reg                             evict;
  wire                            victim_hit;
  wire [              LANE_W-1:0] victim_lane;

  integer lane;
  integer other;
  integer entry;
  integer block;
  integer member;

  // Hold the incoming group in a skid buffer
  amv_reg_slice #(
      .WIDTH(SLICE_W)
  ) u_in_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (l1_in_valid),
      .in_ready (l1_in_ready),
      .in_data  ({l1_in_mask, l1_in_data}),
      .out_valid(next_valid),
      .out_ready(next_take),
      .out_data ({next_mask, next_data})
  );

  // Find where the merged group allocates its misses
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      group_slot[lane] = head + used[ENTRY_W-1:0] + group_below[lane][ENTRY_W-1:0];
    end
  end

  // Match the next group against the entries, and against the misses that the merged group
  // allocates if it is accepted in this cycle. The result is only kept when that happens.
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      next_fresh[lane] = 1'b0;
      next_hit[lane] = next_resident_hit[lane];
      for (other = 0; other < LANES; other = other + 1) begin
        if (group_valid && next_mask[lane] && group_miss[other] &&
            group_data[other*AMV_CONTRIB_W+:ADDR_W] == next_data[lane*AMV_CONTRIB_W+:ADDR_W]) begin
          next_fresh[lane] = 1'b1;
          next_hit[lane][group_slot[other]] = 1'b1;
        end
      end
    end
  end

  // Rank the misses in lane order, six lanes to a block so that no adder chain runs through
  // all 24 lanes
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      next_miss[lane] = next_mask[lane] & ~next_fresh[lane] & ~(|next_resident_hit[lane]);
    end
    for (block = 0; block < BLOCKS; block = block + 1) begin
      block_count[block] = 3'd0;
      for (member = 0; member < BLOCK_LANES; member = member + 1) begin
        block_below[block*BLOCK_LANES+member] = block_count[block];
        block_count[block] = block_count[block] + {2'b00, next_miss[block*BLOCK_LANES+member]};
      end
    end
    block_base[0] = {(ENTRY_W + 1) {1'b0}};
    for (block = 1; block <= BLOCKS; block = block + 1) begin
      block_base[block] = block_base[block-1] + {{(ENTRY_W - 2) {1'b0}}, block_count[block-1]};
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      next_below[lane] = block_base[lane/BLOCK_LANES] +
          {{(ENTRY_W - 2) {1'b0}}, block_below[lane]};
    end
    next_miss_count = block_base[BLOCKS];
  end

  // Keep the entry compare apart from the bypass for the miss test
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        next_resident_hit[lane][entry] = next_mask[lane] & entry_valid[entry] &
            (entry_addr[entry] == next_data[lane*AMV_CONTRIB_W+:ADDR_W]);
      end
    end
  end

  // Select the lane that merges into each entry
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      next_entry_hit[entry] = 1'b0;
      next_entry_lane[entry] = {LANE_W{1'b0}};
      next_entry_weight[entry] = {AMV_WEIGHT_W{1'b0}};
      next_entry_value[entry] = {AMV_VALUE_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (next_hit[lane][entry]) begin
          next_entry_hit[entry] = 1'b1;
          next_entry_lane[entry] = next_entry_lane[entry] | lane[LANE_W-1:0];
          next_entry_weight[entry] = next_entry_weight[entry] |
              next_data[lane*AMV_CONTRIB_W+AMV_CONTRIB_WEIGHT_LSB+:AMV_WEIGHT_W];
          next_entry_value[entry] = next_entry_value[entry] |
              next_data[lane*AMV_CONTRIB_W+AMV_CONTRIB_VALUE_LSB+:AMV_VALUE_W];
        end
      end
    end
  end

  // Accept the merged group, or evict the oldest entry to make room
  assign group_eor = group_data[AMV_CONTRIB_EOR_BIT];
  assign group_token_row = group_data[AMV_CONTRIB_ROW_LSB+:AMV_PANEL_Y_W];
  assign free_count = ENTRIES[ENTRY_W:0] - used;
  assign out_free = ~l1_out_valid | l1_out_ready;

  always @(*) begin
    full_hit = 1'b0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (group_entry_hit[entry] && entry_count[entry] == AMV_L1_MERGE_MAX[COUNT_W-1:0]) begin
        full_hit = 1'b1;
      end
    end
  end

  // Merge without waiting on the output, which only tokens and evictions need
  always @(*) begin
    group_merge = group_valid & ~group_eor & (group_miss_count <= free_count) & ~full_hit;
  end

  always @(*) begin
    group_accept = 1'b0;
    evict = 1'b0;
    if (group_valid) begin
      if (group_eor) begin
        evict = out_free & (used != {(ENTRY_W + 1) {1'b0}});
        group_accept = out_free & (used == {(ENTRY_W + 1) {1'b0}});
      end else if (group_miss_count <= free_count && !full_hit) begin
        group_accept = 1'b1;
      end else begin
        evict = out_free;
      end
    end
  end

  assign next_take = ~group_valid | group_accept;

  // Move the next group into the merge stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
    end else if (next_take) begin
      group_valid <= next_valid;
    end
  end

  // A lane whose entry is evicted while its group waits becomes a miss
  assign victim_hit = group_valid & evict & group_entry_hit[head];
  assign victim_lane = group_entry_lane[head];

  always @(posedge clk) begin
    if (next_take) begin
      group_mask       <= next_mask;
      group_data       <= next_data;
      group_miss       <= next_miss;
      group_entry_hit  <= next_entry_hit;
      group_miss_count <= next_miss_count;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        group_entry_lane[entry]   <= next_entry_lane[entry];
        group_entry_weight[entry] <= next_entry_weight[entry];
        group_entry_value[entry]  <= next_entry_value[entry];
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        group_below[lane] <= next_below[lane];
      end
    end else if (victim_hit) begin
      group_miss[victim_lane] <= 1'b1;
      group_entry_hit[head] <= 1'b0;
      group_miss_count <= group_miss_count + 1'b1;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (lane > victim_lane) begin
          group_below[lane] <= group_below[lane] + 1'b1;
        end
      end
    end
  end

  // Merge hits and fill misses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {ENTRIES{1'b0}};
      head <= {ENTRY_W{1'b0}};
      used <= {(ENTRY_W + 1) {1'b0}};
    end else begin
      if (group_merge) begin
        used <= used + group_miss_count;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (group_miss[lane]) begin
            entry_valid[group_slot[lane]] <= 1'b1;
          end
        end
      end
      if (evict) begin
        entry_valid[head] <= 1'b0;
        head <= head + 1'b1;
        used <= used - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (group_merge) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (group_entry_hit[entry]) begin
          entry_weight[entry] <= entry_weight[entry] + group_entry_weight[entry];
          entry_value[entry]  <= entry_value[entry] + group_entry_value[entry];
          entry_count[entry]  <= entry_count[entry] + 1'b1;
        end
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (group_miss[lane]) begin
          entry_addr[group_slot[lane]] <= group_data[lane*AMV_CONTRIB_W+:ADDR_W];
          entry_weight[group_slot[lane]] <=
              group_data[lane*AMV_CONTRIB_W+AMV_CONTRIB_WEIGHT_LSB+:AMV_WEIGHT_W];
          entry_value[group_slot[lane]] <=
              group_data[lane*AMV_CONTRIB_W+AMV_CONTRIB_VALUE_LSB+:AMV_VALUE_W];
          entry_count[group_slot[lane]] <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

  // Output register: evicted entries, then the token
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_out_valid <= 1'b0;
    end else if (out_free) begin
      l1_out_valid <= evict | (group_accept & group_eor);
    end
  end

  always @(posedge clk) begin
    if (evict) begin
      l1_out_data <= {1'b0, entry_value[head], entry_weight[head], entry_addr[head]};
    end else if (group_accept && group_eor) begin
      l1_out_data <= {
        1'b1, {AMV_VALUE_W{1'b0}}, {AMV_WEIGHT_W{1'b0}}, group_token_row, {AMV_SUBPIX_X_W{1'b0}}
      };
    end
  end

  assign l1_level = used;

endmodule
