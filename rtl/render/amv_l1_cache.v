// Render L1 subpixel cache
module amv_l1_cache #(
    parameter integer ENTRIES = 32,
    parameter integer ENTRY_W = 5
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          l1_in_valid,
    output wire          l1_in_ready,
    input  wire [  23:0] l1_in_mask,
    input  wire [1655:0] l1_in_data,
    output reg           l1_out_valid,
    input  wire          l1_out_ready,
    output reg  [  68:0] l1_out_data,
    output wire [ENTRY_W:0] l1_level
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"
  `include "amv_render.vh"

  localparam integer LANES = AMV_GROUP_LANES;
  localparam integer ADDR_W = AMV_PANEL_Y_W + AMV_SUBPIX_X_W;
  localparam integer COUNT_W = 4;
  localparam integer SLICE_W = LANES + LANES * AMV_CONTRIB_W;

  // Entries, oldest at the head
  reg  [         ENTRIES-1:0] entry_valid;
  reg  [          ADDR_W-1:0] entry_addr        [0:ENTRIES-1];
  reg  [    AMV_WEIGHT_W-1:0] entry_weight      [0:ENTRIES-1];
  reg  [     AMV_VALUE_W-1:0] entry_value       [0:ENTRIES-1];
  reg  [         COUNT_W-1:0] entry_count       [0:ENTRIES-1];
  reg  [         ENTRY_W-1:0] head;
  reg  [           ENTRY_W:0] used;

  wire                        group_valid;
  wire [           LANES-1:0] group_mask;
  wire [LANES*AMV_CONTRIB_W-1:0] group_data;
  wire                        group_eor;
  wire [  AMV_PANEL_Y_W-1:0]  group_token_row;

  reg  [         ENTRIES-1:0] hit               [0:LANES-1];
  reg  [           LANES-1:0] lane_hit;
  reg  [           LANES-1:0] lane_miss;
  reg  [         ENTRY_W-1:0] lane_slot         [0:LANES-1];
  reg  [           ENTRY_W:0] miss_count;
  reg                         full_hit;
  reg  [           ENTRY_W:0] free_count;
  wire                        out_free;
  reg                         group_accept;
  reg                         evict;

  integer lane;
  integer entry;

  // Hold the incoming group in a skid buffer
  amv_reg_slice #(
      .WIDTH(SLICE_W)
  ) u_in_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (l1_in_valid),
      .in_ready (l1_in_ready),
      .in_data  ({l1_in_mask, l1_in_data}),
      .out_valid(group_valid),
      .out_ready(group_accept),
      .out_data ({group_mask, group_data})
  );

  assign group_eor = group_data[AMV_CONTRIB_EOR_BIT];
  assign group_token_row = group_data[AMV_CONTRIB_ROW_LSB+:AMV_PANEL_Y_W];

  // Match every lane against every entry
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        hit[lane][entry] = group_mask[lane] & entry_valid[entry] &
            (entry_addr[entry] == group_data[lane*AMV_CONTRIB_W+:ADDR_W]);
      end
      lane_hit[lane]  = |hit[lane];
      lane_miss[lane] = group_mask[lane] & ~lane_hit[lane];
    end
  end

  // Count misses, rank them in lane order, and find hits on full entries
  always @(*) begin
    miss_count = {(ENTRY_W + 1) {1'b0}};
    full_hit   = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_slot[lane] = head + used[ENTRY_W-1:0] + miss_count[ENTRY_W-1:0];
      miss_count = miss_count + {{ENTRY_W{1'b0}}, lane_miss[lane]};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (hit[lane][entry] && entry_count[entry] == AMV_L1_MERGE_MAX[COUNT_W-1:0]) begin
          full_hit = 1'b1;
        end
      end
    end
    free_count = ENTRIES[ENTRY_W:0] - used;
  end

  // Accept the group, or evict the oldest entry to make room
  assign out_free = ~l1_out_valid | l1_out_ready;

  always @(*) begin
    group_accept = 1'b0;
    evict = 1'b0;
    if (group_valid) begin
      if (group_eor) begin
        evict = out_free & (used != {(ENTRY_W + 1) {1'b0}});
        group_accept = out_free & (used == {(ENTRY_W + 1) {1'b0}});
      end else if (miss_count <= free_count && !full_hit) begin
        group_accept = 1'b1;
      end else begin
        evict = out_free;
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
      if (group_accept && !group_eor) begin
        used <= used + miss_count;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (lane_miss[lane]) begin
            entry_valid[lane_slot[lane]] <= 1'b1;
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
    if (group_accept && !group_eor) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
          if (hit[lane][entry]) begin
            entry_weight[entry] <= entry_weight[entry] +
                group_data[lane*AMV_CONTRIB_W+AMV_CONTRIB_WEIGHT_LSB+:AMV_WEIGHT_W];
            entry_value[entry] <= entry_value[entry] +
                group_data[lane*AMV_CONTRIB_W+AMV_CONTRIB_VALUE_LSB+:AMV_VALUE_W];
            entry_count[entry] <= entry_count[entry] + 1'b1;
          end
        end
        if (lane_miss[lane]) begin
          entry_addr[lane_slot[lane]] <= group_data[lane*AMV_CONTRIB_W+:ADDR_W];
          entry_weight[lane_slot[lane]] <=
              group_data[lane*AMV_CONTRIB_W+AMV_CONTRIB_WEIGHT_LSB+:AMV_WEIGHT_W];
          entry_value[lane_slot[lane]] <=
              group_data[lane*AMV_CONTRIB_W+AMV_CONTRIB_VALUE_LSB+:AMV_VALUE_W];
          entry_count[lane_slot[lane]] <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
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
      l1_out_data <= {1'b1, {AMV_VALUE_W{1'b0}}, {AMV_WEIGHT_W{1'b0}}, group_token_row,
                      {AMV_SUBPIX_X_W{1'b0}}};
    end
  end

  assign l1_level = used;

endmodule
