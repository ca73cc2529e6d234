// Render L1 subpixel cache
module amv_l1_cache (
    clk,
    rst_n,
    l1_in_valid,
    l1_in_ready,
    l1_in_mask,
    l1_in_data,
    l1_out_valid,
    l1_out_ready,
    l1_out_mask,
    l1_out_data,
    l1_level
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"
  `include "amv_render.vh"

  parameter integer ENTRIES = 64;
  parameter integer ENTRY_W = 6;
  parameter integer RESERVE = 24;
  parameter integer MERGE_MAX = 8;

  // Lanes of a group, ranked in blocks. LANES must be an even multiple of BLOCK_LANES.
  parameter integer LANES = AMV_GROUP_LANES;
  parameter integer BLOCK_LANES = 6;

  input wire clk;
  input wire rst_n;
  input wire l1_in_valid;
  output wire l1_in_ready;
  input wire [LANES-1:0] l1_in_mask;
  input wire [LANES*AMV_CONTRIB_W-1:0] l1_in_data;
  output wire l1_out_valid;
  input wire l1_out_ready;
  output wire [AMV_L1_OUT_RECORDS-1:0] l1_out_mask;
  output wire [AMV_L1_OUT_W-1:0] l1_out_data;
  output wire [ENTRY_W:0] l1_level;

  localparam integer ADDR_W = AMV_PANEL_Y_W + AMV_SUBPIX_X_W;
  localparam integer COUNT_W = 4;
  localparam integer LEVEL_W = (ENTRY_W + 1 > 5) ? ENTRY_W + 1 : 5;
  localparam integer RANK_W = LEVEL_W;
  localparam integer RECORDS = AMV_L1_OUT_RECORDS;
  localparam integer PEND_W = 3;
  localparam integer SLICE_OUT_W = RECORDS + AMV_L1_OUT_W;
  localparam integer VALUE_LOW_W = 13;
  localparam integer VALUE_HIGH_W = AMV_VALUE_W - VALUE_LOW_W;
  localparam integer BLOCKS = LANES / BLOCK_LANES;
  localparam [LEVEL_W-1:0] EVICT_LEVEL = ENTRIES[LEVEL_W-1:0] - RESERVE[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] ENTRY_COUNT = ENTRIES[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] RECORD_COUNT = RECORDS[LEVEL_W-1:0];
  localparam [COUNT_W-1:0] COUNT_LAST = MERGE_MAX[COUNT_W-1:0] - 1'b1;

  // Entries in allocation order from head to tail
  reg     [            ENTRIES-1:0] entry_valid;
  reg     [             ADDR_W-1:0] entry_addr         [ 0:ENTRIES-1];
  reg     [       AMV_WEIGHT_W-1:0] entry_weight       [ 0:ENTRIES-1];
  reg     [        VALUE_LOW_W-1:0] entry_value_low    [ 0:ENTRIES-1];
  reg     [       VALUE_HIGH_W-1:0] entry_value_high   [ 0:ENTRIES-1];
  reg     [            ENTRIES-1:0] entry_value_carry;
  reg     [            COUNT_W-1:0] entry_count        [ 0:ENTRIES-1];
  reg     [            ENTRY_W-1:0] head;
  reg     [            ENTRY_W-1:0] tail;
  reg     [              ENTRY_W:0] used;

  // Evicted entries, held one cycle and then read into the output slice
  reg                               evict_valid;
  reg     [            ENTRY_W-1:0] evict_base;
  reg     [             PEND_W-1:0] evict_count;
  reg                               evict_token;
  reg     [      AMV_PANEL_Y_W-1:0] evict_row;
  reg                               evict_tag;
  reg                               pend_valid;
  reg     [            ENTRY_W-1:0] pend_base;
  reg     [             PEND_W-1:0] pend_count;
  reg                               pend_token;
  reg     [      AMV_PANEL_Y_W-1:0] pend_row;
  reg                               pend_tag;
  reg                               frame_tag;

  // Input buffer
  reg                               in_room;
  reg                               skid_valid;
  reg     [              LANES-1:0] skid_mask;
  reg     [LANES*AMV_CONTRIB_W-1:0] skid_data;
  wire                              in_push;
  wire                              next_free;

  // Compare stage
  reg                               next_valid;
  reg     [              LANES-1:0] next_mask;
  reg     [LANES*AMV_CONTRIB_W-1:0] next_data;
  wire                              next_take;
  reg     [              LANES-1:0] compare_mask;
  reg     [       LANES*ADDR_W-1:0] compare_addr;
  reg     [              LANES-1:0] compare_mask_next;
  reg     [       LANES*ADDR_W-1:0] compare_addr_next;
  reg     [             ADDR_W-1:0] entry_addr_next    [ 0:ENTRIES-1];
  reg     [            ENTRY_W-1:0] fill_offset        [   0:LANES-1];
  reg     [            ENTRY_W-1:0] fill_distance;
  reg     [              LANES-1:0] fill_lane;
  reg     [             ADDR_W-1:0] fill_addr;
  reg     [            ENTRIES-1:0] address_match      [   0:LANES-1];
  wire    [LANES*AMV_CONTRIB_W-1:0] compare_data;
  reg     [            ENTRIES-1:0] entry_open;
  reg     [            ENTRIES-1:0] entry_closing;
  reg     [            ENTRIES-1:0] entry_live;
  reg     [            ENTRIES-1:0] entry_match        [   0:LANES-1];
  reg     [              LANES-1:0] lane_open;
  reg     [              LANES-1:0] lane_closing;
  reg     [              LANES-1:0] fresh_match        [   0:LANES-1];
  reg     [              LANES-1:0] lane_fresh;
  reg     [              LANES-1:0] fresh_hit;
  reg     [       AMV_WEIGHT_W-1:0] fresh_weight       [   0:LANES-1];
  reg     [        AMV_VALUE_W-1:0] fresh_value        [   0:LANES-1];
  reg     [            2*LANES-1:0] outcome_miss;
  reg     [                    2:0] block_count        [0:2*BLOCKS-1];
  reg     [                    2:0] block_below        [ 0:2*LANES-1];
  reg     [             RANK_W-1:0] block_base         [0:2*BLOCKS-1];
  reg     [             RANK_W-1:0] outcome_miss_count [         0:1];
  reg     [              LANES-1:0] compare_miss;
  reg     [             RANK_W-1:0] compare_base       [  0:BLOCKS-1];
  reg     [                    2:0] compare_below      [   0:LANES-1];
  reg     [             RANK_W-1:0] compare_miss_count;
  reg     [            ENTRIES-1:0] compare_entry_hit;
  reg     [       AMV_WEIGHT_W-1:0] compare_weight     [ 0:ENTRIES-1];
  reg     [        AMV_VALUE_W-1:0] compare_value      [ 0:ENTRIES-1];

  // Merge stage
  reg                               group_valid;
  reg                               group_stale;
  wire                              group_wait;
  reg     [              LANES-1:0] group_mask;
  reg     [LANES*AMV_CONTRIB_W-1:0] group_data;
  reg     [              LANES-1:0] group_miss;
  reg     [            ENTRIES-1:0] group_entry_hit;
  reg     [       AMV_WEIGHT_W-1:0] group_entry_weight [ 0:ENTRIES-1];
  reg     [        AMV_VALUE_W-1:0] group_entry_value  [ 0:ENTRIES-1];
  reg     [       LANES*ADDR_W-1:0] group_addr;
  reg     [             RANK_W-1:0] group_base         [  0:BLOCKS-1];
  reg     [                    2:0] group_below        [   0:LANES-1];
  reg     [             RANK_W-1:0] group_miss_count;
  reg     [            ENTRY_W-1:0] group_slot         [   0:LANES-1];

  wire                              group_eor;
  wire    [      AMV_PANEL_Y_W-1:0] group_token_row;
  reg     [            LEVEL_W-1:0] free_count;
  wire                              fits;
  wire                              group_merge;
  wire                              token_go;
  wire                              group_accept;
  wire                              group_load;
  wire                              out_room;
  wire                              slice_ready;
  wire                              pend_read;
  wire                              pend_load;
  wire                              mark_open;
  reg     [             PEND_W-1:0] mark_count;
  wire    [            LEVEL_W-1:0] used_wide;
  wire    [            LEVEL_W-1:0] mark_wide;

  // Output slice input
  reg     [            RECORDS-1:0] read_mask;
  reg     [       AMV_L1_OUT_W-1:0] read_data;
  reg     [            ENTRY_W-1:0] read_index;

  integer                           lane;
  integer                           other;
  integer                           entry;
  integer                           block;
  integer                           outcome;
  integer                           member;
  integer                           record;

  // Hold the incoming group in a skid buffer, with ready low through reset
  assign in_push = l1_in_valid & in_room;
  assign next_free = ~next_valid | next_take;
  assign l1_in_ready = in_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
      skid_valid <= 1'b0;
      in_room <= 1'b0;
    end else if (next_free) begin
      next_valid <= skid_valid | in_push;
      skid_valid <= 1'b0;
      in_room <= 1'b1;
    end else if (in_push) begin
      skid_valid <= 1'b1;
      in_room <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (next_free) begin
      if (skid_valid) begin
        next_mask <= skid_mask;
        next_data <= skid_data;
      end else if (in_push) begin
        next_mask <= l1_in_mask;
        next_data <= l1_in_data;
      end
    end else if (in_push) begin
      skid_mask <= l1_in_mask;
      skid_data <= l1_in_data;
    end
  end

  // The addresses and mask to compare have their own register, loaded with the waiting group
  // when it goes stale and with the next group otherwise. A select in front of the compare
  // would put the fan-out of group_stale at the head of the longest path.
  always @(*) begin
    if (group_wait) begin
      compare_mask_next = group_mask;
    end else if (!next_free) begin
      compare_mask_next = next_mask;
    end else if (skid_valid) begin
      compare_mask_next = skid_mask;
    end else begin
      compare_mask_next = l1_in_mask;
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (group_wait) begin
        compare_addr_next[lane*ADDR_W+:ADDR_W] = group_data[lane*AMV_CONTRIB_W+:ADDR_W];
      end else if (!next_free) begin
        compare_addr_next[lane*ADDR_W+:ADDR_W] = next_data[lane*AMV_CONTRIB_W+:ADDR_W];
      end else if (skid_valid) begin
        compare_addr_next[lane*ADDR_W+:ADDR_W] = skid_data[lane*AMV_CONTRIB_W+:ADDR_W];
      end else begin
        compare_addr_next[lane*ADDR_W+:ADDR_W] = l1_in_data[lane*AMV_CONTRIB_W+:ADDR_W];
      end
    end
  end

  always @(posedge clk) begin
    compare_mask <= compare_mask_next;
    compare_addr <= compare_addr_next;
  end

  // Set the entry addresses that this cycle's merge fills. A lane fills the entry whose distance
  // from tail equals the lane's offset, the same slot as group_slot, but the offset and the
  // distance are found side by side instead of one behind the other. The slots of the missing
  // lanes differ, so their addresses are merged by an OR.
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      fill_offset[lane] = group_base[lane/BLOCK_LANES][ENTRY_W-1:0] +
          {{(ENTRY_W - 3) {1'b0}}, group_below[lane]};
    end
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      fill_distance = entry[ENTRY_W-1:0] - tail;
      fill_addr = {ADDR_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        fill_lane[lane] = group_merge & group_miss[lane] & (fill_offset[lane] == fill_distance);
        fill_addr = fill_addr |
            ({ADDR_W{fill_lane[lane]}} & group_data[lane*AMV_CONTRIB_W+:ADDR_W]);
      end
      entry_addr_next[entry] = (fill_lane != {LANES{1'b0}}) ? fill_addr : entry_addr[entry];
    end
  end

  // Compare addresses one cycle ahead. The registered match of a lane and an entry is that of
  // compare_addr and entry_addr in the next cycle, because both are loaded from the values
  // compared here, and a fill in this cycle is seen through entry_addr_next.
  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        address_match[lane][entry] <= compare_mask_next[lane] &
            (entry_addr_next[entry] == compare_addr_next[lane*ADDR_W+:ADDR_W]);
      end
    end
  end

  // Admission and eviction
  assign group_eor = group_data[AMV_CONTRIB_EOR_BIT];
  assign group_token_row = group_data[AMV_CONTRIB_ROW_LSB+:AMV_PANEL_Y_W];
  assign used_wide = {{(LEVEL_W - ENTRY_W - 1) {1'b0}}, used};
  assign fits = group_miss_count <= free_count;
  assign out_room = slice_ready;
  assign mark_wide = {{(LEVEL_W - PEND_W) {1'b0}}, mark_count};
  assign pend_read = pend_valid & out_room;
  assign pend_load = ~pend_valid | out_room;
  assign mark_open = ~evict_valid | pend_load;

  assign group_merge = group_valid & ~group_eor & ~group_stale & fits;
  assign token_go = group_valid & group_eor & mark_open & (used_wide < RECORD_COUNT);
  assign group_accept = group_merge | token_go;
  assign group_load = ~group_valid | group_accept | group_stale;
  assign next_take = ~group_valid | group_accept;
  assign group_wait = group_valid & ~group_eor & ~group_load;

  // A token flushes the cache and a group that does not fit makes room. Otherwise entries
  // leave only while fewer than RESERVE are free, so that the next group rarely waits.
  always @(*) begin
    mark_count = {PEND_W{1'b0}};
    if (mark_open) begin
      if (group_valid && (group_eor || (!group_stale && !fits))) begin
        mark_count = (used_wide > RECORD_COUNT) ? RECORDS[PEND_W-1:0] : used_wide[PEND_W-1:0];
      end else if (used_wide > EVICT_LEVEL) begin
        mark_count = (used_wide - EVICT_LEVEL > RECORD_COUNT) ? RECORDS[PEND_W-1:0] :
            used_wide[PEND_W-1:0] - EVICT_LEVEL[PEND_W-1:0];
      end
    end
  end

  // An entry evicted in this cycle stays in the compare, since a hit on it merges before it is
  // read. Behind a token every entry belongs to the previous row segment, so none is compared.
  // Entries that will be full after this cycle's merge are left out as well. Such an entry is
  // kept apart in entry_closing because the merge flag arrives late, behind the fit test.
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      entry_open[entry] = entry_valid[entry] & ~(group_valid & group_eor) &
          ((entry_count[entry] < COUNT_LAST) |
           ((entry_count[entry] == COUNT_LAST) & ~group_entry_hit[entry]));
      entry_closing[entry] = entry_valid[entry] & ~(group_valid & group_eor) &
          (entry_count[entry] == COUNT_LAST) & group_entry_hit[entry];
      entry_live[entry] = entry_open[entry] | (entry_closing[entry] & ~group_merge);
    end
  end

  // Compare a waiting group again, since entries that it hit may have been evicted
  assign compare_data = group_stale ? group_data : next_data;

  // Match against the entries
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      entry_match[lane] = address_match[lane];
      lane_open[lane] = |(entry_match[lane] & entry_open);
      lane_closing[lane] = |(entry_match[lane] & entry_closing);
    end
  end

  // Match against the misses that the merge stage allocates in this cycle. Their addresses are
  // read from group_addr, a copy kept apart from group_data, which also drives the entry writes.
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      group_slot[lane] = tail + group_base[lane/BLOCK_LANES][ENTRY_W-1:0] +
          {{(ENTRY_W - 3) {1'b0}}, group_below[lane]};
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (other = 0; other < LANES; other = other + 1) begin
        fresh_match[lane][other] = group_miss[other] & compare_mask[lane] &
            (group_addr[other*ADDR_W+:ADDR_W] == compare_addr[lane*ADDR_W+:ADDR_W]);
      end
      lane_fresh[lane] = |fresh_match[lane];
    end
  end

  // Find the misses both with and without a merge in this cycle
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      outcome_miss[lane] = compare_mask[lane] & ~lane_open[lane] & ~lane_closing[lane];
      outcome_miss[LANES+lane] = compare_mask[lane] & ~lane_open[lane] & ~lane_fresh[lane];
    end
  end

  // Rank the misses of each outcome in lane order, six lanes to a block to keep the adder
  // chain short. The merge flag then only selects between the two ranks, and the block base
  // is added to the rank in the merge stage.
  always @(*) begin
    for (outcome = 0; outcome < 2; outcome = outcome + 1) begin
      for (block = 0; block < BLOCKS; block = block + 1) begin
        block_count[outcome*BLOCKS+block] = 3'd0;
        for (member = 0; member < BLOCK_LANES; member = member + 1) begin
          block_below[outcome*LANES+block*BLOCK_LANES+member] = block_count[outcome*BLOCKS+block];
          block_count[outcome*BLOCKS+block] = block_count[outcome*BLOCKS+block] +
              {2'b00, outcome_miss[outcome*LANES+block*BLOCK_LANES+member]};
        end
      end
      block_base[outcome*BLOCKS] = {RANK_W{1'b0}};
      for (block = 1; block < BLOCKS; block = block + 1) begin
        block_base[outcome*BLOCKS+block] = block_base[outcome*BLOCKS+block-1] +
            {{(RANK_W - 3) {1'b0}}, block_count[outcome*BLOCKS+block-1]};
      end
      outcome_miss_count[outcome] = {RANK_W{1'b0}};
      for (block = 0; block < BLOCKS; block = block + 2) begin
        outcome_miss_count[outcome] = outcome_miss_count[outcome] +
            ({{(RANK_W - 3) {1'b0}}, block_count[outcome*BLOCKS+block]} +
             {{(RANK_W - 3) {1'b0}}, block_count[outcome*BLOCKS+block+1]});
      end
    end
  end

  // Select the outcome of this cycle's merge
  always @(*) begin
    compare_miss = group_merge ? outcome_miss[LANES+:LANES] : outcome_miss[0+:LANES];
    compare_miss_count = group_merge ? outcome_miss_count[1] : outcome_miss_count[0];
    for (block = 0; block < BLOCKS; block = block + 1) begin
      compare_base[block] = group_merge ? block_base[BLOCKS+block] : block_base[block];
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      compare_below[lane] = group_merge ? block_below[LANES+lane] : block_below[lane];
    end
  end

  // Gather the weight and value of the lane that merges into each fresh entry
  always @(*) begin
    for (other = 0; other < LANES; other = other + 1) begin
      fresh_hit[other] = 1'b0;
      fresh_weight[other] = {AMV_WEIGHT_W{1'b0}};
      fresh_value[other] = {AMV_VALUE_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (fresh_match[lane][other]) begin
          fresh_hit[other] = 1'b1;
          fresh_weight[other] = fresh_weight[other] |
              compare_data[lane*AMV_CONTRIB_W+AMV_CONTRIB_WEIGHT_LSB+:AMV_WEIGHT_W];
          fresh_value[other] = fresh_value[other] |
              compare_data[lane*AMV_CONTRIB_W+AMV_CONTRIB_VALUE_LSB+:AMV_VALUE_W];
        end
      end
    end
  end

  // Select the lane that merges into each entry
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      compare_entry_hit[entry] = 1'b0;
      compare_weight[entry] = {AMV_WEIGHT_W{1'b0}};
      compare_value[entry] = {AMV_VALUE_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (entry_match[lane][entry]) begin
          compare_entry_hit[entry] = 1'b1;
          compare_weight[entry] = compare_weight[entry] |
              compare_data[lane*AMV_CONTRIB_W+AMV_CONTRIB_WEIGHT_LSB+:AMV_WEIGHT_W];
          compare_value[entry] = compare_value[entry] |
              compare_data[lane*AMV_CONTRIB_W+AMV_CONTRIB_VALUE_LSB+:AMV_VALUE_W];
        end
      end
      if (!entry_live[entry]) begin
        compare_entry_hit[entry] = 1'b0;
        compare_weight[entry] = {AMV_WEIGHT_W{1'b0}};
        compare_value[entry] = {AMV_VALUE_W{1'b0}};
      end
      for (other = 0; other < LANES; other = other + 1) begin
        if (group_merge && group_slot[other] == entry[ENTRY_W-1:0]) begin
          compare_entry_hit[entry] = compare_entry_hit[entry] | fresh_hit[other];
          compare_weight[entry] = compare_weight[entry] | fresh_weight[other];
          compare_value[entry] = compare_value[entry] | fresh_value[other];
        end
      end
    end
  end

  // Load the merge stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
      group_stale <= 1'b0;
    end else if (group_load) begin
      group_valid <= group_stale | next_valid;
      group_stale <= 1'b0;
    end else if (group_wait) begin
      group_stale <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (group_load) begin
      group_mask       <= compare_mask;
      group_data       <= compare_data;
      group_addr       <= compare_addr;
      group_miss       <= compare_miss;
      group_entry_hit  <= compare_entry_hit;
      group_miss_count <= compare_miss_count;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        group_entry_weight[entry] <= compare_weight[entry];
        group_entry_value[entry]  <= compare_value[entry];
      end
      for (block = 0; block < BLOCKS; block = block + 1) begin
        group_base[block] <= compare_base[block];
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        group_below[lane] <= compare_below[lane];
      end
    end
  end

  // Update the entry order and the evicted group
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {ENTRIES{1'b0}};
      head <= {ENTRY_W{1'b0}};
      tail <= {ENTRY_W{1'b0}};
      used <= {(ENTRY_W + 1) {1'b0}};
      free_count <= ENTRY_COUNT;
      evict_valid <= 1'b0;
      evict_count <= {PEND_W{1'b0}};
      evict_token <= 1'b0;
      pend_valid <= 1'b0;
      pend_count <= {PEND_W{1'b0}};
      pend_token <= 1'b0;
      frame_tag <= 1'b0;
    end else begin
      for (record = 0; record < RECORDS; record = record + 1) begin
        if (record[PEND_W-1:0] < mark_count) begin
          entry_valid[head+record[ENTRY_W-1:0]] <= 1'b0;
        end
      end
      if (group_merge) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (group_miss[lane]) begin
            entry_valid[group_slot[lane]] <= 1'b1;
          end
        end
        tail <= tail + group_miss_count[ENTRY_W-1:0];
      end
      head <= head + mark_wide[ENTRY_W-1:0];
      used <= used - mark_wide[ENTRY_W:0] +
          (group_merge ? group_miss_count[ENTRY_W:0] : {(ENTRY_W + 1) {1'b0}});
      free_count <= free_count -
          (group_merge ? group_miss_count : {LEVEL_W{1'b0}}) +
          (pend_read ? {{(LEVEL_W - PEND_W) {1'b0}}, pend_count} : {LEVEL_W{1'b0}});
      if (mark_open) begin
        evict_valid <= (mark_count != {PEND_W{1'b0}}) | token_go;
        evict_count <= mark_count;
        evict_token <= token_go;
      end
      if (pend_load) begin
        pend_valid <= evict_valid;
        pend_count <= evict_valid ? evict_count : {PEND_W{1'b0}};
        pend_token <= evict_valid & evict_token;
      end
      if (token_go && group_token_row == AMV_TOKEN_FRAME_END[AMV_PANEL_Y_W-1:0]) begin
        frame_tag <= ~frame_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (mark_open) begin
      evict_base <= head;
      evict_row  <= group_token_row;
      evict_tag  <= frame_tag;
    end
    if (pend_load) begin
      pend_base <= evict_base;
      pend_row  <= evict_row;
      pend_tag  <= evict_tag;
    end
  end

  // Merge hits and fill misses. The value sum is kept as two halves and the carry between them,
  // which is added one merge later or when the entry is read, so that no adder spans 26 bits.
  always @(posedge clk) begin
    if (group_merge) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (group_entry_hit[entry]) begin
          entry_weight[entry] <= entry_weight[entry] + group_entry_weight[entry];
          {entry_value_carry[entry], entry_value_low[entry]} <=
              {1'b0, entry_value_low[entry]} + {1'b0, group_entry_value[entry][VALUE_LOW_W-1:0]};
          entry_value_high[entry] <= entry_value_high[entry] +
              group_entry_value[entry][AMV_VALUE_W-1:VALUE_LOW_W] +
              {{(VALUE_HIGH_W - 1) {1'b0}}, entry_value_carry[entry]};
          entry_count[entry] <= entry_count[entry] + 1'b1;
        end
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (group_miss[lane]) begin
          entry_weight[group_slot[lane]] <=
              group_data[lane*AMV_CONTRIB_W+AMV_CONTRIB_WEIGHT_LSB+:AMV_WEIGHT_W];
          entry_value_low[group_slot[lane]] <=
              group_data[lane*AMV_CONTRIB_W+AMV_CONTRIB_VALUE_LSB+:VALUE_LOW_W];
          entry_value_high[group_slot[lane]] <=
              group_data[lane*AMV_CONTRIB_W+AMV_CONTRIB_VALUE_LSB+VALUE_LOW_W+:VALUE_HIGH_W];
          entry_value_carry[group_slot[lane]] <= 1'b0;
          entry_count[group_slot[lane]] <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      entry_addr[entry] <= entry_addr_next[entry];
    end
  end

  // Read the evicted entries, oldest first, and the token behind them
  always @(*) begin
    read_mask  = {RECORDS{1'b0}};
    read_data  = {AMV_L1_OUT_W{1'b0}};
    read_index = pend_base;
    for (record = 0; record < RECORDS; record = record + 1) begin
      read_index = pend_base + record[ENTRY_W-1:0];
      if (record[PEND_W-1:0] < pend_count) begin
        read_mask[record] = 1'b1;
        read_data[record*AMV_ACC_REC_W+:AMV_ACC_REC_W] = {
          pend_tag,
          1'b0,
          entry_value_high[read_index] + {{(VALUE_HIGH_W - 1) {1'b0}}, entry_value_carry[read_index]},
          entry_value_low[read_index],
          entry_weight[read_index],
          entry_addr[read_index]
        };
      end else if (pend_token && record[PEND_W-1:0] == pend_count) begin
        read_mask[record] = 1'b1;
        read_data[record*AMV_ACC_REC_W+:AMV_ACC_REC_W] = {
          pend_tag,
          1'b1,
          {AMV_VALUE_W{1'b0}},
          {AMV_WEIGHT_W{1'b0}},
          pend_row,
          {AMV_SUBPIX_X_W{1'b0}}
        };
      end
    end
  end

  // Hold the output groups in a skid buffer, so that eviction never waits on l1_out_ready
  amv_reg_slice #(
      .WIDTH(SLICE_OUT_W)
  ) u_out_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pend_read),
      .in_ready (slice_ready),
      .in_data  ({read_mask, read_data}),
      .out_valid(l1_out_valid),
      .out_ready(l1_out_ready),
      .out_data ({l1_out_mask, l1_out_data})
  );

  assign l1_level = ENTRY_COUNT[ENTRY_W:0] - free_count[ENTRY_W:0];

endmodule
