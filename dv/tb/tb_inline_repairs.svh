// Inline frame end, late drop and limit tests

  localparam longint REPAIR_OUTPUT_CYCLES = 200_000;
  localparam longint REPAIR_CLEAR_CYCLES = 5_000;
  localparam longint REPAIR_SUMS_CYCLES = 2_000;

  // The window clears every bank address after a reset, 48 x 360 cycles at the full panel width,
  // and the render of a frame waits for it
  localparam longint WINDOW_CLEAR_CYCLES = 20_000;

  realtime repair_line_time[$];
  bit repair_stop = 1'b0;

  // Record when each line of the current input frame is taken
  always @(posedge clk) begin
    if (vin_tvalid === 1'b1 && vin_tready === 1'b1) begin
      if (vin_tuser === 1'b1) repair_line_time.delete();
      if (vin_tlast === 1'b1) repair_line_time.push_back($realtime);
    end
  end

  function automatic int repair_wait_rows(input int index);
    string key = $sformatf("wait_rows_%0d", index);
    return meta_values.exists(key) ? int'(meta_values[key]) : 0;
  endfunction

  // Send lines 0 to lines - 1 of input frame index. Lines before the burst line keep the line
  // period, or leave line_gap idle cycles after each line when it is set, and the burst lines
  // follow each other at one pixel a cycle.
  task automatic repair_send(input int index, input int lines);
    int width = 2 * frame_width(index);
    int burst = int'(meta("burst"));
    int gap = int'(meta("line_gap"));
    longint period = meta("line_period");
    longint line_start;
    read_words($sformatf("in_%0d.hex", index), input_pixels);
    if (input_pixels.size() < lines * width) begin
      fail($sformatf("input frame %0d holds %0d pixels, %0d needed", index, input_pixels.size(),
                     lines * width));
      return;
    end
    source.max_gap = 3;
    @(posedge clk);
    #(EDGE_OFFSET);
    for (int line = 0; line < lines && !repair_stop; line++) begin
      bit fast = burst >= 0 && line >= burst;
      line_start = cycle;
      source.valid_percent = fast ? 100 : int'(meta("valid_percent"));
      for (int x = 0; x < width; x++) begin
        source.send_pixel(input_pixels[line*width+x], line == 0 && x == 0, x == width - 1);
        if (!fast && meta("pixel_cycles") > 1) source.idle(int'(meta("pixel_cycles")) - 1);
      end
      if (line % 8 == 0) $display("video: input frame %0d line %0d sent at cycle %0d", index, line, cycle);
      if (fast) continue;
      source.idle(0);
      if (gap > 0) begin
        source.idle(gap);
      end else begin
        wait_until(line_start + period);
        #(EDGE_OFFSET);
      end
    end
    source.idle(0);
    $display("video: input frame %0d, %0d lines sent by cycle %0d", index, lines, cycle);
  endtask

  // Wait until every line of input frame i of the plan has been taken, then for the render to end
  task automatic repair_wait_render(input int sof_base, input int i);
    longint start = cycle;
    while (!(vin_sof_cycle.size() == sof_base + i + 1 && vin_lines >= frame_height(plans[i].input_frame))
           && cycle - start < 2 * REPAIR_OUTPUT_CYCLES) begin
      @(posedge clk);
    end
    repeat (REPAIR_CLEAR_CYCLES) @(posedge clk);
  endtask

  // Send the planned frames. A frame ended early stops after its cut line, and the next start of
  // frame follows gap_cycles after its wait_rows output rows have left.
  task automatic repair_send_frames();
    foreach (plans[i]) begin
      int index = plans[i].input_frame;
      int rows = repair_wait_rows(index);
      longint start;
      if (repair_stop) return;
      if (plans[i].cut_line < 0) begin
        repair_send(index, frame_height(index));
        continue;
      end
      repair_send(index, plans[i].cut_line);
      start = cycle;
      while (!(out_rows.exists(i) && out_rows[i] >= rows) && cycle - start < REPAIR_OUTPUT_CYCLES
             && !repair_stop) begin
        @(posedge clk);
      end
      if (!(out_rows.exists(i) && out_rows[i] >= rows)) begin
        fail($sformatf("input frame %0d: %0d output rows left within %0d cycles of its last line, %0d expected",
                       index, out_rows.exists(i) ? out_rows[i] : 0, REPAIR_OUTPUT_CYCLES, rows));
        repair_stop = 1'b1;
        return;
      end
      $display("video: output frame %0d has %0d rows at cycle %0d, next start of frame in %0d cycles",
               i, out_rows[i], cycle, meta("gap_cycles"));
      repeat (int'(meta("gap_cycles"))) @(posedge clk);
    end
  endtask

  // Check each output frame once its weight sums are loaded. The next frame renders only once
  // the render of a frame ended early is done, so that frame's sums hold from the first row of
  // the next output frame until the next render ends. A whole frame's render ends a little after
  // its last input line.
  task automatic repair_check_frames(input int sof_base);
    sums_t previous;
    sums_t current;
    bit closed;
    longint start;
    read_sums(previous);
    foreach (plans[i]) begin
      if (plans[i].cut_line >= 0) begin
        start = cycle;
        while (out_frames <= i + 1 && cycle - start < 2 * REPAIR_OUTPUT_CYCLES && !repair_stop) begin
          @(posedge clk);
        end
        if (out_frames <= i + 1) begin
          fail($sformatf("no output frame within %0d cycles after output frame %0d ended early",
                         2 * REPAIR_OUTPUT_CYCLES, i));
          check_frame(i, plans[i], 1'b1);
          repair_stop = 1'b1;
          return;
        end
        check_frame(i, plans[i], 1'b1);
        if (out_rows[i] != plans[i].rows_max) begin
          fail($sformatf("output frame %0d ended early with %0d rows, %0d had left before the early end",
                         i, out_rows[i], plans[i].rows_max));
        end
      end else begin
        start = cycle;
        while (vin_sof_cycle.size() <= sof_base + i && cycle - start < 2 * REPAIR_OUTPUT_CYCLES) begin
          @(posedge clk);
        end
        wait_output(i, REPAIR_OUTPUT_CYCLES, closed);
        if (!closed) begin
          repair_stop = 1'b1;
          return;
        end
        repair_wait_render(sof_base, i);
        check_frame(i, plans[i], 1'b0);
      end
      check_sums(i, plans[i], previous, current, 1'b0);
      if (current.retired != meta($sformatf("retired_%0d", plans[i].input_frame))) begin
        fail($sformatf("frame %0d: retired weight %0d, model %0d for its %0d rows", i, current.retired,
                       meta($sformatf("retired_%0d", plans[i].input_frame)), plans[i].rows_max));
      end
      previous = current;
    end
  endtask

  // Early starts of frame after some or all rows of the ended frame have left, then a whole frame
  task automatic test_early_end_rows();
    int sof_base;
    video_setup();
    sof_base = vin_sof_cycle.size();
    set_timeout(cycle + 3 * frame_cycles() + plans.size() * 2 * REPAIR_OUTPUT_CYCLES);
    fork
      repair_send_frames();
      repair_check_frames(sof_base);
    join
    check_counters(plans.size(), plans.size() - 1);
  endtask

  // Subpixels of the rows from compare_rows down against the range of the codes that reach them
  task automatic check_code_ranges(input int frame, input string name);
    logic [31:0] ranges[$];
    int width = 3 * int'(meta("panel_w"));
    int first = int'(meta("compare_rows")) * width;
    int outside = 0;
    int dropped = 0;
    read_words({"range_", name, ".hex"}, ranges);
    if (ranges.size() != width * meta("panel_h") || out_pixels[frame].size() * 3 != ranges.size()) begin
      fail($sformatf("range_%s.hex holds %0d subpixels, the frame %0d", name, ranges.size(),
                     out_pixels[frame].size() * 3));
      return;
    end
    for (int index = first; index < ranges.size(); index++) begin
      int code = int'(out_pixels[frame][index/3][10*(2-index%3)+:10]);
      int low = int'(ranges[index][19:10]);
      int high = int'(ranges[index][9:0]);
      if (ranges[index] == 0) continue;
      if (code == int'(meta("zero_code"))) dropped++;
      else if (code < low - 1 || code > high + 1) begin
        if (outside < 8) begin
          $display("video: output frame %0d row %0d subpixel %0d is %0d, contributions %0d to %0d",
                   frame, index / width, index % width, code, low, high);
        end
        outside++;
      end
    end
    $display("video: output frame %0d: %0d subpixels from row %0d on outside their contributions' codes, %0d at the zero code",
             frame, outside, meta("compare_rows"), dropped);
    if (outside != 0) fail($sformatf("%0d subpixels of output frame %0d outside the codes that reach them", outside, frame));
  endtask

  // One whole frame at one pixel a cycle into an always-ready sink, with a margin below the splat
  // reach. Which contributions come too late depends on the render's progress, so the rows that
  // can take late ones are checked against the codes that reach each subpixel.
  task automatic test_late_below_panel();
    sums_t previous;
    sums_t current;
    bit closed;
    int sof_base;
    longint emitted;
    longint start;
    video_setup();
    sof_base = vin_sof_cycle.size();
    set_timeout(cycle + 3 * frame_cycles());
    read_sums(previous);
    fork
      repair_send(plans[0].input_frame, frame_height(plans[0].input_frame));
      wait_output(0, REPAIR_OUTPUT_CYCLES, closed);
    join
    if (!closed) return;
    repair_wait_render(sof_base, 0);

    // Wait for the sums of the frame
    start = cycle;
    do begin
      read_sum(AMV_REG_SUM_EMITTED_LO, emitted);
      if (emitted == previous.emitted) repeat (REPAIR_SUMS_CYCLES) @(posedge clk);
    end while (emitted == previous.emitted && cycle - start < REPAIR_OUTPUT_CYCLES);
    compare_rows_limit = int'(meta("compare_rows"));
    $display("late_below_panel: rows 0 to %0d compared with the model", compare_rows_limit - 1);
    check_frame(0, plans[0], 1'b0);
    check_code_ranges(0, plans[0].name);
    read_sums(current);
    $display("late_below_panel: weight emitted %0d, retired %0d, late %0d, early %0d, discarded %0d; CNT_LATE %0d, CNT_EARLY %0d",
             current.emitted, current.retired, current.late, current.early, current.discarded,
             current.count_late - previous.count_late, current.count_early - previous.count_early);
    if (current.emitted != plans[0].emitted) begin
      fail($sformatf("emitted weight %0d, model %0d", current.emitted, plans[0].emitted));
    end
    if (current.emitted != current.retired + current.late + current.early + current.discarded) begin
      fail("weight sums do not add up");
    end
    if (current.discarded != 0) fail("weight discarded in a complete frame");
    if (current.late == 0 || current.count_late == previous.count_late) begin
      fail("no contribution dropped as late, so the stimulus does not reach the case");
    end
    check_counters(1, 0);
  endtask

  // Refused register sets, each sent in a frame at one pixel a cycle and refused with the
  // model's code, then one frame of the accepted set against the model. With check_timing the
  // frame must make no row wait, drop nothing and start its output within a line period of
  // line OUT_DELAY[5:0].
  task automatic test_refused_then_frame(input bit check_timing);
    int fd;
    string line;
    int number;
    logic [15:0] addr;
    logic [31:0] value;
    int code;
    bit taken;
    bit closed;
    int sof_base;
    int delay;
    sums_t previous;
    sums_t current;
    real period;
    real late;
    video_setup();
    set_timeout(cycle + 8 * frame_cycles());
    fd = open_file("refused.txt");
    if (fd != 0) begin
      while (next_line(fd, line)) begin
        if ($sscanf(line, "%d %h %h %d", number, addr, value, code) != 4) continue;
        pacing = PACE_FULL;
        config_error_frame(0, $sformatf("refused set %0d (0x%h at 0x%h)", number, value, addr), addr,
                           value, code, taken);
        if (!taken || errors + apb.error_count != 0) begin
          $fclose(fd);
          return;
        end
        reg_write(AMV_REG_COMMIT, PENDING);
        reg_write(AMV_REG_IRQ_STATUS, 32'h3FF);
        poll_status(IDLE, 2 * frame_cycles(), $sformatf("STATUS.IDLE after refused set %0d", number));
      end
      $fclose(fd);
    end

    $display("video: input frame 0 with the accepted set, rendered against the model");
    wait_until(release_cycle + WINDOW_CLEAR_CYCLES);
    pacing = PACE_LINES;
    sof_base = vin_sof_cycle.size();
    read_sums(previous);
    fork
      repair_send(plans[0].input_frame, frame_height(plans[0].input_frame));
      wait_output(0, REPAIR_OUTPUT_CYCLES, closed);
    join
    if (!closed) return;
    repair_wait_render(sof_base, 0);
    check_frame(0, plans[0], 1'b0);
    check_sums(0, plans[0], previous, current, check_timing);
    if (!check_timing) return;

    // Output start of frame against the arrival of line OUT_DELAY[5:0]
    delay = int'(meta("delay"));
    if (repair_line_time.size() < frame_height(plans[0].input_frame) || vout_sof_time.size() == 0) begin
      fail("no line times or no output start of frame to measure");
      return;
    end
    period = (repair_line_time[repair_line_time.size()-1] - repair_line_time[0])
        / real'(repair_line_time.size() - 1);
    late = vout_sof_time[0] - repair_line_time[delay-1];
    $display("video: output start of frame %.2f line periods after line %0d arrived (%0d lines received), line period %.0f ns",
             late / period, delay, vin_lines_at_vout_sof[0], period);
    if (late > period) fail($sformatf("output start of frame %.2f line periods after line %0d", late / period, delay));
  endtask
