// AXI4-Stream video sink

`timescale 1ns / 1ps

module amv_axis_sink #(
    parameter int DATA_W = 32,
    parameter string NAME = "sink"
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [DATA_W-1:0] tdata,
    input  logic              tuser,
    input  logic              tlast,
    input  logic              tvalid,
    output logic              tready
);

  typedef struct {
    logic [DATA_W-1:0] data;
    logic user;
    logic last;
    logic frame_end;
  } pixel_t;

  // Settings
  int ready_percent = 80;
  bit strict = 1'b1;
  int report_limit = 10;
  bit verbose = 1'b0;

  // Panel pacing: at most pace_pixels transfers in every pace_period cycles, off at zero
  int pace_period = 0;
  int pace_pixels = 0;
  int pace_cycle = 0;
  int pace_taken = 0;

  // Results
  int error_count = 0;
  int mismatches = 0;
  int pixels_received = 0;
  int frames_started = 0;
  int frames_checked = 0;
  int lines_in_frame = 0;
  int pixels_in_line = 0;

  pixel_t expected[$];
  int record_fd = 0;

  logic held = 1'b0;
  logic [DATA_W+1:0] payload_prev;

  function automatic void fail(input string text);
    $error("%s: %s", NAME, text);
    error_count++;
  endfunction

  // Queue an expected frame of 32-bit hex words, one a line, in raster order
  function automatic void expect_frame_file(input string path, input int width, input int height);
    int fd;
    int count = 0;
    logic [DATA_W-1:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while (count < width * height && $fscanf(fd, "%h", value) == 1) begin
      pixel_t pixel;
      pixel.data = value;
      pixel.user = (count == 0);
      pixel.last = (count % width == width - 1);
      pixel.frame_end = (count == width * height - 1);
      expected.push_back(pixel);
      count++;
    end
    $fclose(fd);
    if (count != width * height) begin
      fail($sformatf("%s holds %0d pixels, expected %0d", path, count, width * height));
    end
  endfunction

  // Record every transfer as "data user last", one a line
  function automatic void start_record(input string path);
    record_fd = $fopen(path, "w");
    if (record_fd == 0) fail($sformatf("cannot create %s", path));
  endfunction

  function automatic void stop_record();
    if (record_fd != 0) $fclose(record_fd);
    record_fd = 0;
  endfunction

  task automatic wait_frames(input int count, input int max_cycles);
    int cycles = 0;
    while (frames_checked < count) begin
      @(posedge clk);
      cycles++;
      if (cycles > max_cycles) begin
        fail($sformatf("%0d of %0d frames after %0d cycles", frames_checked, count, cycles));
        break;
      end
    end
  endtask

  function automatic void clear_expected();
    expected.delete();
  endfunction

  // Check that every expected pixel has arrived
  function automatic void check_done();
    if (expected.size() != 0) fail($sformatf("%0d expected pixels never arrived", expected.size()));
  endfunction

  // Monitor and ready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
      held = 1'b0;
    end else begin
      if (tvalid !== 1'b0 && tvalid !== 1'b1) fail("tvalid is unknown");
      if (held && (tvalid !== 1'b1 || {tdata, tuser, tlast} !== payload_prev)) begin
        fail("tvalid dropped or payload changed before tready");
      end
      held = tvalid === 1'b1 && !tready;
      payload_prev = {tdata, tuser, tlast};

      if (tvalid === 1'b1 && tready) begin
        pixels_received++;
        if (tuser) begin
          frames_started++;
          lines_in_frame = 0;
        end
        if (record_fd != 0) $fdisplay(record_fd, "%08h %0d %0d", tdata, tuser, tlast);

        // Compare with the expected stream
        if (expected.size() > 0) begin
          automatic pixel_t pixel = expected.pop_front();
          if ({tdata, tuser, tlast} !== {pixel.data, pixel.user, pixel.last}) begin
            if (mismatches < report_limit) begin
              $display("%t %s: frame %0d line %0d got 0x%h user %b last %b, expected 0x%h user %b last %b",
                       $time, NAME, frames_checked, lines_in_frame, tdata, tuser, tlast,
                       pixel.data, pixel.user, pixel.last);
            end
            mismatches++;
          end
          if (pixel.frame_end) frames_checked++;
        end else if (strict) begin
          fail($sformatf("unexpected pixel 0x%h user %b last %b", tdata, tuser, tlast));
        end

        // Count lines
        pixels_in_line++;
        if (tlast) begin
          if (verbose) $display("%t %s: line %0d of %0d pixels", $time, NAME, lines_in_frame, pixels_in_line);
          lines_in_frame++;
          pixels_in_line = 0;
        end
      end

      // Pace or randomize ready
      if (pace_period > 0) begin
        if (tvalid === 1'b1 && tready) pace_taken++;
        pace_cycle++;
        if (pace_cycle >= pace_period) begin
          pace_cycle = 0;
          pace_taken = 0;
        end
        tready <= pace_taken < pace_pixels;
      end else begin
        tready <= ready_percent >= 100 || $urandom_range(99, 0) < ready_percent;
      end
    end
  end

endmodule
