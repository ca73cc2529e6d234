// L1 cache proof harness
module amv_l1_cache_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [2:0] in_mask,
    input logic [5:0] in_addr,
    input logic [11:0] in_weight,
    input logic [11:0] in_value,
    input logic       in_eor,
    input logic [1:0] in_row,
    input logic       out_ready
);

  localparam int ENTRIES = 4;
  localparam int ENTRY_W = 2;
  localparam int LANES = 3;
  localparam int MERGE_MAX = 8;
  localparam int QUEUE_DEPTH = 4;
  localparam int RECORD_W = 69;

  // Lane fields in the record layout: column, row, weight, value, end of row
  function automatic logic [RECORD_W-1:0] record(logic eor, logic [25:0] value, logic [15:0] weight,
                                                 logic [11:0] row, logic [13:0] col);
    return {eor, value, weight, row, col};
  endfunction

  function automatic logic [25:0] subpixel(logic [1:0] tag);
    return {11'd0, tag[1], 13'd0, tag[0]};
  endfunction

  logic [23:0] l1_in_mask;
  logic [1655:0] l1_in_data;
  logic l1_in_ready;
  logic l1_out_valid;
  logic [68:0] l1_out_data;
  logic [ENTRY_W:0] l1_level;

  always_comb begin
    l1_in_mask = {21'd0, in_mask};
    l1_in_data = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      l1_in_data[lane*RECORD_W+:RECORD_W] = {1'b0, 22'd0, in_value[lane*4+:4], 12'd0, in_weight[lane*4+:4],
                                             subpixel(in_addr[lane*2+:2])};
    end
    if (in_eor) begin
      l1_in_data[RECORD_W-1:0] = record(1'b1, 26'd0, 16'd0, {10'd0, in_row}, 14'd0);
    end
  end

  amv_l1_cache #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .l1_in_valid (in_valid),
      .l1_in_ready (l1_in_ready),
      .l1_in_mask  (l1_in_mask),
      .l1_in_data  (l1_in_data),
      .l1_out_valid(l1_out_valid),
      .l1_out_ready(out_ready),
      .l1_out_data (l1_out_data),
      .l1_level    (l1_level)
  );

  // Start in reset, then run
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Legal groups: a token has no lanes, and the lanes of a group hold different subpixels
  always_comb begin
    if (in_eor) assume (in_mask == '0);
    for (int first = 0; first < LANES; first++) begin
      for (int second = first + 1; second < LANES; second++) begin
        if (in_mask[first] && in_mask[second]) assume (in_addr[first*2+:2] != in_addr[second*2+:2]);
      end
    end
  end

  // Hold a group until it is taken
  logic past_wait = 1'b0;
  logic [35:0] past_group;
  always_ff @(posedge clk) begin
    past_wait <= rst_n && in_valid && !l1_in_ready;
    past_group <= {in_mask, in_addr, in_weight, in_value, in_eor, in_row};
  end

  always_comb begin
    if (past_wait) assume (in_valid && {in_mask, in_addr, in_weight, in_value, in_eor, in_row} == past_group);
  end

  // Groups taken and not yet merged, oldest first
  logic [35:0] queue [QUEUE_DEPTH];
  logic [2:0] queue_count;
  logic [35:0] head;
  logic [2:0] head_mask;
  logic [5:0] head_addr;
  logic [11:0] head_weight;
  logic [11:0] head_value;
  logic head_eor;
  logic [1:0] head_row;
  assign head = queue[0];
  assign {head_mask, head_addr, head_weight, head_value, head_eor, head_row} = head;

  // Reference cache in allocation order, oldest in slot 0
  logic [ENTRY_W:0] model_used;
  logic [1:0] model_addr [ENTRIES];
  logic [7:0] model_weight [ENTRIES];
  logic [7:0] model_value [ENTRIES];
  logic [3:0] model_count [ENTRIES];

  // Expected output records
  logic [RECORD_W-1:0] expect_record [2];
  logic [1:0] expect_count;

  logic accept;
  logic evict;
  logic in_take;
  logic out_take;
  assign accept = dut.group_accept;
  assign evict = dut.evict;
  assign in_take = in_valid && l1_in_ready;
  assign out_take = l1_out_valid && out_ready;

  // Decide the head group against the reference
  logic [ENTRIES-1:0] lane_hit [LANES];
  logic [LANES-1:0] lane_miss;
  logic [2:0] miss_count;
  logic full_hit;
  logic fits;
  always_comb begin
    miss_count = '0;
    full_hit = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        lane_hit[lane][entry] = head_mask[lane] && entry < model_used && model_addr[entry] == head_addr[lane*2+:2];
        if (lane_hit[lane][entry] && model_count[entry] == MERGE_MAX) full_hit = 1'b1;
      end
      lane_miss[lane] = head_mask[lane] && lane_hit[lane] == '0;
      miss_count = miss_count + lane_miss[lane];
    end
    fits = !full_hit && {1'b0, miss_count} <= ENTRIES - model_used;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= '0;
      model_used <= '0;
      expect_count <= '0;
    end else begin
      logic [2:0] count;
      logic [1:0] waiting;
      logic [ENTRY_W:0] used;

      // Queue groups in, merged groups out
      count = queue_count;
      if (accept) begin
        for (int slot = 0; slot < QUEUE_DEPTH - 1; slot++) queue[slot] <= queue[slot+1];
        count = count - 1'b1;
      end
      if (in_take) begin
        queue[count[1:0]] <= {in_mask, in_addr, in_weight, in_value, in_eor, in_row};
        count = count + 1'b1;
      end
      queue_count <= count;

      // Records leave, evictions and tokens come in
      waiting = expect_count;
      if (out_take) begin
        expect_record[0] <= expect_record[1];
        waiting = waiting - 1'b1;
      end
      if (evict) begin
        expect_record[waiting[0]] <= record(1'b0, 26'(model_value[0]), 16'(model_weight[0]),
                                            {11'd0, model_addr[0][1]}, {13'd0, model_addr[0][0]});
        waiting = waiting + 1'b1;
      end else if (accept && head_eor) begin
        expect_record[waiting[0]] <= record(1'b1, 26'd0, 16'd0, {10'd0, head_row}, 14'd0);
        waiting = waiting + 1'b1;
      end
      expect_count <= waiting;

      // Evict the oldest, or merge hits and append misses in lane order
      used = model_used;
      if (evict) begin
        for (int entry = 0; entry < ENTRIES - 1; entry++) begin
          model_addr[entry] <= model_addr[entry+1];
          model_weight[entry] <= model_weight[entry+1];
          model_value[entry] <= model_value[entry+1];
          model_count[entry] <= model_count[entry+1];
        end
        used = used - 1'b1;
      end else if (accept && !head_eor) begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (lane_hit[lane][entry]) begin
              model_weight[entry] <= model_weight[entry] + head_weight[lane*4+:4];
              model_value[entry] <= model_value[entry] + head_value[lane*4+:4];
              model_count[entry] <= model_count[entry] + 1'b1;
            end
          end
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane_miss[lane]) begin
            model_addr[used[ENTRY_W-1:0]] <= head_addr[lane*2+:2];
            model_weight[used[ENTRY_W-1:0]] <= 8'(head_weight[lane*4+:4]);
            model_value[used[ENTRY_W-1:0]] <= 8'(head_value[lane*4+:4]);
            model_count[used[ENTRY_W-1:0]] <= 4'd1;
            used = used + 1'b1;
          end
        end
      end
      model_used <= used;
    end
  end

  // Two valid entries for one subpixel
  logic duplicate;
  always_comb begin
    duplicate = 1'b0;
    for (int first = 0; first < ENTRIES; first++) begin
      for (int second = first + 1; second < ENTRIES; second++) begin
        if (dut.entry_valid[first] && dut.entry_valid[second] &&
            dut.entry_addr[first] == dut.entry_addr[second]) begin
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
`else
      p_level : assert (l1_level == model_used);
      p_accept_legal : assert (!accept || (queue_count != '0 && (head_eor ? model_used == '0 : fits)));
      p_evict_legal : assert (!evict || (queue_count != '0 && model_used != '0 && (head_eor || !fits)));
      p_one_action : assert (!(accept && evict));
      p_out_expected : assert (!l1_out_valid || expect_count != '0);
      p_out_record : assert (!l1_out_valid || l1_out_data == expect_record[0]);
      p_queue_room : assert (queue_count <= 3'd3);
`endif
    end
  end

endmodule
