// Binner testbench
`timescale 1ns / 1ps

module tb_binner;

  localparam int VIEWS = 2;
  localparam int REC_W = 66;
  localparam int ADDR_W = 40;
  localparam int DATA_W = 256;
  localparam int MAX_RECORDS = 8192;
  localparam int MAX_WRITES = 32768;
  localparam int FRAME_FIELDS = 5;
  localparam int VIEW_FIELDS = 6;
  localparam int ROW_FIELDS = FRAME_FIELDS + VIEWS * VIEW_FIELDS;
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int RESET_FRAME = 0;
  localparam int FAST_FRAME = 3;
  localparam int ERROR_FRAME = 4;
  localparam int ERROR_VIEW = 1;
  localparam int ERROR_WRITE = 1;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [39:0] scratch;
  logic bin_set;
  logic [7:0] grid_cols;
  logic [6:0] grid_rows;
  logic [15:0] recip_x;
  logic [15:0] recip_y;
  logic allowed;

  logic match_valid[VIEWS];
  logic match_ready[VIEWS];
  logic [REC_W-1:0] match_data[VIEWS];
  logic aw_valid[VIEWS];
  logic aw_ready[VIEWS];
  logic [ADDR_W-1:0] aw_addr[VIEWS];
  logic [7:0] aw_len[VIEWS];
  logic w_valid[VIEWS];
  logic w_ready[VIEWS];
  logic [DATA_W-1:0] w_data[VIEWS];
  logic [31:0] w_strb[VIEWS];
  logic b_valid[VIEWS];
  logic [1:0] b_resp[VIEWS];
  logic bin_done[VIEWS];
  logic bin_dropped[VIEWS];
  logic bin_error[VIEWS];
  logic [15:0] bin_count[VIEWS];

  logic [REC_W-1:0] records0[MAX_RECORDS];
  logic [REC_W-1:0] records1[MAX_RECORDS];
  logic [ADDR_W-1:0] addresses0[MAX_WRITES];
  logic [ADDR_W-1:0] addresses1[MAX_WRITES];
  logic [DATA_W-1:0] words0[MAX_WRITES];
  logic [DATA_W-1:0] words1[MAX_WRITES];
  logic [31:0] table_words[256];
  logic [31:0] hazard_words[64];
  logic [31:0] gaps0[MAX_RECORDS];
  logic [31:0] gaps1[MAX_RECORDS];

  string build;
  int cycle;
  int mismatches;
  bit compare_on;
  int ready_percent;
  int write_next[VIEWS];
  int write_end[VIEWS];
  int error_at[VIEWS];
  int done_seen[VIEWS];
  int drop_seen[VIEWS];
  int error_seen[VIEWS];
  int first_aw_cycle[VIEWS];
  int last_w_cycle[VIEWS];

  always #0.833 clk = ~clk;

  amv_binner #(
      .VIEW(0)
  ) u_left (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_scratch      (scratch),
      .cfg_bin_set      (bin_set),
      .cfg_grid_cols    (grid_cols),
      .cfg_grid_rows    (grid_rows),
      .cfg_recip_x      (recip_x),
      .cfg_recip_y      (recip_y),
      .bin_start_allowed(allowed),
      .match_valid      (match_valid[0]),
      .match_ready      (match_ready[0]),
      .match_data       (match_data[0]),
      .aw_valid         (aw_valid[0]),
      .aw_ready         (aw_ready[0]),
      .aw_addr          (aw_addr[0]),
      .aw_len           (aw_len[0]),
      .w_valid          (w_valid[0]),
      .w_ready          (w_ready[0]),
      .w_data           (w_data[0]),
      .w_strb           (w_strb[0]),
      .b_valid          (b_valid[0]),
      .b_resp           (b_resp[0]),
      .bin_done         (bin_done[0]),
      .bin_dropped      (bin_dropped[0]),
      .bin_error        (bin_error[0]),
      .bin_count        (bin_count[0])
  );

  amv_binner #(
      .VIEW(1)
  ) u_right (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_scratch      (scratch),
      .cfg_bin_set      (bin_set),
      .cfg_grid_cols    (grid_cols),
      .cfg_grid_rows    (grid_rows),
      .cfg_recip_x      (recip_x),
      .cfg_recip_y      (recip_y),
      .bin_start_allowed(allowed),
      .match_valid      (match_valid[1]),
      .match_ready      (match_ready[1]),
      .match_data       (match_data[1]),
      .aw_valid         (aw_valid[1]),
      .aw_ready         (aw_ready[1]),
      .aw_addr          (aw_addr[1]),
      .aw_len           (aw_len[1]),
      .w_valid          (w_valid[1]),
      .w_ready          (w_ready[1]),
      .w_data           (w_data[1]),
      .w_strb           (w_strb[1]),
      .b_valid          (b_valid[1]),
      .b_resp           (b_resp[1]),
      .bin_done         (bin_done[1]),
      .bin_dropped      (bin_dropped[1]),
      .bin_error        (bin_error[1]),
      .bin_count        (bin_count[1])
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  function automatic logic [ADDR_W-1:0] expected_address(int view, int index);
    return (view == 0) ? addresses0[index] : addresses1[index];
  endfunction

  function automatic logic [DATA_W-1:0] expected_word(int view, int index);
    return (view == 0) ? words0[index] : words1[index];
  endfunction

  // Write slave per view: random ready, in-order responses after a random delay
  for (genvar view = 0; view < VIEWS; view++) begin : g_slave
    logic [ADDR_W-1:0] address_queue[$];
    int response_due[$];
    logic [1:0] response_code[$];

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aw_ready[view] <= 1'b0;
        w_ready[view]  <= 1'b0;
        b_valid[view]  <= 1'b0;
        b_resp[view]   <= RESP_OKAY;
        address_queue.delete();
        response_due.delete();
        response_code.delete();
      end else begin
        aw_ready[view] <= ($urandom_range(99) < ready_percent);
        w_ready[view]  <= ($urandom_range(99) < ready_percent);

        if (aw_valid[view] && aw_ready[view]) begin
          if (!allowed) begin
            mismatches++;
            $error("view %0d: write address taken while the set is busy", view);
          end
          if (first_aw_cycle[view] < 0) first_aw_cycle[view] = cycle;
          address_queue.push_back(aw_addr[view]);
        end

        if (w_valid[view] && w_ready[view]) begin
          logic [ADDR_W-1:0] address;
          last_w_cycle[view] = cycle;
          if (address_queue.size() == 0) begin
            mismatches++;
            $error("view %0d: write data before its address", view);
            address = '0;
          end else begin
            address = address_queue.pop_front();
          end
          if (compare_on) begin
            if (write_next[view] >= write_end[view]) begin
              mismatches++;
              $error("view %0d: extra write at %h", view, address);
            end else if (address !== expected_address(
                    view, write_next[view]
                ) || w_data[view] !== expected_word(
                    view, write_next[view]
                )) begin
              mismatches++;
              $error("view %0d write %0d: got %h <- %h, expected %h <- %h", view, write_next[view], address,
                     w_data[view], expected_address(view, write_next[view]), expected_word(view, write_next[view]));
            end
          end
          response_code.push_back((write_next[view] == error_at[view]) ? RESP_SLVERR : RESP_OKAY);
          response_due.push_back(cycle + $urandom_range(1, 40));
          write_next[view] <= write_next[view] + 1;
        end

        if (response_due.size() != 0 && response_due[0] <= cycle) begin
          b_valid[view] <= 1'b1;
          b_resp[view]  <= response_code.pop_front();
          void'(response_due.pop_front());
        end else begin
          b_valid[view] <= 1'b0;
        end
      end
    end

    // Count the pulses of the frame and check done against the slave
    always @(posedge clk) begin
      if (rst_n && compare_on) begin
        if (bin_dropped[view]) drop_seen[view]++;
        if (bin_error[view]) error_seen[view]++;
        if (bin_done[view]) begin
          done_seen[view]++;
          if (write_next[view] != write_end[view] || response_due.size() != 0) begin
            mismatches++;
            $error("view %0d: done after %0d of %0d writes with %0d responses due", view, write_next[view],
                   write_end[view], response_due.size());
          end
        end
      end
    end
  end

  // Send one record at a time with random gaps, starting at a falling edge.
  // Ready comes from flops only, so its value at the falling edge is the one
  // the next rising edge sees.
  task automatic send(input int view, input int first, input int count);
    for (int index = 0; index < count; index++) begin
      while (index != 0 && $urandom_range(
          99
      ) < 15) begin
        match_valid[view] = 1'b0;
        @(negedge clk);
      end
      match_valid[view] = 1'b1;
      match_data[view]  = (view == 0) ? records0[first+index] : records1[first+index];
      while (!match_ready[view]) @(negedge clk);
      @(negedge clk);
    end
    match_valid[view] = 1'b0;
  endtask

  // Hold the set busy for a while, as a solve that still reads it would
  task automatic release_set(input int delay);
    allowed = 1'b0;
    repeat (delay) @(negedge clk);
    allowed = 1'b1;
  endtask

  task automatic load_config(input int frame);
    int row;
    row = 1 + frame * ROW_FIELDS;
    grid_cols = table_words[row][7:0];
    grid_rows = table_words[row][22:16];
    recip_x = table_words[row+1][15:0];
    recip_y = table_words[row+1][31:16];
    scratch = {table_words[row+3][7:0], table_words[row+2]};
    bin_set = table_words[row+4][0];
  endtask

  function automatic int field(input int frame, input int view, input int index);
    return table_words[1+frame*ROW_FIELDS+FRAME_FIELDS+view*VIEW_FIELDS+index];
  endfunction

  // Start both views into a frame and stop them part way with a core reset
  task automatic interrupted_frame(input int frame);
    int cut[VIEWS];
    compare_on = 1'b0;
    for (int view = 0; view < VIEWS; view++) begin
      cut[view] = field(frame, view, 1) * 3 / 5;
      write_next[view] = 0;
      write_end[view] = 0;
    end
    $display("frame %0d: core reset after %0d and %0d records", frame, cut[0], cut[1]);
    fork
      send(0, field(frame, 0, 0), cut[0]);
      send(1, field(frame, 1, 0), cut[1]);
    join
    repeat (12) @(negedge clk);

    // Present the frame's first record through the reset and the cycle after it
    match_valid[0] = 1'b1;
    match_data[0] = records0[field(frame, 0, 0)];
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (match_ready[0] || match_ready[1]) begin
      mismatches++;
      $error("match taken during reset");
    end
    rst_n = 1'b1;
  endtask

  task automatic run_frame(input int frame);
    int records[VIEWS];
    int binned [VIEWS];
    int dropped[VIEWS];
    load_config(frame);
    for (int view = 0; view < VIEWS; view++) begin
      records[view] = field(frame, view, 1);
      write_next[view] = field(frame, view, 2);
      write_end[view] = field(frame, view, 2) + field(frame, view, 3);
      binned[view] = field(frame, view, 4);
      dropped[view] = field(frame, view, 5);
      error_at[view] = (frame == ERROR_FRAME && view == ERROR_VIEW) ? write_next[view] + ERROR_WRITE : -1;
      done_seen[view] = 0;
      drop_seen[view] = 0;
      error_seen[view] = 0;
      first_aw_cycle[view] = -1;
    end
    ready_percent = (frame == FAST_FRAME) ? 100 : 55;
    compare_on = 1'b1;
    $display("frame %0d: %0dx%0d grid, set %0d, %0d and %0d records, %0d writes per view", frame, grid_cols, grid_rows,
             bin_set, records[0], records[1], field(frame, 0, 3));

    fork
      release_set($urandom_range(50, 600));
      send(0, field(frame, 0, 0), records[0]);
      send(1, field(frame, 1, 0), records[1]);
    join
    wait (done_seen[0] != 0 && done_seen[1] != 0);
    repeat (30) @(negedge clk);

    for (int view = 0; view < VIEWS; view++) begin
      if (done_seen[view] != 1) begin
        mismatches++;
        $error("view %0d: %0d done pulses", view, done_seen[view]);
      end
      if (int'(bin_count[view]) != binned[view] || drop_seen[view] != dropped[view]) begin
        mismatches++;
        $error("view %0d: %0d binned and %0d dropped, expected %0d and %0d", view, bin_count[view], drop_seen[view],
               binned[view], dropped[view]);
      end
      if (error_seen[view] != ((error_at[view] >= 0) ? 1 : 0)) begin
        mismatches++;
        $error("view %0d: %0d error pulses", view, error_seen[view]);
      end
      $display("frame %0d view %0d: %0d writes, %0d binned, %0d dropped, %0d errors, last write at %0d", frame, view,
               field(frame, view, 3), bin_count[view], drop_seen[view], error_seen[view],
               last_w_cycle[view] - first_aw_cycle[view]);
    end

    // A frame whose writes all flush at its last marker goes at one word a cycle
    if (frame == FAST_FRAME) begin
      int span;
      span = last_w_cycle[0] - first_aw_cycle[0] + 1;
      $display("frame %0d view 0: %0d words in %0d cycles", frame, field(frame, 0, 3), span);
      if (span > field(frame, 0, 3) + field(frame, 0, 3) / 50 + 20) begin
        mismatches++;
        $error("view 0 wrote %0d words in %0d cycles", field(frame, 0, 3), span);
      end
    end
    $display("frame %0d done, %0d mismatches so far", frame, mismatches);
  endtask

  // Send records with the idle cycles that the table gives before each, and check that each is
  // taken exactly that many cycles after the one before, so that the distances between matches of
  // one cell are those intended
  task automatic send_spaced(input int view, input int first, input int count);
    int taken_before;
    for (int index = 0; index < count; index++) begin
      int gap;
      gap = (view == 0) ? gaps0[first+index] : gaps1[first+index];
      match_valid[view] = 1'b0;
      repeat (gap) @(negedge clk);
      match_valid[view] = 1'b1;
      match_data[view]  = (view == 0) ? records0[first+index] : records1[first+index];
      while (!match_ready[view]) @(negedge clk);
      if (index != 0 && cycle - taken_before != gap + 1) begin
        mismatches++;
        $error("view %0d record %0d: taken %0d cycles after the one before, sent %0d after", view, index,
               cycle - taken_before, gap + 1);
      end
      taken_before = cycle;
      @(negedge clk);
    end
    match_valid[view] = 1'b0;
  endtask

  // Matches into one cell at every distance, on both binners at once, against the model
  task automatic run_hazard_frame(input int frame);
    int row;
    int records[VIEWS];
    int binned[VIEWS];
    int dropped[VIEWS];
    row = 1 + frame * ROW_FIELDS;
    grid_cols = hazard_words[row][7:0];
    grid_rows = hazard_words[row][22:16];
    recip_x = hazard_words[row+1][15:0];
    recip_y = hazard_words[row+1][31:16];
    scratch = {hazard_words[row+3][7:0], hazard_words[row+2]};
    bin_set = hazard_words[row+4][0];
    for (int view = 0; view < VIEWS; view++) begin
      records[view] = hazard_words[row+FRAME_FIELDS+view*VIEW_FIELDS+1];
      write_next[view] = hazard_words[row+FRAME_FIELDS+view*VIEW_FIELDS+2];
      write_end[view] = write_next[view] + hazard_words[row+FRAME_FIELDS+view*VIEW_FIELDS+3];
      binned[view] = hazard_words[row+FRAME_FIELDS+view*VIEW_FIELDS+4];
      dropped[view] = hazard_words[row+FRAME_FIELDS+view*VIEW_FIELDS+5];
      error_at[view] = -1;
      done_seen[view] = 0;
      drop_seen[view] = 0;
      error_seen[view] = 0;
      first_aw_cycle[view] = -1;
    end
    ready_percent = 100;
    compare_on = 1'b1;
    $display("hazard frame %0d: %0d idle-spaced and %0d back-to-back records into single cells", frame, records[0],
             records[1]);
    fork
      send_spaced(0, hazard_words[row+FRAME_FIELDS], records[0]);
      send_spaced(1, hazard_words[row+FRAME_FIELDS+VIEW_FIELDS], records[1]);
    join
    wait (done_seen[0] != 0 && done_seen[1] != 0);
    repeat (30) @(negedge clk);
    for (int view = 0; view < VIEWS; view++) begin
      if (done_seen[view] != 1 || int'(bin_count[view]) != binned[view] || drop_seen[view] != dropped[view] ||
          error_seen[view] != 0 || write_next[view] != write_end[view]) begin
        mismatches++;
        $error("view %0d: %0d done, %0d binned, %0d dropped, %0d errors, %0d of %0d writes, expected 1, %0d, %0d, 0",
               view, done_seen[view], bin_count[view], drop_seen[view], error_seen[view], write_next[view],
               write_end[view], binned[view], dropped[view]);
      end
    end
    $display("hazard frame %0d done, %0d mismatches so far", frame, mismatches);
  endtask

  initial begin
    int frames;
    if (!$value$plusargs("build=%s", build)) begin
      $fatal(1, "missing +build=<dir>");
    end
    $readmemh({build, "/matches0.hex"}, records0);
    $readmemh({build, "/matches1.hex"}, records1);
    $readmemh({build, "/addresses0.hex"}, addresses0);
    $readmemh({build, "/addresses1.hex"}, addresses1);
    $readmemh({build, "/writes0.hex"}, words0);
    $readmemh({build, "/writes1.hex"}, words1);
    $readmemh({build, "/frames.hex"}, table_words);
    $readmemh({build, "/hazard.hex"}, hazard_words);
    $readmemh({build, "/gaps0.hex"}, gaps0);
    $readmemh({build, "/gaps1.hex"}, gaps1);
    frames = table_words[0];
    for (int view = 0; view < VIEWS; view++) begin
      match_valid[view] = 1'b0;
      match_data[view] = '0;
      error_at[view] = -1;
    end
    rst_n = 1'b0;
    ready_percent = 55;
    allowed = 1'b1;
    load_config(0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int frame = 0; frame < frames; frame++) begin
      if (frame == RESET_FRAME) begin
        load_config(frame);
        interrupted_frame(frame);
      end
      run_frame(frame);
    end
    for (int frame = 0; frame < hazard_words[0]; frame++) begin
      run_hazard_frame(frame);
    end

    if (mismatches == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches", mismatches);
    end
    $finish;
  end

endmodule
