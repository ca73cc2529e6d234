// Grid sampler testbench
`timescale 1ns / 1ps

module tb_grid_sample;

  localparam int MAX_PIXELS = 262144;
  localparam int MAX_WRITES = 32768;
  localparam int CASES = 3;
  localparam int FIELDS = 7;
  localparam int WATCHDOG_CYCLES = 2000000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  logic        gs_start;
  logic        gs_small;
  logic [15:0] gs_step_x;
  logic [15:0] gs_step_y;
  logic [ 7:0] gs_grid_cols;
  logic [ 6:0] gs_grid_rows;
  logic [15:0] gs_grid_step_x;
  logic [15:0] gs_grid_step_y;
  logic        gs_set;
  logic        gs_busy;
  logic        gs_done;
  logic        in_valid;
  logic        in_ready;
  logic [26:0] in_sum;
  logic [12:0] in_edge;
  logic        map_wr_valid;
  logic        map_wr_ready;
  logic        map_wr_set;
  logic        map_wr_view;
  logic [14:0] map_wr_vertex;
  logic [15:0] map_wr_saliency;
  logic [15:0] map_wr_edge;

  logic [39:0] pixels [MAX_PIXELS];
  logic [46:0] writes [MAX_WRITES];
  logic [15:0] config_words [CASES*FIELDS];
  int pixel_start [CASES];
  int write_start [CASES];

  string build;
  int cycle;
  int mismatches;
  int received;
  int expect_base;
  int expect_count;
  int ready_percent;
  int valid_percent;
  int done_count;

  always #0.833 clk = ~clk;

  amv_grid_sample dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .gs_start       (gs_start),
      .gs_small       (gs_small),
      .gs_step_x      (gs_step_x),
      .gs_step_y      (gs_step_y),
      .gs_grid_cols   (gs_grid_cols),
      .gs_grid_rows   (gs_grid_rows),
      .gs_grid_step_x (gs_grid_step_x),
      .gs_grid_step_y (gs_grid_step_y),
      .gs_set         (gs_set),
      .gs_view        (1'b1),
      .gs_busy        (gs_busy),
      .gs_done        (gs_done),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in_sum         (in_sum),
      .in_edge        (in_edge),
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

  // Take writes with random backpressure and compare in order
  always @(posedge clk) begin
    map_wr_ready <= ($urandom_range(99) < ready_percent);
    if (gs_done) done_count++;
    if (rst_n && map_wr_valid && map_wr_ready) begin
      if (received >= expect_count) begin
        mismatches++;
        $error("extra write of vertex %0d", map_wr_vertex);
      end else if ({map_wr_vertex, map_wr_edge, map_wr_saliency} !==
                   writes[expect_base+received] || map_wr_set !== gs_set ||
                   map_wr_view !== 1'b1) begin
        mismatches++;
        if (mismatches < 10) begin
          $error("write %0d: vertex %0d edge %0d saliency %0d, expected vertex %0d edge %0d saliency %0d",
                 received, map_wr_vertex, map_wr_edge, map_wr_saliency,
                 writes[expect_base+received][46:32], writes[expect_base+received][31:16],
                 writes[expect_base+received][15:0]);
        end
      end
      received++;
    end
  end

  function automatic int field(input int index, input int number);
    return int'(config_words[index*FIELDS+number]);
  endfunction

  task automatic start_case(input int index);
    @(negedge clk);
    gs_start = 1'b1;
    gs_small = field(index, 0)[0];
    gs_step_x = 16'(field(index, 1));
    gs_step_y = 16'(field(index, 2));
    gs_grid_cols = 8'(field(index, 3));
    gs_grid_rows = 7'(field(index, 4));
    gs_grid_step_x = 16'(field(index, 5));
    gs_grid_step_y = 16'(field(index, 6));
    gs_set = index[0];
    @(negedge clk);
    gs_start = 1'b0;
    gs_small = 1'b0;
    gs_step_x = '0;
    gs_grid_cols = '0;
  endtask

  // Send one case's map lines; stop_after >= 0 ends early for a reset
  task automatic run_case(input int index, input int stop_after);
    int total;
    int sent;
    bit taken;
    int width;
    int height;
    int done_before;
    width = field(index, 0) ? 256 : 512;
    height = field(index, 0) ? 144 : 288;
    total = width * height;
    expect_base = write_start[index];
    expect_count = field(index, 3) * field(index, 4);
    received = 0;
    done_before = done_count;
    $display("case %0d: %0dx%0d, grid %0dx%0d, %0d writes", index, width, height, field(index, 3),
             field(index, 4), expect_count);
    start_case(index);
    sent = 0;
    while (sent < total) begin
      // Leave the last point offered, so the reset lands on a held transfer
      if (stop_after >= 0 && sent >= stop_after) begin
        return;
      end
      if (!in_valid) begin
        in_valid = ($urandom_range(99) < valid_percent);
      end
      {in_sum, in_edge} = pixels[pixel_start[index]+sent];
      #0.1;
      taken = in_valid && in_ready;
      @(negedge clk);
      if (taken) begin
        in_valid = 1'b0;
        sent++;
        if (sent % width == 0 && (sent / width) % 64 == 0) begin
          $display("case %0d: %0d lines sent, %0d writes", index, sent / width, received);
        end
      end
    end
    in_valid = 1'b0;
    while (gs_busy) @(negedge clk);
    @(negedge clk);
    if (received != expect_count) begin
      mismatches++;
      $error("case %0d: %0d writes, expected %0d", index, received, expect_count);
    end
    if (done_count != done_before + 1) begin
      mismatches++;
      $error("case %0d: %0d done pulses", index, done_count - done_before);
    end
    $display("case %0d: %0d writes checked, %0d mismatches so far", index, received, mismatches);
  endtask

  initial begin
    int pixel;
    int write;
    if (!$value$plusargs("build=%s", build)) begin
      $fatal(1, "missing +build=<dir>");
    end
    $readmemh({build, "/grid_in.hex"}, pixels);
    $readmemh({build, "/grid_writes.hex"}, writes);
    $readmemh({build, "/grid_cases.hex"}, config_words);
    pixel = 0;
    write = 0;
    for (int i = 0; i < CASES; i++) begin
      pixel_start[i] = pixel;
      write_start[i] = write;
      pixel += (field(i, 0) ? 256 * 144 : 512 * 288);
      write += field(i, 3) * field(i, 4);
    end
    $display("loaded %0d cases, %0d pixels, %0d writes", CASES, pixel, write);

    gs_start = 1'b0;
    gs_small = 1'b0;
    gs_step_x = '0;
    gs_step_y = '0;
    gs_grid_cols = '0;
    gs_grid_rows = '0;
    gs_grid_step_x = '0;
    gs_grid_step_y = '0;
    gs_set = 1'b0;
    in_valid = 1'b0;
    in_sum = '0;
    in_edge = '0;
    valid_percent = 90;
    ready_percent = 60;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every case with gaps on the input and backpressure on the writes
    for (int i = 0; i < CASES; i++) begin
      run_case(i, -1);
    end

    // Full rate
    valid_percent = 100;
    ready_percent = 100;
    run_case(0, -1);

    // Reset in mid-frame, an access in the first cycle after it, then a whole frame
    $display("reset in mid-frame");
    ready_percent = 70;
    run_case(2, 20000);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (map_wr_valid || in_ready || gs_busy) begin
      mismatches++;
      $error("sampler active in reset");
    end
    rst_n = 1'b1;
    in_valid = 1'b1;
    {in_sum, in_edge} = pixels[pixel_start[2]];
    #0.1;
    if (in_ready || map_wr_valid) begin
      mismatches++;
      $error("sampler active in the first cycle after reset");
    end
    run_case(2, -1);

    if (mismatches == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches", mismatches);
    end
    $finish;
  end

endmodule
