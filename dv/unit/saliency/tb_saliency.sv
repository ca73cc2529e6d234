// Saliency unit testbench
`timescale 1ns / 1ps

module tb_saliency;

  localparam int MAX_APIX = 512 * 288 * 2;
  localparam int MAX_WRITES = 20736;
  localparam int WATCHDOG_CYCLES = 12000000;
  localparam int FLOAT_CODES = 64;
  localparam int FLOAT_PERCENT = 2;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  logic        sal_start;
  logic        sal_small;
  logic [15:0] sal_step_x;
  logic [15:0] sal_step_y;
  logic [ 7:0] sal_grid_cols;
  logic [ 6:0] sal_grid_rows;
  logic [15:0] sal_grid_step_x;
  logic [15:0] sal_grid_step_y;
  logic        sal_set;
  logic        sal_done;
  logic        sal_busy;
  logic        apix_valid;
  logic        apix_ready;
  logic [34:0] apix_data;
  logic        map_wr_valid;
  logic        map_wr_ready;
  logic        map_wr_set;
  logic        map_wr_view;
  logic [14:0] map_wr_vertex;
  logic [15:0] map_wr_saliency;
  logic [15:0] map_wr_edge;

  logic [34:0] apix [MAX_APIX];
  logic [46:0] writes_left [MAX_WRITES];
  logic [46:0] writes_right [MAX_WRITES];
  logic [15:0] float_left [MAX_WRITES];
  logic [15:0] float_right [MAX_WRITES];
  logic [15:0] config_words [7];

  string build;
  string folder;
  int cycle;
  int mismatches;
  int float_misses;
  int received [2];
  int expect_count;
  int worst_float;
  int ready_percent;
  int valid_percent;
  int done_count;

  always #0.833 clk = ~clk;

  amv_saliency dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .sal_start      (sal_start),
      .sal_small      (sal_small),
      .sal_step_x     (sal_step_x),
      .sal_step_y     (sal_step_y),
      .sal_grid_cols  (sal_grid_cols),
      .sal_grid_rows  (sal_grid_rows),
      .sal_grid_step_x(sal_grid_step_x),
      .sal_grid_step_y(sal_grid_step_y),
      .sal_set        (sal_set),
      .sal_done       (sal_done),
      .sal_busy       (sal_busy),
      .apix_valid     (apix_valid),
      .apix_ready     (apix_ready),
      .apix_data      (apix_data),
      .map_wr_valid   (map_wr_valid),
      .map_wr_ready   (map_wr_ready),
      .map_wr_set     (map_wr_set),
      .map_wr_view    (map_wr_view),
      .map_wr_vertex  (map_wr_vertex),
      .map_wr_saliency(map_wr_saliency),
      .map_wr_edge    (map_wr_edge)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  function automatic logic [46:0] model_write(input int view, input int index);
    return view == 0 ? writes_left[index] : writes_right[index];
  endfunction

  function automatic logic [15:0] float_sample(input int view, input int vertex);
    return view == 0 ? float_left[vertex] : float_right[vertex];
  endfunction

  // Take map writes with backpressure; each view in its own order, bit for bit
  always @(posedge clk) begin
    map_wr_ready <= ($urandom_range(99) < ready_percent);
    if (sal_done) done_count++;
    if (rst_n && map_wr_valid && map_wr_ready) begin
      int view;
      int index;
      int want;
      int diff;
      view = int'(map_wr_view);
      index = received[view];
      if (index >= expect_count) begin
        mismatches++;
        $error("extra write of view %0d vertex %0d", view, map_wr_vertex);
      end else begin
        if ({map_wr_vertex, map_wr_edge, map_wr_saliency} !== model_write(view, index) ||
            map_wr_set !== sal_set) begin
          mismatches++;
          if (mismatches < 10) begin
            $error("view %0d write %0d: vertex %0d edge %0d saliency %0d, model vertex %0d edge %0d saliency %0d",
                   view, index, map_wr_vertex, map_wr_edge, map_wr_saliency,
                   model_write(view, index)[46:32], model_write(view, index)[31:16],
                   model_write(view, index)[15:0]);
          end
        end

        // Compare with the float64 saliency from NumPy's FFT
        want = int'(float_sample(view, int'(map_wr_vertex)));
        diff = int'(map_wr_saliency) - want;
        if (diff < 0) diff = -diff;
        if (diff > worst_float) worst_float = diff;
        if (diff > FLOAT_CODES + want * FLOAT_PERCENT / 100) begin
          float_misses++;
          mismatches++;
          if (float_misses < 10) begin
            $error("view %0d vertex %0d: saliency %0d, float64 %0d", view, map_wr_vertex,
                   map_wr_saliency, want);
          end
        end
      end
      received[view]++;
    end
  end

  // Count cycles per stripe from the stripe sequencer
  int stripe_start;
  int stripe_longest;
  always @(posedge clk) begin
    if (dut.u_stripe.rs_state == 3'd2 && dut.u_stripe.run == 2'd0) begin
      stripe_start <= cycle;
    end
    if (dut.u_stripe.rs_state == 3'd4 && dut.u_stripe.run == 2'd3 && dut.u_stripe.run_done &&
        dut.u_stripe.s_idle && cycle - stripe_start > stripe_longest) begin
      stripe_longest <= cycle - stripe_start;
    end
  end

  task automatic load_case(input string name);
    folder = {build, "/", name};
    $readmemh({folder, "/apix.hex"}, apix);
    $readmemh({folder, "/writes_left.hex"}, writes_left);
    $readmemh({folder, "/writes_right.hex"}, writes_right);
    $readmemh({folder, "/float_0.hex"}, float_left);
    $readmemh({folder, "/float_1.hex"}, float_right);
    $readmemh({folder, "/config.hex"}, config_words);
    expect_count = int'(config_words[3]) * int'(config_words[4]);
    $display("case %s: small %0d, grid %0dx%0d", name, config_words[0], config_words[3],
             config_words[4]);
  endtask

  task automatic start_frame(input bit set);
    @(negedge clk);
    sal_start = 1'b1;
    sal_small = config_words[0][0];
    sal_step_x = config_words[1];
    sal_step_y = config_words[2];
    sal_grid_cols = 8'(config_words[3]);
    sal_grid_rows = 7'(config_words[4]);
    sal_grid_step_x = config_words[5];
    sal_grid_step_y = config_words[6];
    sal_set = set;
    @(negedge clk);
    sal_start = 1'b0;
    sal_small = 1'b0;
    sal_grid_cols = '0;
  endtask

  // Send a frame's analysis stream; stop_after >= 0 leaves it early with a point offered
  task automatic run_frame(input bit set, input int stop_after);
    int total;
    int sent;
    int start_cycle;
    int done_before;
    bit taken;
    total = (config_words[0][0] ? 256 * 144 : 512 * 288) * 2;
    received[0] = 0;
    received[1] = 0;
    worst_float = 0;
    stripe_longest = 0;
    done_before = done_count;
    start_frame(set);
    start_cycle = cycle;
    sent = 0;
    while (sent < total) begin
      if (stop_after >= 0 && sent >= stop_after) begin
        return;
      end
      if (!apix_valid) begin
        apix_valid = ($urandom_range(99) < valid_percent);
      end
      apix_data = apix[sent];
      #0.1;
      taken = apix_valid && apix_ready;
      @(negedge clk);
      if (taken) begin
        apix_valid = 1'b0;
        sent++;
        if (sent % (total / 8) == 0) begin
          $display("  %0d of %0d pixels in after %0d cycles, %0d + %0d writes", sent, total,
                   cycle - start_cycle, received[0], received[1]);
        end
      end
    end
    apix_valid = 1'b0;
    while (sal_busy) @(negedge clk);
    @(negedge clk);
    $display("  frame done after %0d cycles, longest stripe %0d cycles", cycle - start_cycle,
             stripe_longest);
    for (int view = 0; view < 2; view++) begin
      if (received[view] != expect_count) begin
        mismatches++;
        $error("view %0d: %0d writes, expected %0d", view, received[view], expect_count);
      end
    end
    if (done_count != done_before + 1) begin
      mismatches++;
      $error("%0d done pulses", done_count - done_before);
    end
    $display("  %0d writes a view checked, float64 error at most %0d codes, %0d mismatches so far",
             expect_count, worst_float, mismatches);
  endtask

  initial begin
    string only;
    if (!$value$plusargs("build=%s", build)) begin
      $fatal(1, "missing +build=<dir>");
    end
    sal_start = 1'b0;
    sal_small = 1'b0;
    sal_step_x = '0;
    sal_step_y = '0;
    sal_grid_cols = '0;
    sal_grid_rows = '0;
    sal_grid_step_x = '0;
    sal_grid_step_y = '0;
    sal_set = 1'b0;
    apix_valid = 1'b0;
    apix_data = '0;
    valid_percent = 90;
    ready_percent = 50;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Small frame with gaps and backpressure
    load_case("small");
    run_frame(1'b1, -1);

    // Reset in mid-frame, an access in the first cycle after it, then the frame again
    $display("reset in mid-frame");
    run_frame(1'b0, 40000);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (apix_ready || map_wr_valid || sal_busy) begin
      mismatches++;
      $error("unit active in reset");
    end
    rst_n = 1'b1;
    apix_valid = 1'b1;
    apix_data = apix[0];
    #0.1;
    if (apix_ready || map_wr_valid) begin
      mismatches++;
      $error("unit active in the first cycle after reset");
    end
    valid_percent = 100;
    ready_percent = 100;
    run_frame(1'b0, -1);

    // Full size at full rate, for the cycle count
    if (!$test$plusargs("small_only")) begin
      load_case("large");
      run_frame(1'b1, -1);
    end

    if (mismatches == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches, %0d against float64", mismatches, float_misses);
    end
    $finish;
  end

endmodule
