// Unpack and scaler testbench
`timescale 1ns / 1ps

module tb_unpack_scaler;

  localparam int UP_W = 54;
  localparam int APIX_W = 35;
  localparam int THUMB_W = 23;
  localparam int MAX_PIXELS = 1 << 20;
  localparam int MAX_RECORDS = 1 << 21;
  localparam int MAX_THUMBS = 1 << 16;
  localparam int MAX_TABLE = 1024;
  localparam int WATCHDOG_CYCLES = 8000000;
  localparam int STALL_CYCLES = 200000;

  // Case table fields, as gen.py writes them
  localparam int F_VIEW_W = 0;
  localparam int F_VIEW_H = 1;
  localparam int F_SMALL = 2;
  localparam int F_STEP_X = 3;
  localparam int F_STEP_Y = 4;
  localparam int F_GRID_COLS = 5;
  localparam int F_GRID_ROWS = 6;
  localparam int F_RECIP_X = 7;
  localparam int F_RECIP_Y = 8;
  localparam int F_FIRST_PIXEL = 9;
  localparam int F_PIXELS = 10;
  localparam int F_FIRST_RECORD = 11;
  localparam int F_RECORDS = 12;
  localparam int F_FIRST_THUMB = 13;
  localparam int F_THUMBS = 14;
  localparam int F_RESET_AT = 15;
  localparam int F_VALID = 16;
  localparam int F_READY = 17;
  localparam int F_THUMB_READY = 18;
  localparam int F_FRAMES = 19;
  localparam int F_TAIL_STALL = 20;
  localparam int TAIL_RECORDS = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [10:0] view_w;
  logic [10:0] view_h;
  logic small_image;
  logic [15:0] step_x;
  logic [15:0] step_y;
  logic [7:0] grid_cols;
  logic [6:0] grid_rows;
  logic [15:0] recip_x;
  logic [15:0] recip_y;
  logic in_valid;
  logic in_ready;
  logic [31:0] in_data;
  logic in_sof;
  logic in_eol;
  logic up_valid;
  logic up_ready;
  logic [UP_W-1:0] up_data;
  logic pix_valid;
  logic pix_ready;
  logic [APIX_W-1:0] pix_data;
  logic thumb_valid;
  logic thumb_ready;
  logic [THUMB_W-1:0] thumb_data;
  logic done;

  logic [33:0] pixels[MAX_PIXELS];
  logic [APIX_W-1:0] records[MAX_RECORDS];
  logic [THUMB_W-1:0] thumbs[MAX_THUMBS];
  logic [31:0] table_words[MAX_TABLE];

  string build;
  int cycle;
  int quiet_cycles;
  int mismatches;
  int send_index;
  int send_limit;
  int next_record;
  int record_limit;
  int next_thumb;
  int thumb_limit;
  int done_count;
  int first_record;
  int first_thumb;
  int frame_records;
  int frame_thumbs;
  bit tail_stall;
  int valid_percent = 100;
  int ready_percent = 100;
  int thumb_percent = 100;
  int first_take_cycle;
  int last_take_cycle;
  bit driving;

  always #0.833 clk = ~clk;

  amv_unpack dut_unpack (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_view_w  (view_w),
      .up_in_valid (in_valid),
      .up_in_ready (in_ready),
      .up_in_data  (in_data),
      .up_in_sof   (in_sof),
      .up_in_eol   (in_eol),
      .up_out_valid(up_valid),
      .up_out_ready(up_ready),
      .up_out_data (up_data)
  );

  amv_scaler dut_scaler (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_view_w    (view_w),
      .cfg_view_h    (view_h),
      .cfg_small     (small_image),
      .cfg_step_x    (step_x),
      .cfg_step_y    (step_y),
      .cfg_grid_cols (grid_cols),
      .cfg_grid_rows (grid_rows),
      .cfg_recip_x   (recip_x),
      .cfg_recip_y   (recip_y),
      .sc_in_valid   (up_valid),
      .sc_in_ready   (up_ready),
      .sc_in_data    (up_data),
      .sc_pix_valid  (pix_valid),
      .sc_pix_ready  (pix_ready),
      .sc_pix_data   (pix_data),
      .sc_thumb_valid(thumb_valid),
      .sc_thumb_ready(thumb_ready),
      .sc_thumb_data (thumb_data),
      .sc_done       (done)
  );

  // Watchdogs on the whole run and on a stalled one
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ((in_valid && in_ready) || (pix_valid && pix_ready) || (thumb_valid && thumb_ready) ||
        !driving) begin
      quiet_cycles <= 0;
    end else begin
      quiet_cycles <= quiet_cycles + 1;
    end
    if (cycle > WATCHDOG_CYCLES || quiet_cycles > STALL_CYCLES) begin
      $fatal(1, "watchdog at cycle %0d: pixel %0d of %0d sent, record %0d of %0d, thumb %0d of %0d",
             cycle, send_index, send_limit, next_record, record_limit, next_thumb, thumb_limit);
    end
  end

  // Frame stream source with random gaps, holding each pixel until taken
  always @(posedge clk) begin
    if (!rst_n || !driving) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        send_index++;
        last_take_cycle = cycle;
        if (first_take_cycle < 0) first_take_cycle = cycle;
      end
      if (!in_valid || in_ready) begin
        if (send_index < send_limit && $urandom_range(1, 100) <= valid_percent) begin
          in_valid <= 1'b1;
          {in_eol, in_sof, in_data} <= pixels[send_index];
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // Analysis stream sink, compared in order
  always @(posedge clk) begin
    if (tail_stall && frame_records > 0 &&
        (next_record - first_record) % frame_records >= frame_records - TAIL_RECORDS) begin
      pix_ready <= ($urandom_range(1, 100) == 1);
    end else begin
      pix_ready <= ($urandom_range(1, 100) <= ready_percent);
    end
    if (rst_n && pix_valid && pix_ready) begin
      if (next_record >= record_limit) begin
        mismatches++;
        $error("analysis pixel beyond the expected stream: %09h", pix_data);
      end else begin
        if (pix_data !== records[next_record]) begin
          mismatches++;
          if (mismatches <= 10) begin
            $error("record %0d: got %09h, expected %09h", next_record, pix_data,
                   records[next_record]);
          end
        end
        next_record++;
      end
    end
  end

  // Thumbnail sink, compared in order
  always @(posedge clk) begin
    thumb_ready <= ($urandom_range(1, 100) <= thumb_percent);
    if (rst_n && thumb_valid && thumb_ready) begin
      if (next_thumb >= thumb_limit) begin
        mismatches++;
        $error("thumbnail record beyond the expected stream: %06h", thumb_data);
      end else begin
        if (thumb_data !== thumbs[next_thumb]) begin
          mismatches++;
          if (mismatches <= 10) begin
            $error("thumbnail %0d: got r %0d c %0d luma %0d, expected r %0d c %0d luma %0d",
                   next_thumb, thumb_data[22:16], thumb_data[15:8], thumb_data[7:0],
                   thumbs[next_thumb][22:16], thumbs[next_thumb][15:8], thumbs[next_thumb][7:0]);
          end
        end
        next_thumb++;
      end
    end
  end

  // Each done pulse closes exactly one frame on both outputs
  always @(posedge clk) begin
    if (rst_n && done) begin
      done_count++;
      if (next_record - first_record != done_count * frame_records ||
          next_thumb - first_thumb != done_count * frame_thumbs) begin
        mismatches++;
        $error("done pulse %0d after %0d records and %0d samples, expected %0d and %0d",
               done_count, next_record - first_record, next_thumb - first_thumb,
               done_count * frame_records, done_count * frame_thumbs);
      end
    end
  end

  function automatic int field(input int index, input int name);
    return table_words[2+index*table_words[1]+name];
  endfunction

  // Load a case's configuration and expectations
  task automatic setup_case(input int index);
    view_w = field(index, F_VIEW_W);
    view_h = field(index, F_VIEW_H);
    small_image = field(index, F_SMALL);
    step_x = field(index, F_STEP_X);
    step_y = field(index, F_STEP_Y);
    grid_cols = field(index, F_GRID_COLS);
    grid_rows = field(index, F_GRID_ROWS);
    recip_x = field(index, F_RECIP_X);
    recip_y = field(index, F_RECIP_Y);
    valid_percent = field(index, F_VALID);
    ready_percent = field(index, F_READY);
    thumb_percent = field(index, F_THUMB_READY);
    next_record = field(index, F_FIRST_RECORD);
    record_limit = next_record + field(index, F_RECORDS);
    next_thumb = field(index, F_FIRST_THUMB);
    thumb_limit = next_thumb + field(index, F_THUMBS);
    send_index = field(index, F_FIRST_PIXEL);
    send_limit = send_index + field(index, F_PIXELS);
    if ($signed(field(index, F_RESET_AT)) >= 0) begin
      send_limit = send_index + field(index, F_RESET_AT);
    end
    done_count = 0;
    first_take_cycle = -1;
    first_record = field(index, F_FIRST_RECORD);
    first_thumb = field(index, F_FIRST_THUMB);
    frame_records = field(index, F_RECORDS) / field(index, F_FRAMES);
    frame_thumbs = field(index, F_THUMBS) / field(index, F_FRAMES);
    tail_stall = field(index, F_TAIL_STALL);
  endtask

  // Reset both units; nothing may be taken or offered meanwhile
  task automatic reset_units(input int cycles, input int next_case);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (in_ready !== 1'b0 || up_ready !== 1'b0 || pix_valid !== 1'b0 ||
          thumb_valid !== 1'b0 || done !== 1'b0) begin
        mismatches++;
        $error("ready, valid or done high during reset");
      end
    end
    if (next_case >= 0) begin
      setup_case(next_case);
    end
    rst_n = 1'b1;
    @(posedge clk);
    @(negedge clk);
    if (next_case >= 0 && !(in_valid && in_ready)) begin
      mismatches++;
      $error("first pixel not taken in the first cycle after reset");
    end
  endtask

  task automatic run_case(input int index, input string name);
    int reset_at = $signed(field(index, F_RESET_AT));
    int frames = field(index, F_FRAMES);
    int pixel_count = field(index, F_PIXELS);
    $display(
        "case %0d, %s: view %0dx%0d, small_image %0d, steps %0d %0d, grid %0dx%0d, %0d frames",
        index, name, view_w, view_h, small_image, step_x, step_y, grid_cols, grid_rows, frames);
    driving = 1'b1;
    if (reset_at >= 0) begin
      while (send_index < send_limit) @(posedge clk);
      repeat (300) @(posedge clk);
      $display("case %0d: reset after %0d pixels, %0d analysis pixels and %0d samples compared",
               index, reset_at, next_record - field(index, F_FIRST_RECORD), next_thumb - field(
               index, F_FIRST_THUMB));
      if (done_count != 0) begin
        mismatches++;
        $error("done pulse from an unfinished frame");
      end
      return;
    end
    while (next_record < record_limit || next_thumb < thumb_limit || done_count < frames) begin
      @(posedge clk);
    end
    repeat (100) @(posedge clk);
    if (done_count != frames) begin
      mismatches++;
      $error("%0d done pulses for %0d frames", done_count, frames);
    end
    $display(
        "case %0d: %0d pixels in %0d cycles, %0d analysis pixels, %0d samples, %0d mismatches so far",
        index, pixel_count, last_take_cycle - first_take_cycle + 1, field(index, F_RECORDS), field(
        index, F_THUMBS), mismatches);
    if (valid_percent == 100 && ready_percent == 100 && thumb_percent == 100 &&
        view_w >= (small_image ? 256 : 512) && view_h >= (small_image ? 144 : 288) &&
        last_take_cycle - first_take_cycle + 1 > pixel_count + pixel_count / 100 + 64) begin
      mismatches++;
      $error("input rate below one pixel a cycle");
    end
  endtask

  initial begin
    int case_count;
    int names;
    string name;
    rst_n = 1'b0;
    if (!$value$plusargs("build=%s", build)) begin
      $fatal(1, "missing +build=<dir>");
    end
    $readmemh({build, "/pixels.hex"}, pixels);
    $readmemh({build, "/records.hex"}, records);
    $readmemh({build, "/thumbs.hex"}, thumbs);
    $readmemh({build, "/cases.hex"}, table_words);
    names = $fopen({build, "/cases.txt"}, "r");
    if (names == 0) begin
      $fatal(1, "cannot open %s/cases.txt", build);
    end
    case_count = table_words[0];
    driving = 1'b0;
    in_valid = 1'b0;
    setup_case(0);
    send_limit = send_index;
    reset_units(4, -1);

    for (int index = 0; index < case_count; index++) begin
      void'($fgets(name, names));
      name = name.substr(0, name.len() - 2);
      if (index == 0 || $signed(field(index - 1, F_RESET_AT)) < 0) begin
        driving = 1'b0;
        setup_case(index);
        repeat (6) @(posedge clk);
      end
      run_case(index, name);
      if ($signed(field(index, F_RESET_AT)) >= 0) begin
        reset_units(5, index + 1);
      end
    end
    $fclose(names);

    if (pix_valid || thumb_valid) begin
      mismatches++;
      $error("output left over after the last case");
    end
    $display("unpack_scaler: %0d cases, %0d mismatches", case_count, mismatches);
    if (mismatches != 0) begin
      $fatal(1, "TEST FAILED: %0d mismatches", mismatches);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
