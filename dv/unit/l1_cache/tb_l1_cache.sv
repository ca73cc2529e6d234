// L1 cache testbench
`timescale 1ns / 1ps

module tb_l1_cache;

  localparam int LANES = 24;
  localparam int ENTRIES = 64;
  localparam int RESERVE = 24;
  localparam int CONTRIB_W = 69;
  localparam int REC_W = 70;
  localparam int RECORDS = 4;
  localparam int MERGE_MAX = 8;
  localparam int FRAME_END = 4095;
  localparam int FULL_GROUPS_MAX = 16384;
  localparam int WATCHDOG_CYCLES = 2000000;

  typedef struct {
    longint weight;
    longint value;
    int     count;
    int     records;
  } sums_t;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b1;
  logic                       in_valid = 1'b0;
  logic                       in_ready;
  logic [          LANES-1:0] in_mask = '0;
  logic [LANES*CONTRIB_W-1:0] in_data = '0;
  logic                       out_valid;
  logic                       out_ready = 1'b0;
  logic [        RECORDS-1:0] out_mask;
  logic [  RECORDS*REC_W-1:0] out_data;
  logic [                6:0] level;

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
      .l1_out_mask (out_mask),
      .l1_out_data (out_data),
      .l1_level    (level)
  );

  // Stimulus queue, scoreboard and counters
  logic [LANES-1:0] send_mask[$];
  logic [LANES*CONTRIB_W-1:0] send_data[$];
  logic [LANES*CONTRIB_W+LANES-1:0] full_groups[FULL_GROUPS_MAX];

  sums_t in_sums[longint];
  sums_t out_sums[longint];
  int token_rows[$];
  int in_segment;
  int out_segment;
  bit out_tag;

  int cycle;
  int errors;
  int stall_percent;
  int ready_percent;
  bit in_reset;
  int seed = 1;
  string build_dir;

  longint groups_in;
  longint tokens_in;
  longint tokens_out;
  longint records_out;
  longint contributions_in;
  longint output_groups[RECORDS+1];
  int tokens_sharing;
  int tokens_at_full;
  int full_entry_cycles;
  int recompares;
  int frame_ends_out;
  int level_peak;
  int release_cycle;
  bit first_group_pending;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d groups in, %0d records out", groups_in, records_out);
    end
  end

  function automatic longint key_of(int segment, logic [25:0] addr);
    return (longint'(segment) << 26) | longint'(addr);
  endfunction

  function automatic void report_error(string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  // Account for a group the cache has taken
  function automatic void take_group(logic [LANES-1:0] mask, logic [LANES*CONTRIB_W-1:0] data);
    logic [25:0] seen[$];
    groups_in++;
    if (first_group_pending) begin
      first_group_pending = 1'b0;
      if (cycle - release_cycle > 2) begin
        report_error($sformatf(
                     "first group after reset taken %0d cycles late", cycle - release_cycle));
      end
    end
    if (data[68]) begin
      token_rows.push_back(int'(data[25:14]));
      tokens_in++;
      in_segment++;
      if (level >= ENTRIES - RESERVE) tokens_at_full++;
      return;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (mask[lane]) begin
        logic [CONTRIB_W-1:0] lane_data = data[lane*CONTRIB_W+:CONTRIB_W];
        longint key = key_of(in_segment, lane_data[25:0]);
        foreach (seen[index])
        if (seen[index] == lane_data[25:0]) report_error("stimulus repeats a subpixel");
        seen.push_back(lane_data[25:0]);
        if (!in_sums.exists(key)) in_sums[key] = '{0, 0, 0, 0};
        in_sums[key].weight += lane_data[41:26];
        in_sums[key].value += lane_data[67:42];
        in_sums[key].count++;
        contributions_in++;
      end
    end
  endfunction

  // Close an output segment at its token: every contribution before the token is out
  function automatic void close_segment(int row);
    longint key;
    longint keys[$];
    int expected_row;
    if (token_rows.size() == 0) begin
      report_error("token out with no token in");
      return;
    end
    expected_row = token_rows.pop_front();
    if (row != expected_row)
      report_error($sformatf("token row %0d, expected %0d", row, expected_row));
    if (in_sums.first(key)) begin
      do begin if ((key >> 26) == longint'(out_segment)) keys.push_back(key);
          end while (in_sums.next(key));
    end
    foreach (keys[index]) begin
      key = keys[index];
      if (!out_sums.exists(key)) begin
        report_error($sformatf("subpixel %h of segment %0d never left", key[25:0], out_segment));
      end else begin
        if (out_sums[key].weight != in_sums[key].weight || out_sums[key].value != in_sums[key].value) begin
          report_error($sformatf(
                       "subpixel %h: weight %0d value %0d out, %0d %0d in",
                       key[25:0],
                       out_sums[key].weight,
                       out_sums[key].value,
                       in_sums[key].weight,
                       in_sums[key].value
                       ));
        end
        if (out_sums[key].records * MERGE_MAX < in_sums[key].count) begin
          report_error($sformatf(
                       "subpixel %h: %0d contributions in %0d records",
                       key[25:0],
                       in_sums[key].count,
                       out_sums[key].records
                       ));
        end
        out_sums.delete(key);
      end
      in_sums.delete(key);
    end
    if (out_sums.first(key)) begin
      do begin
        if ((key >> 26) == longint'(out_segment)) begin
          report_error($sformatf("subpixel %h left but never came in", key[25:0]));
        end
      end while (out_sums.next(
          key
      ));
    end
    if (row == FRAME_END) begin
      out_tag = ~out_tag;
      frame_ends_out++;
    end
    out_segment++;
    tokens_out++;
  endfunction

  // Check one output group
  function automatic void check_output(logic [RECORDS-1:0] mask, logic [RECORDS*REC_W-1:0] data);
    int count = $countones(mask);
    if (mask != (RECORDS'(1) << count) - 1 || count == 0)
      report_error($sformatf("mask %b is not a prefix", mask));
    output_groups[count]++;
    for (int index = 0; index < count; index++) begin
      logic [REC_W-1:0] record = data[index*REC_W+:REC_W];
      if (record[69] != out_tag)
        report_error($sformatf("record tag %0d, expected %0d", record[69], out_tag));
      if (record[68]) begin
        if (index != count - 1) report_error("token is not the last record of its group");
        if (index > 0) tokens_sharing++;
        close_segment(int'(record[25:14]));
      end else begin
        longint key = key_of(out_segment, record[25:0]);
        if (!in_sums.exists(key)) begin
          report_error($sformatf(
                       "record for subpixel %h that has no contribution in segment %0d",
                       record[25:0],
                       out_segment
                       ));
        end else begin
          if (!out_sums.exists(key)) out_sums[key] = '{0, 0, 0, 0};
          out_sums[key].weight += record[41:26];
          out_sums[key].value += record[67:42];
          out_sums[key].records++;
          if (out_sums[key].weight > in_sums[key].weight)
            report_error($sformatf("subpixel %h weight duplicated", record[25:0]));
        end
        records_out++;
      end
    end
  endfunction

  // Source
  always @(posedge clk) begin
    if (in_reset) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        take_group(in_mask, in_data);
        void'(send_mask.pop_front());
        void'(send_data.pop_front());
      end
      if ((!in_valid || in_ready) && send_mask.size() > (in_valid && in_ready)) begin
        if ($urandom_range(0, 99) >= stall_percent) begin
          in_valid <= 1'b1;
          in_mask  <= send_mask[in_valid&&in_ready];
          in_data  <= send_data[in_valid&&in_ready];
        end else begin
          in_valid <= 1'b0;
        end
      end else if (in_valid && in_ready) begin
        in_valid <= 1'b0;
      end
    end
  end

  // Sink with random backpressure
  always @(posedge clk) begin
    out_ready <= ($urandom_range(0, 99) < ready_percent);
    if (!in_reset && out_valid && out_ready) check_output(out_mask, out_data);
  end

  // Coverage of the merge limit and the fill level
  always @(posedge clk) begin
    if (!in_reset) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (dut.entry_valid[entry] && dut.entry_count[entry] == MERGE_MAX) begin
          full_entry_cycles++;
          break;
        end
      end
      if (int'(level) > level_peak) level_peak = int'(level);
      if (dut.group_stale) recompares++;
    end
  end

  // Random groups around a moving centre, with distinct subpixels
  int centre_col;
  int centre_row;

  function automatic void queue_group(int lanes_used, int spread_col, int spread_row,
                                      int weight_max);
    logic [LANES-1:0] mask = '0;
    logic [LANES*CONTRIB_W-1:0] data = '0;
    logic [25:0] used_addr[$];
    for (int lane = 0; lane < LANES; lane++) begin
      logic [25:0] addr;
      int weight;
      int code;
      bit taken = 1'b0;
      if ($urandom_range(0, LANES - 1) >= lanes_used) continue;
      addr = {
        12'(centre_row + $urandom_range(0, spread_row)),
        14'(centre_col + $urandom_range(0, spread_col))
      };
      foreach (used_addr[index]) if (used_addr[index] == addr) taken = 1'b1;
      if (taken) continue;
      used_addr.push_back(addr);
      weight = ($urandom_range(0, 7) == 0) ? weight_max : $urandom_range(1, weight_max);
      code = $urandom_range(0, 1023);
      mask[lane] = 1'b1;
      data[lane*CONTRIB_W+:CONTRIB_W] = {1'b0, 26'(weight * code), 16'(weight), addr};
    end
    if (mask != '0) begin
      send_mask.push_back(mask);
      send_data.push_back(data);
    end
  endfunction

  function automatic void queue_token(int row);
    send_mask.push_back('0);
    send_data.push_back({{(LANES * CONTRIB_W - CONTRIB_W) {1'b0}}, 1'b1, 42'd0, 12'(row), 14'd0});
  endfunction

  // Groups of distinct subpixels, directed bursts and tokens
  function automatic void queue_random(int groups);
    for (int index = 0; index < groups; index++) begin
      case ($urandom_range(
          0, 19
      ))
        0: queue_token($urandom_range(0, 4094));
        1: queue_token(FRAME_END);
        2: begin
          // Fill the cache with misses, then close the row
          repeat ($urandom_range(
              3, 8
          )) begin
            centre_col += 40;
            queue_group(LANES, 60, 6, 8191);
          end
          queue_token($urandom_range(0, 4094));
        end
        3: begin
          // Hit a few subpixels often at full weight
          centre_col = $urandom_range(40, 8000);
          repeat ($urandom_range(10, 30)) queue_group(6, 2, 1, 8191);
        end
        default: begin
          if ($urandom_range(0, 30) == 0) begin
            centre_col = $urandom_range(40, 8000);
            centre_row = $urandom_range(8, 2000);
          end
          centre_col += $urandom_range(0, 6);
          queue_group($urandom_range(1, LANES), 26, 8, 8191);
        end
      endcase
    end
  endfunction

  task automatic wait_idle();
    wait (send_mask.size() == 0 && !in_valid);
    wait (tokens_out == tokens_in);
    repeat (10) @(posedge clk);
  endtask

  task automatic reset_block();
    in_reset = 1'b1;
    rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (in_ready !== 1'b0 || out_valid !== 1'b0) report_error("ready or valid high during reset");
    end
    send_mask.delete();
    send_data.delete();
    rst_n <= 1'b1;
    release_cycle = cycle;
    in_sums.delete();
    out_sums.delete();
    token_rows.delete();
    in_segment = 0;
    out_segment = 0;
    tokens_in = 0;
    tokens_out = 0;
    out_tag = 1'b0;
    in_reset = 1'b0;
  endtask

  task automatic check_empty(string where);
    if (in_sums.size() != 0 || out_sums.size() != 0 || token_rows.size() != 0) begin
      report_error($sformatf(
                   "%s: %0d subpixels in, %0d out and %0d tokens left over",
                   where,
                   in_sums.size(),
                   out_sums.size(),
                   token_rows.size()
                   ));
    end
    if (level != 0) report_error($sformatf("%s: level %0d after the last token", where, level));
  endtask

  // Run the full-size stream with no backpressure and measure its rate
  task automatic run_full();
    int file;
    int group_count;
    int splats;
    int contributions;
    longint first_cycle;
    longint last_cycle;
    longint records_before;
    longint groups_before;
    file = $fopen({build_dir, "/full_meta.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/full_meta.txt", build_dir);
    void'($fscanf(file, "%d %d %d", group_count, splats, contributions));
    $fclose(file);
    if (group_count > FULL_GROUPS_MAX)
      $fatal(1, "full-size stream of %0d groups is too long", group_count);
    $readmemh({build_dir, "/full_groups.hex"}, full_groups, 0, group_count - 1);
    stall_percent = 0;
    ready_percent = 100;
    repeat (4) @(posedge clk);
    records_before = records_out;
    groups_before  = groups_in;
    for (int index = 0; index < group_count; index++) begin
      send_mask.push_back(full_groups[index][LANES*CONTRIB_W+:LANES]);
      send_data.push_back(full_groups[index][LANES*CONTRIB_W-1:0]);
    end
    wait (in_valid && in_ready);
    first_cycle = cycle;
    wait (send_mask.size() == 0);
    last_cycle = cycle;
    wait_idle();
    check_empty("full-size stream");
    $display("l1_cache: full-size: %0d splats, %0d groups, %0d contributions in %0d cycles",
             splats, groups_in - groups_before, contributions, last_cycle - first_cycle);
    $display("l1_cache: full-size: %.3f records a group, %.3f records a splat, %.3f groups a cycle",
             real'(records_out - records_before) / real'(group_count - 2),
             real'(records_out - records_before) / real'(splats),
             real'(groups_in - groups_before) / real'(last_cycle - first_cycle));
    $display("l1_cache: full-size: %.2f contributions a record",
             real'(contributions) / real'(records_out - records_before));
  endtask

  initial begin
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/unit/l1_cache";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    centre_col = 100;
    centre_row = 20;
    stall_percent = 10;
    ready_percent = 75;
    reset_block();
    $display("l1_cache: %0d entries, %0d free kept for a group", ENTRIES, RESERVE);

    // Random traffic, then a reset while it flows
    queue_random(3000);
    wait (groups_in >= 1500);
    $display("l1_cache: reset after %0d groups, %0d records out", groups_in, records_out);
    in_reset = 1'b1;
    @(posedge clk);
    stall_percent = 0;
    reset_block();

    // Offer a group in the first cycle after the reset, then run on to the end of the frame
    first_group_pending = 1'b1;
    queue_random(3000);
    @(posedge clk);
    stall_percent = 10;
    queue_token(FRAME_END);
    wait_idle();
    check_empty("random traffic");
    $display("l1_cache: random: %0d groups, %0d records, %0d tokens, %0d frame ends", groups_in,
             records_out, tokens_out, frame_ends_out);

    // Random traffic with a slow sink
    ready_percent = 20;
    stall_percent = 0;
    queue_random(1500);
    queue_token(FRAME_END);
    wait_idle();
    check_empty("slow sink");
    $display("l1_cache: slow sink: %0d groups, %0d records", groups_in, records_out);

    run_full();

    $display("l1_cache: output groups of 1, 2, 3 and 4 records: %0d %0d %0d %0d", output_groups[1],
             output_groups[2], output_groups[3], output_groups[4]);
    $display("l1_cache: %0d tokens shared a group with records, %0d met %0d or more entries held",
             tokens_sharing, tokens_at_full, ENTRIES - RESERVE);
    $display("l1_cache: %0d cycles with a full entry, %0d groups compared again, peak level %0d",
             full_entry_cycles, recompares, level_peak);
    if (output_groups[4] == 0 || tokens_sharing == 0 || tokens_at_full == 0 || full_entry_cycles == 0 ||
        frame_ends_out < 2 || first_group_pending || recompares == 0) begin
      report_error("traffic missed a case");
    end
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
