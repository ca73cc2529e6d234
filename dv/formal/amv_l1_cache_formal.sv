// L1 cache proof harness
module amv_l1_cache_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic [ 2:0] in_mask,
    input logic [ 5:0] in_addr,
    input logic [11:0] in_weight,
    input logic [11:0] in_value,
    input logic        in_eor,
    input logic [ 1:0] in_row,
    input logic        out_ready
);

  localparam int ENTRIES = 8;
  localparam int ENTRY_W = 3;
  localparam int RESERVE = 3;
  localparam int MERGE_MAX = 2;
  localparam int LANES = 3;
  localparam int CACHE_LANES = 4;
  localparam int BLOCK_LANES = 2;
  localparam int SUBPIXELS = 4;
  localparam int CONTRIB_W = 69;
  localparam int REC_W = 70;
  localparam int RECORDS = 4;
  localparam int SUM_W = 10;

  // Subpixel id to address, and token row 3 to the frame end
  function automatic logic [25:0] subpixel(logic [1:0] id);
    return {11'd0, id[1], 13'd0, id[0]};
  endfunction

  function automatic logic [11:0] token_row(logic [1:0] row);
    return row == 2'd3 ? 12'd4095 : {10'd0, row};
  endfunction

  logic [          CACHE_LANES-1:0] l1_in_mask;
  logic [CACHE_LANES*CONTRIB_W-1:0] l1_in_data;
  logic                             l1_in_ready;
  logic                             l1_out_valid;
  logic [                      3:0] l1_out_mask;
  logic [                    279:0] l1_out_data;
  logic [                ENTRY_W:0] l1_level;

  always_comb begin
    l1_in_mask = {1'b0, in_mask};
    l1_in_data = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (in_mask[lane]) begin
        l1_in_data[lane*CONTRIB_W+:CONTRIB_W] = {
          1'b0,
          22'd0,
          in_value[lane*4+:4],
          12'd0,
          in_weight[lane*4+:4],
          subpixel(in_addr[lane*2+:2])
        };
      end
    end
    if (in_eor) l1_in_data[CONTRIB_W-1:0] = {1'b1, 42'd0, token_row(in_row), 14'd0};
  end

  amv_l1_cache #(
      .ENTRIES    (ENTRIES),
      .ENTRY_W    (ENTRY_W),
      .RESERVE    (RESERVE),
      .MERGE_MAX  (MERGE_MAX),
      .LANES      (CACHE_LANES),
      .BLOCK_LANES(BLOCK_LANES)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .l1_in_valid (in_valid),
      .l1_in_ready (l1_in_ready),
      .l1_in_mask  (l1_in_mask),
      .l1_in_data  (l1_in_data),
      .l1_out_valid(l1_out_valid),
      .l1_out_ready(out_ready),
      .l1_out_mask (l1_out_mask),
      .l1_out_data (l1_out_data),
      .l1_level    (l1_level)
  );

  // Start in reset, then run
  `include "amv_formal_reset.svh"
  `AMV_FORMAL_RESET_ONCE

  // Legal groups: distinct subpixels, nonzero weights, a token without lanes
  logic [1:0] tokens_inside;

  always_comb begin
    if (in_eor) assume (in_mask == '0);
    if (!in_eor) assume (in_mask != '0);
    if (in_valid && in_eor) assume (tokens_inside == 2'd0);
    for (int lane = 0; lane < LANES; lane++) begin
      if (in_mask[lane]) assume (in_weight[lane*4+:4] != 4'd0);
      for (int other = lane + 1; other < LANES; other++) begin
        if (in_mask[lane] && in_mask[other]) assume (in_addr[lane*2+:2] != in_addr[other*2+:2]);
      end
    end
  end

  // Hold a group until it is taken
  logic past_wait = 1'b0;
  logic [35:0] past_group;
  always_ff @(posedge clk) begin
    past_wait  <= rst_n && in_valid && !l1_in_ready;
    past_group <= {in_mask, in_addr, in_weight, in_value, in_eor, in_row};
  end

  always_comb begin
    if (past_wait)
      assume (in_valid && {in_mask, in_addr, in_weight, in_value, in_eor, in_row} == past_group);
  end

  // Sums still owed per subpixel, for the output segment and the one behind it
  logic [SUM_W-1:0] owed_weight[2][SUBPIXELS];
  logic [SUM_W-1:0] owed_value[2][SUBPIXELS];
  logic in_segment;
  logic out_segment;
  logic out_tag;
  logic [11:0] pending_row;
  logic in_take;
  logic out_take;

  assign in_take  = in_valid && l1_in_ready;
  assign out_take = l1_out_valid && out_ready;

  // Split the output group by subpixel
  logic [SUM_W-1:0] group_weight[SUBPIXELS];
  logic [SUM_W-1:0] group_value[SUBPIXELS];
  logic group_token;
  logic [11:0] group_row;
  logic prefix_bad;
  logic token_bad;
  logic tag_bad;
  logic address_bad;
  logic weight_bad;

  always_comb begin
    prefix_bad = !(l1_out_mask inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});
    token_bad = 1'b0;
    tag_bad = 1'b0;
    address_bad = 1'b0;
    group_token = 1'b0;
    group_row = '0;
    for (int id = 0; id < SUBPIXELS; id++) begin
      group_weight[id] = '0;
      group_value[id]  = '0;
    end
    for (int index = 0; index < RECORDS; index++) begin
      logic [REC_W-1:0] record;
      record = l1_out_data[index*REC_W+:REC_W];
      if (l1_out_mask[index]) begin
        if (record[69] != out_tag) tag_bad = 1'b1;
        if (record[68]) begin
          if (index != RECORDS - 1 && l1_out_mask[index+1]) token_bad = 1'b1;
          group_token = 1'b1;
          group_row   = record[25:14];
        end else begin
          if (record[25:0] != subpixel({record[14], record[0]})) address_bad = 1'b1;
          group_weight[{record[14], record[0]}] += SUM_W'(record[41:26]);
          group_value[{record[14], record[0]}] += SUM_W'(record[67:42]);
        end
      end
    end
    weight_bad = 1'b0;
    for (int id = 0; id < SUBPIXELS; id++) begin
      if (group_weight[id] > owed_weight[out_segment][id]) weight_bad = 1'b1;
      if (group_token && (group_weight[id] != owed_weight[out_segment][id] ||
                          group_value[id] != owed_value[out_segment][id])) begin
        weight_bad = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int segment = 0; segment < 2; segment++) begin
        for (int id = 0; id < SUBPIXELS; id++) begin
          owed_weight[segment][id] <= '0;
          owed_value[segment][id]  <= '0;
        end
      end
      in_segment <= 1'b0;
      out_segment <= 1'b0;
      out_tag <= 1'b0;
      tokens_inside <= 2'd0;
      pending_row <= '0;
    end else begin
      logic [SUM_W-1:0] weight[2][SUBPIXELS];
      logic [SUM_W-1:0] value [2][SUBPIXELS];
      weight = owed_weight;
      value  = owed_value;
      if (in_take && !in_eor) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (in_mask[lane]) begin
            weight[in_segment][in_addr[lane*2+:2]] += SUM_W'(in_weight[lane*4+:4]);
            value[in_segment][in_addr[lane*2+:2]] += SUM_W'(in_value[lane*4+:4]);
          end
        end
      end
      if (out_take) begin
        for (int id = 0; id < SUBPIXELS; id++) begin
          weight[out_segment][id] -= group_weight[id];
          value[out_segment][id] -= group_value[id];
        end
      end
      owed_weight <= weight;
      owed_value  <= value;
      if (in_take && in_eor) begin
        in_segment  <= ~in_segment;
        pending_row <= token_row(in_row);
      end
      if (out_take && group_token) begin
        out_segment <= ~out_segment;
        if (group_row == 12'd4095) out_tag <= ~out_tag;
      end
      tokens_inside <= tokens_inside + (in_take && in_eor) - (out_take && group_token);
    end
  end

  // Two open entries for one subpixel, or an entry past the merge limit
  logic duplicate;
  logic count_bad;
  always_comb begin
    duplicate = 1'b0;
    count_bad = 1'b0;
    for (int first = 0; first < ENTRIES; first++) begin
      if (dut.entry_valid[first] && (dut.entry_count[first] == 0 || dut.entry_count[first] > MERGE_MAX)) begin
        count_bad = 1'b1;
      end
      for (int second = first + 1; second < ENTRIES; second++) begin
        if (dut.entry_valid[first] && dut.entry_valid[second] && dut.entry_count[first] < MERGE_MAX &&
            dut.entry_count[second] < MERGE_MAX && dut.entry_addr[first] == dut.entry_addr[second]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
`ifdef UNIQUE
      p_unique : assert (!duplicate);
      p_merge_limit : assert (!count_bad);
`else
      p_prefix : assert (!l1_out_valid || !prefix_bad);
      p_token_last : assert (!l1_out_valid || !token_bad);
      p_tag : assert (!l1_out_valid || !tag_bad);
      p_address : assert (!l1_out_valid || !address_bad);
      p_sums : assert (!l1_out_valid || !weight_bad);
      p_token_row : assert (!l1_out_valid || !group_token || group_row == pending_row);
`endif
    end
  end

endmodule
