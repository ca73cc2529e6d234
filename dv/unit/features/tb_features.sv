// Features unit testbench
`timescale 1ns / 1ps

module tb_features;

  localparam int APIX_W = 35;
  localparam int FEAT_W = 293;
  localparam int MAX_PIXELS = 600000;
  localparam int MAX_RECORDS = 20000;
  localparam int MAX_FRAMES = 16;
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int READY_HOLD_CYCLES = 100000;

  logic              clk = 1'b0;
  logic              rst_n = 1'b1;
  logic [      15:0] threshold;
  logic [       3:0] cap;
  logic              pix_valid;
  logic              pix_ready;
  logic [APIX_W-1:0] pix_data;
  logic              feat_valid;
  logic              feat_ready;
  logic [FEAT_W-1:0] feat_data;

  logic [APIX_W-1:0] pixels [MAX_PIXELS];
  logic [FEAT_W-1:0] expected [MAX_RECORDS];
  logic [      31:0] table_words [6*MAX_FRAMES+3];

  string build;
  int cycle;
  int mismatches;
  int checked;
  int frame_count;
  int next_record;
  int last_record;
  bit compare_on;
  int ready_percent;
  int ready_hold_end;
  int input_held_cycles;

  always #0.833 clk = ~clk;

  amv_features dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_small    (1'b1),
      .cfg_threshold(threshold),
      .cfg_cap      (cap),
      .pix_valid    (pix_valid),
      .pix_ready    (pix_ready),
      .pix_data     (pix_data),
      .feat_valid   (feat_valid),
      .feat_ready   (feat_ready),
      .feat_data    (feat_data)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // Take records with random backpressure and compare them in order
  always @(posedge clk) begin
    feat_ready <= (cycle >= ready_hold_end) && ($urandom_range(99) < ready_percent);
    if (pix_valid && !pix_ready) begin
      input_held_cycles <= input_held_cycles + 1;
    end
    if (rst_n && feat_valid && feat_ready && compare_on) begin
      if (next_record >= last_record) begin
        mismatches++;
        $error("unexpected record %h", feat_data);
      end else begin
        if (feat_data !== expected[next_record]) begin
          mismatches++;
          if (mismatches < 10) begin
            $error("record %0d: got x %0d y %0d view %0d mark %0d score %0d, expected x %0d y %0d view %0d mark %0d score %0d%s",
                   next_record, feat_data[8:0], feat_data[17:9], feat_data[290], feat_data[291],
                   feat_data[33:18], expected[next_record][8:0], expected[next_record][17:9],
                   expected[next_record][290], expected[next_record][291],
                   expected[next_record][33:18],
                   (feat_data[289:34] !== expected[next_record][289:34]) ? ", descriptor differs" : "");
          end
        end
        checked++;
        next_record <= next_record + 1;
      end
    end
  end

  // Send one frame, with idle cycles, optionally resetting after some pixels
  task automatic send_frame(input int first, input int count, input int reset_at);
    int index;
    index = 0;
    while (index < count) begin
      @(negedge clk);
      if (reset_at >= 0 && index == reset_at) begin
        $display("reset after %0d pixels", index);
        pix_valid = 1'b0;
        rst_n = 1'b0;
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        return;
      end
      if ($urandom_range(99) < 85) begin
        pix_valid = 1'b1;
        pix_data = pixels[first+index];
        @(posedge clk);
        while (!pix_ready) @(posedge clk);
        index++;
        @(negedge clk);
        pix_valid = 1'b0;
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("build=%s", build)) begin
      $fatal(1, "missing +build=<dir>");
    end
    $readmemh({build, "/pixels.hex"}, pixels);
    $readmemh({build, "/expected.hex"}, expected);
    $readmemh({build, "/frames.hex"}, table_words);
    frame_count = table_words[0];
    pix_valid = 1'b0;
    pix_data = '0;
    ready_percent = 70;
    ready_hold_end = 0;
    input_held_cycles = 0;
    compare_on = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int frame = 0; frame < frame_count; frame++) begin
      int first_pixel, first_record, records, reset_at, pixel_count;
      first_pixel = table_words[1+6*frame];
      first_record = table_words[2+6*frame];
      records = table_words[3+6*frame];
      reset_at = $signed(table_words[6+6*frame]);
      pixel_count = table_words[1+6*(frame+1)] - first_pixel;
      if (frame == frame_count - 1) pixel_count = table_words[1+6*frame_count] - first_pixel;
      threshold = table_words[4+6*frame];
      cap = table_words[5+6*frame];
      ready_percent = (frame % 2) ? 30 : 90;
      next_record = first_record;
      last_record = first_record + records;
      compare_on = (reset_at < 0);

      // Hold the records of the first frame off long enough that both tile-row buffers of a view
      // fill and the features pipeline stalls its input
      ready_hold_end = (frame == 0) ? cycle + READY_HOLD_CYCLES : 0;
      $display("frame %0d: %0d pixels, %0d records expected, ready %0d%%, held for %0d cycles",
               frame, pixel_count, records, ready_percent, (frame == 0) ? READY_HOLD_CYCLES : 0);
      input_held_cycles = 0;
      send_frame(first_pixel, pixel_count, reset_at);
      if (frame == 0) begin
        $display("frame %0d: input held for %0d cycles", frame, input_held_cycles);
        if (input_held_cycles == 0) begin
          mismatches++;
          $error("the held records never stalled the pixel input");
        end
      end
      if (reset_at < 0) begin
        wait (next_record == last_record);
        repeat (50) @(posedge clk);
        $display("frame %0d: %0d records compared, %0d mismatches so far", frame, records,
                 mismatches);
      end
    end

    if (feat_valid) begin
      mismatches++;
      $error("record left over after the last frame");
    end
    if (checked != table_words[2+6*frame_count]) begin
      mismatches++;
      $error("compared %0d records, expected %0d", checked, table_words[2+6*frame_count]);
    end
    if (mismatches == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches", mismatches);
    end
    $finish;
  end

endmodule
