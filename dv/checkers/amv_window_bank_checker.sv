// Window bank checker
module amv_window_bank_checker #(
    parameter int ADDR_W = 16,
    parameter int LEVELS = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic                op_valid,
    input logic                op_clear,
    input logic                op_sweep,
    input logic [  ADDR_W-1:0] op_addr,
    input logic [        15:0] op_weight,
    input logic [        25:0] op_value,
    input logic                old_valid,
    input logic                old_sweep,
    input logic [        23:0] old_weight,
    input logic [        33:0] old_value,
    input logic [2*LEVELS+3:1] stage_valid,
    input logic [2*LEVELS+2:1] stage_clear,
    input logic [2*LEVELS+2:1] stage_sweep,
    input logic [  ADDR_W-1:0] stage_addr  [1:2*LEVELS+3],
    input logic [        15:0] stage_weight[1:2*LEVELS+2],
    input logic [        25:0] stage_value [1:2*LEVELS+2],
    input logic [2*LEVELS+2:1] stage_near,
    input logic [2*LEVELS+1:0] stage_far,
    input logic [2*LEVELS+1:0] stage_pick  [2:2*LEVELS+1],
    input logic [        57:0] add_base,
    input logic [        57:0] write_word,
    input logic [        57:0] history     [1:2*LEVELS+1],
    input logic [        57:0] ram_word,
    input logic                ram_valid,
    input logic [        57:0] base_word
);

  localparam int WORD_W = 58;
  localparam int READ = 1 + 2 * LEVELS;
  localparam int ADD = READ + 1;
  localparam int WRITE = READ + 2;
  localparam int LOOP = WRITE;
  localparam int FAR = LOOP - 1;
  localparam int LATENCY = LOOP;

  // Reference sums of every address cleared since reset, applied in arrival order
  logic [      23:0] ref_weight   [int unsigned];
  logic [      33:0] ref_value    [int unsigned];
  logic [      23:0] expect_weight[     $];
  logic [      33:0] expect_value [     $];
  logic [ LATENCY:1] expect_valid;
  logic [ LATENCY:1] expect_known;
  logic [ LATENCY:1] expect_sweep;
  logic [WORD_W-1:0] expect_word  [ 1:ADD];
  logic [      23:0] want_weight;
  logic [      33:0] want_value;
  logic              sums_error;

  // Writes of the last READ cycles, which a read issued behind them may have missed
  logic [    READ:1] past_valid;
  logic [ADDR_W-1:0] past_addr    [1:READ];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_valid <= '0;
    else past_valid <= {past_valid[READ-1:1], stage_valid[WRITE]};
  end

  always_ff @(posedge clk) begin
    past_addr[1] <= stage_addr[WRITE];
    for (int place = 2; place <= READ; place++) past_addr[place] <= past_addr[place-1];
  end

  // Words the bank has written, kept across resets because the RAM keeps them. A word read
  // before any write is taken as the RAM's power-up contents.
  logic            [WORD_W-1:0] written         [int unsigned];
  longint unsigned              written_cycle   [int unsigned];
  longint unsigned              cycles = 0;
  logic                         sums_kept_error;
  logic                         expect_error;
  logic                         ram_error;
  logic                         forward_error;

  // Add or clear one operation on a word, bit WORD_W telling whether the word is known
  function automatic logic [WORD_W:0] apply(logic [WORD_W:0] word, logic hit, logic clear,
                                            logic [15:0] weight, logic [25:0] value);
    if (!hit) return word;
    if (clear) return {1'b1, {WORD_W{1'b0}}};
    return {word[WORD_W], word[WORD_W-1:24] + {8'd0, value}, word[23:0] + {8'd0, weight}};
  endfunction

  // Stored word of an address, with the write of the last stage in place
  function automatic logic [WORD_W:0] stored(int unsigned address);
    if (stage_valid[WRITE] && stage_addr[WRITE] == ADDR_W'(address)) return {1'b1, write_word};
    if (written.exists(address)) return {1'b1, written[address]};
    return '0;
  endfunction

  // Word of an address as the operation in a stage will find it: the stored word with every
  // older operation in flight applied
  function automatic logic [WORD_W:0] before_stage(int stage, int unsigned address);
    logic [WORD_W:0] word;
    word = stored(address);
    for (int older = ADD; older > stage; older--) begin
      word = apply(
          word,
          stage_valid[older] && stage_addr[older] == ADDR_W'(address),
          stage_clear[older],
          stage_weight[older],
          stage_value[older]
      );
    end
    return word;
  endfunction

  // Operation issued a distance ahead of the one in a stage: in a later stage, or written
  // that many cycles ago
  function automatic logic ahead_matches(int stage, int distance);
    int place;
    place = stage + distance;
    if (place <= LOOP) return stage_valid[place] && stage_addr[place] == stage_addr[stage];
    return past_valid[place-LOOP] && past_addr[place-LOOP] == stage_addr[stage];
  endfunction

  // Compare the stages with the reference and the written words, on the state before this edge.
  // Only an address in flight can change its stored word or its reference sums, so checking
  // the addresses of the stages and of the last writes in every cycle covers every address.
  task automatic check_stages();
    logic [FAR-1:0] youngest;
    logic           seen;

    sums_kept_error = 1'b0;
    for (int stage = 1; stage <= LOOP; stage++) begin
      if (stage_valid[stage] && ref_weight.exists(
              stage_addr[stage]
          ) && before_stage(
              0, stage_addr[stage]
          ) != {1'b1, ref_value[stage_addr[stage]], ref_weight[stage_addr[stage]]}) begin
        sums_kept_error = 1'b1;
      end
    end

    expect_error = expect_known[ADD] && base_word != expect_word[ADD];
    for (int stage = 1; stage < ADD; stage++) begin
      if (expect_known[stage] && before_stage(
              stage, stage_addr[stage]
          ) != {1'b1, expect_word[stage]}) begin
        expect_error = 1'b1;
      end
    end

    forward_error = 1'b0;
    for (int stage = 1; stage <= ADD; stage++) begin
      if (stage_valid[stage] && stage_near[stage] != ahead_matches(stage, 1)) forward_error = 1'b1;
    end
    if (stage_valid[1]) begin
      for (int place = 0; place < FAR; place++) begin
        if (stage_far[place] != ahead_matches(1, place + 2)) forward_error = 1'b1;
      end
    end
    for (int stage = 2; stage <= READ; stage++) begin
      if (stage_valid[stage]) begin
        seen = 1'b0;
        for (int place = 0; place < FAR; place++) begin
          youngest[place] = ahead_matches(stage, place + 2) && !seen;
          seen = seen || ahead_matches(stage, place + 2);
        end
        if (stage_pick[stage] != youngest) forward_error = 1'b1;
      end
    end

    ram_error = 1'b0;
    if (stage_valid[READ] && stage_pick[READ] == '0) begin
      if (!written.exists(stage_addr[READ])) written[stage_addr[READ]] = ram_word;
      else if (ram_word != written[stage_addr[READ]]) ram_error = 1'b1;
    end
    if (stage_valid[ADD] && !stage_near[ADD] && (!written.exists(
            stage_addr[ADD]
        ) || add_base != written[stage_addr[ADD]])) begin
      ram_error = 1'b1;
    end
    for (int place = 1; place <= READ; place++) begin
      logic younger;
      younger = 1'b0;
      for (int other = 1; other < place; other++) begin
        younger = younger || (past_valid[other] && past_addr[other] == past_addr[place]);
      end
      if (past_valid[place] && !younger && (!written.exists(
              past_addr[place]
          ) || history[place] != written[past_addr[place]])) begin
        ram_error = 1'b1;
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_kept_error = 1'b0;
      expect_error = 1'b0;
      ram_error = 1'b0;
      forward_error = 1'b0;
      ref_weight.delete();
      ref_value.delete();
      expect_weight.delete();
      expect_value.delete();
      expect_valid = '0;
      expect_known = '0;
      expect_sweep = '0;
      sums_error   = 1'b0;
      // Writes still in the RAM's stages are lost, so their words are known again only when read
      foreach (written_cycle[address]) begin
        if (written_cycle[address] + LEVELS + 2 >= cycles) written.delete(address);
      end
    end else begin
      cycles++;
      // Check only while a stage or an expected clear is in flight, because an idle bank can set
      // none of the flags and the check costs simulation time in every bank and cycle
      if (stage_valid != '0 || expect_known[ADD:1] != '0 || past_valid != '0) begin
        check_stages();
      end else begin
        sums_kept_error = 1'b0;
        expect_error = 1'b0;
        ram_error = 1'b0;
        forward_error = 1'b0;
      end
      sums_error = 1'b0;
      if (old_valid && expect_known[LATENCY]) begin
        want_weight = expect_weight.pop_front();
        want_value  = expect_value.pop_front();
        sums_error  = old_weight != want_weight || old_value != want_value;
      end
      for (int stage = ADD; stage > 1; stage--) expect_word[stage] = expect_word[stage-1];
      if (op_valid && op_clear && ref_weight.exists(op_addr))
        expect_word[1] = {ref_value[op_addr], ref_weight[op_addr]};
      if (stage_valid[WRITE]) begin
        written[stage_addr[WRITE]] = write_word;
        written_cycle[stage_addr[WRITE]] = cycles;
      end
      expect_valid = {expect_valid[LATENCY-1:1], op_valid && op_clear};
      expect_sweep = {expect_sweep[LATENCY-1:1], op_valid && op_clear && op_sweep};
      expect_known = {
        expect_known[LATENCY-1:1], op_valid && op_clear && ref_weight.exists(op_addr)
      };
      if (op_valid && op_clear) begin
        if (ref_weight.exists(op_addr)) begin
          expect_weight.push_back(ref_weight[op_addr]);
          expect_value.push_back(ref_value[op_addr]);
        end
        ref_weight[op_addr] = '0;
        ref_value[op_addr]  = '0;
      end else if (op_valid && ref_weight.exists(op_addr)) begin
        ref_weight[op_addr] = ref_weight[op_addr] + op_weight;
        ref_value[op_addr]  = ref_value[op_addr] + op_value;
      end
    end
  end

  // A clear returns the sums of every operation before it, and leaves zero
  a_clear_output :
  assert property (@(posedge clk) disable iff (!rst_n) old_valid == expect_valid[LATENCY])
  else $error("%m: old sums without a clear, or a clear without them");

  a_old_sums :
  assert property (@(posedge clk) disable iff (!rst_n) !sums_error)
  else $error("%m: a clear returned weight sum %0d, expected %0d", $past(old_weight), want_weight);

  // The sweep flag of a clear leaves with its old sums
  a_sweep_flag :
  assert property (@(posedge clk) disable iff (!rst_n) old_valid |-> old_sweep == expect_sweep[LATENCY])
  else $error("%m: old sums left with the wrong sweep flag");

  // The RAM returns a read in the stage that takes its data
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ram_valid == stage_valid[READ])
  else $error("%m: the RAM returned read data outside the read stage");

  // Each stage knows which older writes in flight share its address, as the proof's invariant
  // states it: the write just ahead, and in the compare and select stages the youngest of the
  // others that its read missed
  a_forward_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !forward_error)
  else $error("%m: a forwarding flag differs from the addresses in flight");

  // A word read from the RAM, or taken into the add stage, without a forwarding flag is the
  // stored one, and so is each word kept after its write unless a younger write replaced it
  a_forward_ram :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_error)
  else $error("%m: a word read from the RAM differs from the word written to that address");

  // The stored word, with the operations in flight applied, gives the reference sums
  a_sums_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !sums_kept_error)
  else $error("%m: a stored word with the stages applied differs from the reference sums");

  // The clear flags, sweep flags and expected sums follow the stages
  a_stages_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid == {old_valid, stage_valid[ADD:1] & stage_clear} &&
      (expect_sweep & expect_valid) == (expect_valid & {old_sweep, stage_sweep}) &&
      (expect_known & ~expect_valid) == '0 && (expect_sweep & ~expect_valid) == '0)
  else $error("%m: the clear flags of the stages differ from the clears issued");

  a_expect_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !expect_error)
  else $error("%m: the sums ahead of a clear in flight differ from the reference");

endmodule
