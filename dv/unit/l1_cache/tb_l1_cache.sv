// L1 cache testbench
`timescale 1ns / 1ps

module tb_l1_cache;

  localparam int LANES = 24;
  localparam int ENTRIES = 32;
  localparam int RECORD_W = 69;
  localparam int MERGE_MAX = 8;
  localparam int GROUPS = 6000;
  localparam int RESET_AT = 2500;
  localparam int WATCHDOG_CYCLES = 400000;

  typedef struct {
    logic [25:0] addr;
    int          weight;
    longint      value;
    int          count;
  } entry_t;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b1;
  logic                      in_valid;
  logic                      in_ready;
  logic [         LANES-1:0] in_mask;
  logic [LANES*RECORD_W-1:0] in_data;
  logic                      out_valid;
  logic                      out_ready;
  logic [      RECORD_W-1:0] out_data;
  logic [               5:0] level;

  entry_t model[$];
  logic [RECORD_W-1:0] expected[$];

  int cycle;
  int mismatches;
  int records_out;
  int groups_sent;
  int tokens;
  int full_hits;
  int capacity_evictions;
  int stall_percent;
  longint weight_in;
  longint weight_out;
  int seed = 1;
  bit in_reset;

  always #0.833 clk = ~clk;

  amv_l1_cache dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .l1_in_valid (in_valid),
      .l1_in_ready (in_ready),
      .l1_in_mask  (in_mask),
      .l1_in_data  (in_data),
      .l1_out_valid(out_valid),
      .l1_out_ready(out_ready),
      .l1_out_data (out_data),
      .l1_level    (level)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d groups sent, %0d records out", groups_sent, records_out);
    end
  end

  // Reference cache, run on every group the cache takes
  function automatic int find(logic [25:0] addr);
    foreach (model[index]) begin
      if (model[index].addr == addr) return index;
    end
    return -1;
  endfunction

  function automatic void evict_oldest();
    entry_t oldest = model.pop_front();
    expected.push_back({1'b0, oldest.value[25:0], oldest.weight[15:0], oldest.addr});
  endfunction

  function automatic void model_group(logic [LANES-1:0] mask, logic [LANES*RECORD_W-1:0] data);
    logic [RECORD_W-1:0] record;
    int misses;
    bit blocked;
    if (data[68]) begin
      while (model.size() > 0) evict_oldest();
      expected.push_back({1'b1, 26'd0, 16'd0, data[25:14], 14'd0});
      tokens++;
      return;
    end
    forever begin
      misses  = 0;
      blocked = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (mask[lane]) begin
          int where = find(data[lane*RECORD_W+:26]);
          if (where < 0) misses++;
          else if (model[where].count == MERGE_MAX) blocked = 1'b1;
        end
      end
      if (!blocked && misses <= ENTRIES - model.size()) break;
      if (blocked) full_hits++;
      else capacity_evictions++;
      evict_oldest();
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (mask[lane]) begin
        int where;
        record = data[lane*RECORD_W+:RECORD_W];
        weight_in += record[41:26];
        where = find(record[25:0]);
        if (where >= 0) begin
          model[where].weight += record[41:26];
          model[where].value += record[67:42];
          model[where].count++;
        end else begin
          model.push_back('{record[25:0], record[41:26], record[67:42], 1});
        end
      end
    end
  endfunction

  // Random group around a moving centre, with distinct subpixels
  int centre_col;
  int centre_row;
  int spread_col;
  int spread_row;
  int group_limit;
  bit send_token;

  task automatic make_group(output logic [LANES-1:0] mask, output logic [LANES*RECORD_W-1:0] data);
    logic [25:0] used_addr[$];
    int lanes_used;
    mask = '0;
    data = '0;
    if ($urandom_range(0, 40) == 0) begin
      data[25:14] = 12'($urandom_range(0, 4095));
      data[68] = 1'b1;
      centre_col = $urandom_range(40, 2000);
      centre_row = $urandom_range(8, 300);
      spread_col = $urandom_range(0, 1) ? 11 : 3;
      spread_row = (spread_col == 3) ? 1 : 3;
      return;
    end
    if (spread_col > 3) centre_col += $urandom_range(0, 3);
    lanes_used = $urandom_range(1, LANES);
    for (int lane = 0; lane < LANES; lane++) begin
      logic [25:0] addr;
      int weight;
      int code;
      bit taken;
      if ($urandom_range(0, LANES - 1) >= lanes_used) continue;
      addr = {12'(centre_row + $urandom_range(0, spread_row)),
              14'(centre_col + $urandom_range(0, spread_col))};
      taken = 1'b0;
      foreach (used_addr[index]) if (used_addr[index] == addr) taken = 1'b1;
      if (taken) continue;
      used_addr.push_back(addr);
      weight = ($urandom_range(0, 9) == 0) ? 8191 : $urandom_range(1, 8191);
      code = $urandom_range(0, 1023);
      mask[lane] = 1'b1;
      data[lane*RECORD_W+:RECORD_W] = {1'b0, 26'(weight * code), 16'(weight), addr};
    end
  endtask

  // Source
  always @(posedge clk) begin
    logic [LANES-1:0] mask;
    logic [LANES*RECORD_W-1:0] data;
    if (in_reset) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        model_group(in_mask, in_data);
        groups_sent++;
      end
      if ((!in_valid || in_ready) && send_token) begin
        in_valid <= 1'b1;
        in_mask  <= '0;
        in_data  <= {{(LANES * RECORD_W - RECORD_W) {1'b0}}, 1'b1, 42'd0, 12'd4095, 14'd0};
        send_token = 1'b0;
      end else if ((!in_valid || in_ready) && groups_sent + (in_valid && in_ready) < group_limit) begin
        if ($urandom_range(0, 99) >= stall_percent) begin
          make_group(mask, data);
          in_valid <= 1'b1;
          in_mask  <= mask;
          in_data  <= data;
        end else begin
          in_valid <= 1'b0;
        end
      end else if (in_valid && in_ready) begin
        in_valid <= 1'b0;
      end
    end
  end

  // Sink with random backpressure, exact order
  always @(posedge clk) begin
    out_ready <= ($urandom_range(0, 3) != 0);
    if (!in_reset && out_valid && out_ready) begin
      if (expected.size() == 0) begin
        mismatches++;
        $display("unexpected record %h", out_data);
      end else begin
        logic [RECORD_W-1:0] want;
        want = expected.pop_front();
        if (out_data !== want) begin
          mismatches++;
          if (mismatches <= 10) $display("record %0d: got %h, expected %h", records_out, out_data, want);
        end
      end
      if (!out_data[68]) weight_out += out_data[41:26];
      records_out++;
    end
  end

  task automatic check_sums(string where);
    if (weight_in != weight_out) begin
      mismatches++;
      $display("%s: weight in %0d, out %0d", where, weight_in, weight_out);
    end
  endtask

  task automatic flush_and_wait();
    wait (groups_sent >= group_limit && !in_valid);
    send_token = 1'b1;
    wait (!send_token);
    wait (expected.size() == 0 && model.size() == 0);
    repeat (20) @(posedge clk);
  endtask

  task automatic reset_block();
    in_reset = 1'b1;
    rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (in_ready !== 1'b0 || out_valid !== 1'b0) begin
        mismatches++;
        $display("ready or valid high during reset");
      end
    end
    rst_n <= 1'b1;
    model.delete();
    expected.delete();
    weight_in = 0;
    weight_out = 0;
    in_reset = 1'b0;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    centre_col = 100;
    centre_row = 20;
    stall_percent = 10;
    spread_col = 11;
    spread_row = 3;
    group_limit = GROUPS;
    in_valid = 1'b0;
    reset_block();
    $display("l1_cache: %0d groups, %0d entries", GROUPS, ENTRIES);

    // Traffic until mid-run, then reset under traffic
    wait (groups_sent >= RESET_AT);
    $display("l1_cache: reset after %0d groups, %0d records out", groups_sent, records_out);
    reset_block();

    // Resume at once, then drain with an end-of-row token
    stall_percent = 0;
    groups_sent = 0;
    flush_and_wait();
    check_sums("end of run");
    $display("l1_cache: %0d records out, %0d tokens, %0d full-entry waits, %0d capacity evictions",
             records_out, tokens, full_hits, capacity_evictions);
    if (full_hits == 0 || capacity_evictions == 0 || tokens == 0) begin
      mismatches++;
      $display("traffic missed a case");
    end
    if (mismatches != 0) $fatal(1, "TEST FAILED with %0d mismatches", mismatches);
    $display("TEST PASSED");
    $finish;
  end

endmodule
