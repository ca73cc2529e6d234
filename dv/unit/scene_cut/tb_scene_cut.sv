// Scene-cut testbench
`timescale 1ns / 1ps

module tb_scene_cut;

  localparam int MAX_SAMPLES = 131072;
  localparam int FIELDS = 10;
  localparam int MAX_FRAMES = 64;
  localparam int WATCHDOG_CYCLES = 1000000;
  localparam int END_AFTER = 0;
  localparam int END_WITH_LAST = 1;
  localparam int END_THEN_NEXT = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [10:0] view_w;
  logic [10:0] view_h;
  logic [7:0] grid_cols;
  logic [6:0] grid_rows;
  logic [15:0] threshold;
  logic thumb_valid;
  logic thumb_ready;
  logic [22:0] thumb_data;
  logic thumb_end;
  logic cut_abort;
  logic cut_done;
  logic cut_flag;

  logic [22:0] samples[MAX_SAMPLES];
  logic [31:0] table_words[1+FIELDS*MAX_FRAMES];

  string build;
  int cycle;
  int mismatches;
  int frames;
  int answers;
  int answer_frame;
  int cuts;

  always #0.833 clk = ~clk;

  amv_scene_cut dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_view_w   (view_w),
      .cfg_view_h   (view_h),
      .cfg_grid_cols(grid_cols),
      .cfg_grid_rows(grid_rows),
      .cfg_threshold(threshold),
      .thumb_valid  (thumb_valid),
      .thumb_ready  (thumb_ready),
      .thumb_data   (thumb_data),
      .thumb_end    (thumb_end),
      .cut_abort    (cut_abort),
      .cut_done     (cut_done),
      .cut_flag     (cut_flag)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  function automatic int field(input int frame, input int index);
    return table_words[1+frame*FIELDS+index];
  endfunction

  // Skip interrupted frames, which get no answer
  function automatic int answered_after(input int frame);
    int next;
    next = frame + 1;
    while (next < frames && field(next, 8) != 0) next++;
    return next;
  endfunction

  // Compare every answer with the frame it belongs to
  always @(posedge clk) begin
    if (rst_n && cut_done) begin
      if (answer_frame >= frames) begin
        mismatches++;
        $error("answer without a frame");
      end else begin
        if (cut_flag !== 1'(field(answer_frame, 9))) begin
          mismatches++;
          $error("frame %0d: cut %0d, expected %0d", answer_frame, cut_flag, field(answer_frame, 9));
        end
        $display("frame %0d: cut %0d", answer_frame, cut_flag);
      end
      answers++;
      cuts += cut_flag;
      answer_frame = answered_after(answer_frame);
    end
  end

  task automatic load_config(input int frame);
    view_w = 11'(field(frame, 0));
    view_h = 11'(field(frame, 1));
    grid_cols = 8'(field(frame, 2));
    grid_rows = 7'(field(frame, 3));
    threshold = 16'(field(frame, 4));
  endtask

  // Send samples from a falling edge on. Ready comes from a flop, so its value
  // at the falling edge is the one the next rising edge sees. With end_mode
  // END_WITH_LAST the end is pulsed together with the last sample.
  task automatic send(input int first, input int count, input int end_mode);
    for (int index = 0; index < count; index++) begin
      while (index != 0 && $urandom_range(
          99
      ) < 20) begin
        thumb_valid = 1'b0;
        @(negedge clk);
      end
      thumb_valid = 1'b1;
      thumb_data  = samples[first+index];
      thumb_end   = (end_mode == END_WITH_LAST) && (index == count - 1);
      while (!thumb_ready) @(negedge clk);
      @(negedge clk);
      thumb_end = 1'b0;
    end
    thumb_valid = 1'b0;
  endtask

  task automatic pulse_end();
    thumb_end = 1'b1;
    @(negedge clk);
    thumb_end = 1'b0;
  endtask

  initial begin
    int frame;
    int complete;
    if (!$value$plusargs("build=%s", build)) begin
      $fatal(1, "missing +build=<dir>");
    end
    $readmemh({build, "/samples.hex"}, samples);
    $readmemh({build, "/frames.hex"}, table_words);
    frames = table_words[0];
    answer_frame = (field(0, 8) != 0) ? answered_after(0) : 0;
    rst_n = 1'b0;
    thumb_valid = 1'b0;
    thumb_data = '0;
    thumb_end = 1'b0;
    cut_abort = 1'b0;
    load_config(0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    frame = 0;
    while (frame < frames) begin
      int end_mode;
      load_config(frame);
      end_mode = field(frame, 7);
      $display("frame %0d: %0dx%0d view, %0dx%0d grid, %0d samples, threshold %h", frame, view_w, view_h, grid_cols,
               grid_rows, field(frame, 6), threshold);

      // Abort the frame half way: its samples stay in the thumbnail and it gets no answer
      if (field(frame, 8) == 2) begin
        send(field(frame, 5), field(frame, 6) / 2, END_AFTER);
        cut_abort = 1'b1;
        repeat (5) @(negedge clk);
        cut_abort = 1'b0;
        $display("frame %0d: aborted after %0d samples", frame, field(frame, 6) / 2);
        frame++;
        continue;
      end

      // Stop the frame half way with a reset, holding the next sample through it
      if (field(frame, 8) != 0) begin
        send(field(frame, 5), field(frame, 6) / 2, END_AFTER);
        thumb_valid = 1'b1;
        thumb_data = samples[field(frame+1, 5)];
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        $display("frame %0d: reset after %0d samples", frame, field(frame, 6) / 2);
        frame++;
        continue;
      end

      send(field(frame, 5), field(frame, 6), end_mode);
      if (end_mode == END_AFTER) begin
        repeat ($urandom_range(0, 4)) @(negedge clk);
        pulse_end();
      end else if (end_mode == END_THEN_NEXT) begin
        pulse_end();
      end
      if (end_mode != END_THEN_NEXT) begin
        wait (answer_frame > frame);
        @(negedge clk);
      end
      frame++;
    end
    repeat (20) @(negedge clk);

    complete = 0;
    for (int index = 0; index < frames; index++) complete += (field(index, 8) == 0);
    if (answers != complete) begin
      mismatches++;
      $error("%0d answers for %0d complete frames", answers, complete);
    end
    $display("%0d answers, %0d cuts", answers, cuts);
    if (mismatches == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches", mismatches);
    end
    $finish;
  end

endmodule
