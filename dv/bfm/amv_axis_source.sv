// AXI4-Stream video source

`timescale 1ns / 1ps

module amv_axis_source #(
    parameter int DATA_W = 32,
    parameter string NAME = "source"
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [DATA_W-1:0] tdata,
    output logic              tuser,
    output logic              tlast,
    output logic              tvalid,
    input  logic              tready
);

  localparam realtime DRIVE_DELAY = 0.1;

  // Settings
  int valid_percent = 80;
  int max_gap = 4;
  bit verbose = 1'b0;

  // Results
  int frames_sent = 0;
  int pixels_sent = 0;

  // Length errors for the next frame only
  int line_delta[int];
  int frame_line_delta = 0;

  logic [DATA_W-1:0] pixels[$];

  initial begin
    tdata = '0;
    tuser = 1'b0;
    tlast = 1'b0;
    tvalid = 1'b0;
  end

  // Make one line of the next frame longer (delta > 0) or shorter (delta < 0)
  function automatic void inject_line_length(input int line, input int delta);
    line_delta[line] = delta;
  endfunction

  // Give the next frame more lines (late start of frame) or fewer (early start of frame)
  function automatic void inject_frame_lines(input int delta);
    frame_line_delta = delta;
  endfunction

  // Every task runs a little behind a rising edge and drives with blocking assignments,
  // because two nonblocking updates of one signal in one time step were applied out of order
  task automatic align();
    @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  task automatic idle(input int cycles);
    tvalid = 1'b0;
    tuser = 1'b0;
    tlast = 1'b0;
    repeat (cycles) align();
  endtask

  // Present one transfer and hold it until taken; tvalid stays high for the next one
  task automatic send_pixel(input logic [DATA_W-1:0] data, input logic user, input logic last);
    if (valid_percent < 100 && $urandom_range(99, 0) >= valid_percent) begin
      idle($urandom_range(max_gap, 1));
    end
    forever begin
      if (rst_n !== 1'b1) begin
        idle(1);
        continue;
      end
      tvalid = 1'b1;
      tdata = data;
      tuser = user;
      tlast = last;
      @(posedge clk);
      if (rst_n === 1'b1 && tready === 1'b1) begin
        #(DRIVE_DELAY);
        break;
      end
      #(DRIVE_DELAY);
    end
    pixels_sent++;
  endtask

  // Send the pixels queue as one frame, applying any armed length errors. Lines past
  // the end of the queue repeat its last line.
  task automatic send_frame(input int width, input int height);
    int lines = height + frame_line_delta;
    if (verbose || frame_line_delta != 0 || line_delta.size() != 0) begin
      $display("%t %s: frame %0d, %0dx%0d, %0d lines sent, %0d lines with a length error", $time,
               NAME, frames_sent, width, height, lines, line_delta.size());
    end
    align();
    for (int line = 0; line < lines; line++) begin
      int length = width + (line_delta.exists(line) ? line_delta[line] : 0);
      int source_line = line < height ? line : height - 1;
      for (int x = 0; x < length; x++) begin
        int index = source_line * width + (x < width ? x : width - 1);
        logic [DATA_W-1:0] data = index < pixels.size() ? pixels[index] : '0;
        send_pixel(data, line == 0 && x == 0, x == length - 1);
      end
    end
    idle(0);
    line_delta.delete();
    frame_line_delta = 0;
    frames_sent++;
  endtask

  // Send a frame of 32-bit hex words, one a line, in raster order
  task automatic send_frame_file(input string path, input int width, input int height);
    int fd;
    logic [DATA_W-1:0] value;
    pixels.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "%s: cannot open %s", NAME, path);
    while ($fscanf(fd, "%h", value) == 1) pixels.push_back(value);
    $fclose(fd);
    if (pixels.size() != width * height) begin
      $error("%s: %s holds %0d pixels, expected %0d", NAME, path, pixels.size(), width * height);
    end
    send_frame(width, height);
  endtask

  // Send a frame whose pixels follow from their position and a seed
  task automatic send_pattern(input int width, input int height, input int seed);
    pixels.delete();
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        logic [9:0] red = 10'(x * 3 + seed);
        logic [9:0] green = 10'(y * 5 + seed * 7);
        logic [9:0] blue = 10'(x ^ y ^ seed);
        pixels.push_back(DATA_W'({2'b00, red, green, blue}));
      end
    end
    send_frame(width, height);
  endtask

endmodule
