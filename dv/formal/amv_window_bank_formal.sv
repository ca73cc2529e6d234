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

  // Four words in two groups of two, behind two register levels
  localparam int DEPTH = 4;
  localparam int ADDR_W = 2;
  localparam int LEVELS = 2;
  localparam int GROUP_DEPTH = 2;
  localparam int READ = 1 + 2 * LEVELS;
  localparam int ADD = READ + 1;
  localparam int WRITE = READ + 2;
  localparam int LOOP = WRITE;
  localparam int FAR = LOOP - 1;
  localparam int LATENCY = LOOP;

  logic        old_valid;
  logic        old_sweep;
  logic [23:0] old_weight;
  logic [33:0] old_value;

  amv_window_bank #(
      .DEPTH      (DEPTH),
      .ADDR_W     (ADDR_W),
      .LEVELS     (LEVELS),
      .GROUP_DEPTH(GROUP_DEPTH)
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
    if (!started)
      assume (!rst_n);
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
  logic [     23:0] ref_weight   [    DEPTH];
  logic [     33:0] ref_value    [    DEPTH];
  logic [LATENCY:1] expect_valid;
  logic [LATENCY:1] expect_known;
  logic [LATENCY:1] expect_sweep;
  logic [     23:0] expect_weight[1:LATENCY];
  logic [     33:0] expect_value [1:LATENCY];

  always_ff @(posedge clk) begin
    if (op_valid) begin
      if (op_clear) begin
        ref_weight[op_addr] <= '0;
        ref_value[op_addr]  <= '0;
      end else begin
        ref_weight[op_addr] <= ref_weight[op_addr] + weight;
        ref_value[op_addr]  <= ref_value[op_addr] + value;
      end
    end
    expect_weight[1] <= ref_weight[op_addr];
    expect_value[1]  <= ref_value[op_addr];
    for (int stage = 2; stage <= LATENCY; stage++) begin
      expect_weight[stage] <= expect_weight[stage-1];
      expect_value[stage]  <= expect_value[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= '0;
      expect_known <= '0;
      expect_sweep <= '0;
    end else begin
      expect_sweep <= {expect_sweep[LATENCY-1:1], op_valid && op_clear && op_sweep};
      expect_valid <= {expect_valid[LATENCY-1:1], op_valid && op_clear};
      expect_known <= {expect_known[LATENCY-1:1], op_valid && op_clear && cleared[op_addr]};
    end
  end

`ifdef INVARIANTS
  // Strengthening invariants of the induction. The reference sums are those of every operation
  // issued, so the stored word of an address, taken from the youngest write still in the RAM's
  // stages or else from the RAM, must give them once the operations in flight are applied.
  localparam int WORD_W = 58;

  // Writes of the last READ cycles
  logic [READ:1] past_valid;
  logic [ADDR_W-1:0] past_addr[1:READ];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_valid <= '0;
    else past_valid <= {past_valid[READ-1:1], dut.stage_valid[WRITE]};
  end

  always_ff @(posedge clk) begin
    past_addr[1] <= dut.stage_addr[WRITE];
    for (int place = 2; place <= READ; place++) past_addr[place] <= past_addr[place-1];
  end

  // RAM words and the tree's registers
  logic [WORD_W-1:0] mem[DEPTH];
  assign mem[0] = dut.u_ram.g_tree.g_group[0].u_ram.g_flop.mem[0];
  assign mem[1] = dut.u_ram.g_tree.g_group[0].u_ram.g_flop.mem[1];
  assign mem[2] = dut.u_ram.g_tree.g_group[1].u_ram.g_flop.mem[0];
  assign mem[3] = dut.u_ram.g_tree.g_group[1].u_ram.g_flop.mem[1];

  logic [1:0] group_wr_en;
  logic [1:0] group_wr_addr;
  logic [WORD_W-1:0] group_wr_data[2];
  logic [1:0] group_rd_en;
  logic [1:0] group_rd_addr;
  logic [1:0] group_read;
  logic [WORD_W-1:0] group_rd_data[2];
  for (genvar group = 0; group < 2; group++) begin : g_group
    assign group_wr_en[group] = dut.u_ram.g_tree.g_group[group].wr_en_q;
    assign group_wr_addr[group] = dut.u_ram.g_tree.g_group[group].wr_addr_q;
    assign group_wr_data[group] = dut.u_ram.g_tree.g_group[group].wr_data_q;
    assign group_rd_en[group] = dut.u_ram.g_tree.g_group[group].rd_en_q;
    assign group_rd_addr[group] = dut.u_ram.g_tree.g_group[group].rd_addr_q;
    assign group_read[group] = dut.u_ram.g_tree.g_group[group].read_q;
    assign group_rd_data[group] = dut.u_ram.g_tree.g_group[group].u_ram.g_flop.rd_data_q;
  end

  function automatic logic [WORD_W-1:0] apply(logic [WORD_W-1:0] word, logic hit, logic clear,
                                              logic [15:0] op_weight, logic [25:0] op_value);
    if (!hit) return word;
    if (clear) return '0;
    return {word[WORD_W-1:24] + {8'd0, op_value}, word[23:0] + {8'd0, op_weight}};
  endfunction

  // Operation issued a distance ahead of the one in a stage
  function automatic logic ahead_matches(int stage, int distance);
    int place;
    place = stage + distance;
    if (place <= LOOP)
      return dut.stage_valid[place] && dut.stage_addr[place] == dut.stage_addr[stage];
    return past_valid[place-LOOP] && past_addr[place-LOOP] == dut.stage_addr[stage];
  endfunction

  logic [WORD_W-1:0] pending[DEPTH];
  logic [WORD_W-1:0] stored[DEPTH];
  logic [WORD_W-1:0] found[0:ADD][DEPTH];
  logic sums_kept;
  logic expect_kept;
  logic forward_kept;
  logic writes_kept;
  logic reads_kept;
  logic [FAR-1:0] youngest[2:READ];

  always_comb begin
    // Stored words: the writes still in the RAM's stages over the RAM
    for (int address = 0; address < DEPTH; address++) begin
      pending[address] = mem[address];
      for (int place = LEVELS; place >= 1; place--) begin
        if (past_valid[place] && past_addr[place] == ADDR_W'(address))
          pending[address] = dut.history[place];
      end
      stored[address] = (dut.stage_valid[WRITE] && dut.stage_addr[WRITE] == ADDR_W'(address)) ?
          dut.write_word : pending[address];
      found[ADD][address] = stored[address];
      for (int stage = ADD; stage >= 1; stage--) begin
        found[stage-1][address] = apply(
          found[stage][address],
          dut.stage_valid[stage] && dut.stage_addr[stage] == ADDR_W'(address),
          dut.stage_clear[stage],
          dut.stage_weight[stage],
          dut.stage_value[stage]
        );
      end
    end

    sums_kept = 1'b1;
    for (int address = 0; address < DEPTH; address++) begin
      if (cleared[address] && found[0][address] != {ref_value[address], ref_weight[address]})
        sums_kept = 1'b0;
    end

    expect_kept = !expect_known[ADD] || {expect_value[ADD], expect_weight[ADD]} == dut.base_word;
    for (int stage = 1; stage < ADD; stage++) begin
      if (expect_known[stage] &&
          {expect_value[stage], expect_weight[stage]} != found[stage][dut.stage_addr[stage]]) begin
        expect_kept = 1'b0;
      end
    end

    // Forwarding flags against the addresses ahead
    forward_kept = 1'b1;
    for (int stage = 1; stage <= ADD; stage++) begin
      if (dut.stage_valid[stage] && dut.stage_near[stage] != ahead_matches(stage, 1))
        forward_kept = 1'b0;
    end
    for (int place = 0; place < FAR; place++) begin
      if (dut.stage_valid[1] && dut.stage_far[place] != ahead_matches(1, place + 2))
        forward_kept = 1'b0;
    end
    for (int stage = 2; stage <= READ; stage++) begin
      logic seen;
      seen = 1'b0;
      for (int place = 0; place < FAR; place++) begin
        youngest[stage][place] = ahead_matches(stage, place + 2) && !seen;
        seen = seen || ahead_matches(stage, place + 2);
      end
      if (dut.stage_valid[stage] && dut.stage_pick[stage] != youngest[stage]) forward_kept = 1'b0;
    end

    // Writes in the RAM's stages, and the kept words of writes that have landed
    writes_kept = dut.u_ram.g_tree.g_fan[1].g_copy[0].wr_en_q == past_valid[1] &&
        (!past_valid[1] || (dut.u_ram.g_tree.g_fan[1].g_copy[0].wr_addr_q == past_addr[1] &&
                            dut.u_ram.g_tree.g_fan[1].g_copy[0].wr_data_q == dut.history[1]));
    for (int group = 0; group < 2; group++) begin
      if (group_wr_en[group] != (past_valid[2] && past_addr[2][1] == group[0])) writes_kept = 1'b0;
      if (group_wr_en[group] && (group_wr_addr[group] != past_addr[2][0] ||
                                 group_wr_data[group] != dut.history[2])) begin
        writes_kept = 1'b0;
      end
    end
    for (int place = LEVELS + 1; place <= READ; place++) begin
      logic younger;
      younger = 1'b0;
      for (int other = LEVELS + 1; other < place; other++) begin
        younger = younger || (past_valid[other] && past_addr[other] == past_addr[place]);
      end
      if (past_valid[place] && !younger && dut.history[place] != mem[past_addr[place]])
        writes_kept = 1'b0;
    end

    // Reads in the RAM's stages, and their data where no write has landed since
    reads_kept = dut.u_ram.g_tree.g_fan[1].g_copy[0].rd_en_q == dut.stage_valid[1] &&
        (!dut.stage_valid[1] || dut.u_ram.g_tree.g_fan[1].g_copy[0].rd_addr_q == dut.stage_addr[1]);
    for (int group = 0; group < 2; group++) begin
      if (group_rd_en[group] != (dut.stage_valid[2] && dut.stage_addr[2][1] == group[0]))
        reads_kept = 1'b0;
      if (group_rd_en[group] && group_rd_addr[group] != dut.stage_addr[2][0]) reads_kept = 1'b0;
      if (group_read[group] != (dut.stage_valid[3] && dut.stage_addr[3][1] == group[0]))
        reads_kept = 1'b0;
    end
    if (dut.u_ram.g_tree.g_merge[1].g_node[0].valid_q != dut.stage_valid[4]) reads_kept = 1'b0;
    if (dut.ram_valid != dut.stage_valid[READ]) reads_kept = 1'b0;
    if (dut.stage_valid[3] && dut.stage_pick[3] == '0 &&
        group_rd_data[dut.stage_addr[3][1]] != mem[dut.stage_addr[3]]) begin
      reads_kept = 1'b0;
    end
    if (dut.stage_valid[4] && dut.stage_pick[4] == '0 &&
        dut.u_ram.g_tree.g_merge[1].g_node[0].data_q != mem[dut.stage_addr[4]]) begin
      reads_kept = 1'b0;
    end
    if (dut.stage_valid[READ] && dut.stage_pick[READ] == '0 && dut.ram_word != mem[dut.stage_addr[READ]]) begin
      reads_kept = 1'b0;
    end
    if (dut.stage_valid[ADD] && !dut.stage_near[ADD] && dut.add_base != pending[dut.stage_addr[ADD]]) begin
      reads_kept = 1'b0;
    end
  end

  always_comb begin
    if (rst_n && started) begin
      p_sums_kept : assert (sums_kept);
      p_stages_kept :
      assert (expect_valid == {old_valid, dut.stage_valid[ADD:1] & dut.stage_clear} &&
              (expect_sweep & expect_valid) == (expect_valid & {old_sweep, dut.stage_sweep}) &&
              (expect_known & ~expect_valid) == '0 && (expect_sweep & ~expect_valid) == '0);
      p_expect_kept : assert (expect_kept);
      p_forward_kept : assert (forward_kept);
      p_writes_kept : assert (writes_kept);
      p_reads_kept : assert (reads_kept);
    end
  end
`endif

`ifdef COVERS
  // Two operations on one word at every distance up to the loop, a record or a clear in either
  // place, the second on a word that was cleared before
  logic [LOOP:1] issued_valid;
  logic [LOOP:1] issued_clear;
  logic [ADDR_W-1:0] issued_addr[1:LOOP];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issued_valid <= '0;
    else issued_valid <= {issued_valid[LOOP-1:1], op_valid};
  end

  always_ff @(posedge clk) begin
    issued_clear   <= {issued_clear[LOOP-1:1], op_clear};
    issued_addr[1] <= op_addr;
    for (int stage = 2; stage <= LOOP; stage++) issued_addr[stage] <= issued_addr[stage-1];
  end

  for (genvar distance = 1; distance <= LOOP; distance++) begin : g_distance
    logic pair;
    assign pair = rst_n && started && op_valid && cleared[op_addr] && issued_valid[distance] &&
        issued_addr[distance] == op_addr;

    always_comb begin
      c_record_record : cover (pair && !issued_clear[distance] && !op_clear);
      c_record_clear : cover (pair && !issued_clear[distance] && op_clear);
      c_clear_record : cover (pair && issued_clear[distance] && !op_clear);
      c_clear_clear : cover (pair && issued_clear[distance] && op_clear);
    end
  end
`endif

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_clear_output : assert (old_valid == expect_valid[LATENCY]);
      p_sweep_flag : assert (!old_valid || old_sweep == expect_sweep[LATENCY]);
      p_old_sums :
      assert (!expect_known[LATENCY] || (old_weight == expect_weight[LATENCY] &&
                                         old_value == expect_value[LATENCY]));
    end
  end

endmodule
