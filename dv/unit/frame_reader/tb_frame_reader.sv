// Frame reader testbench
`timescale 1ns / 1ps

module tb_frame_reader;

  `include "amv_axi.vh"

  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int ENGINES = 2;
  localparam int ANA = 0;
  localparam int TEX = 1;

  typedef struct {
    logic [39:0] addr;
    logic [31:0] stride;
    int width;
    int height;
    bit top_bottom;
  } frame_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Engine controls
  logic [ENGINES-1:0] start;
  logic [39:0] addr[ENGINES];
  logic [31:0] stride[ENGINES];
  logic [10:0] view_w[ENGINES];
  logic [10:0] view_h[ENGINES];
  logic [ENGINES-1:0] top_bottom;
  logic [ENGINES-1:0] done;
  logic [ENGINES-1:0] out_valid;
  logic [ENGINES-1:0] out_ready;
  logic [ENGINES-1:0] ready_draw;
  logic [ENGINES-1:0] ready_steer = '0;
  logic [ENGINES-1:0] ready_level = '0;
  logic [31:0] out_data[ENGINES];
  logic ana_sof;
  logic ana_eol;
  logic ana_truncated;
  logic tex_error;

  // Arbiter clients
  logic [AMV_RD_CLIENTS-1:0] cl_arvalid;
  logic [AMV_RD_CLIENTS-1:0] cl_arready;
  logic [AMV_RD_CLIENTS*40-1:0] cl_araddr;
  logic [AMV_RD_CLIENTS*8-1:0] cl_arlen;
  logic [AMV_RD_CLIENTS-1:0] cl_rvalid;
  logic [255:0] cl_rdata;
  logic [1:0] cl_rresp;
  logic cl_rlast;
  logic illegal_valid;
  logic illegal_seen = 1'b0;
  logic [39:0] ana_araddr;
  logic [39:0] tex_araddr;
  logic [7:0] ana_arlen;
  logic [7:0] tex_arlen;
  logic ana_arvalid;
  logic tex_arvalid;

  int cycle;
  int mismatches;
  int ready_percent[ENGINES];
  logic [33:0] expected[ENGINES][$];
  int received[ENGINES];
  int done_count[ENGINES];
  bit done_flag[ENGINES];
  bit done_flags[ENGINES][$];
  int error_beats[ENGINES];
  bit allow_zero_run;
  int zero_pixels;

  always #0.833 clk = ~clk;

  amv_frame_reader dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ana_start     (start[ANA]),
      .ana_addr      (addr[ANA]),
      .ana_stride    (stride[ANA]),
      .ana_view_w    (view_w[ANA]),
      .ana_view_h    (view_h[ANA]),
      .ana_top_bottom(top_bottom[ANA]),
      .ana_done      (done[ANA]),
      .ana_arvalid   (ana_arvalid),
      .ana_arready   (cl_arready[AMV_RID_ANALYSIS]),
      .ana_araddr    (ana_araddr),
      .ana_arlen     (ana_arlen),
      .ana_rvalid    (cl_rvalid[AMV_RID_ANALYSIS]),
      .tex_start     (start[TEX]),
      .tex_addr      (addr[TEX]),
      .tex_stride    (stride[TEX]),
      .tex_view_w    (view_w[TEX]),
      .tex_view_h    (view_h[TEX]),
      .tex_top_bottom(top_bottom[TEX]),
      .tex_done      (done[TEX]),
      .tex_arvalid   (tex_arvalid),
      .tex_arready   (cl_arready[AMV_RID_TEXTURE]),
      .tex_araddr    (tex_araddr),
      .tex_arlen     (tex_arlen),
      .tex_rvalid    (cl_rvalid[AMV_RID_TEXTURE]),
      .rd_rdata      (cl_rdata),
      .rd_rresp      (cl_rresp),
      .ana_valid     (out_valid[ANA]),
      .ana_ready     (out_ready[ANA]),
      .ana_data      (out_data[ANA]),
      .ana_sof       (ana_sof),
      .ana_eol       (ana_eol),
      .ana_truncated (ana_truncated),
      .tex_valid     (out_valid[TEX]),
      .tex_ready     (out_ready[TEX]),
      .tex_data      (out_data[TEX]),
      .tex_error     (tex_error)
  );

  // Place the two engines on their client numbers
  always_comb begin
    cl_arvalid = '0;
    cl_araddr  = '0;
    cl_arlen   = '0;
    cl_arvalid[AMV_RID_ANALYSIS] = ana_arvalid;
    cl_arvalid[AMV_RID_TEXTURE] = tex_arvalid;
    cl_araddr[AMV_RID_ANALYSIS*40+:40] = ana_araddr;
    cl_araddr[AMV_RID_TEXTURE*40+:40] = tex_araddr;
    cl_arlen[AMV_RID_ANALYSIS*8+:8] = ana_arlen;
    cl_arlen[AMV_RID_TEXTURE*8+:8] = tex_arlen;
  end

  amv_unit_memory memory (
      .clk               (clk),
      .rst_n             (rst_n),
      .cl_arvalid        (cl_arvalid),
      .cl_arready        (cl_arready),
      .cl_araddr         (cl_araddr),
      .cl_arlen          (cl_arlen),
      .cl_rvalid         (cl_rvalid),
      .cl_rdata          (cl_rdata),
      .cl_rresp          (cl_rresp),
      .cl_rlast          (cl_rlast),
      .rd_illegal_valid  (illegal_valid),
      .rd_illegal_client (),
      .rd_illegal_check  (),
      .cl_awvalid        ('0),
      .cl_awready        (),
      .cl_awaddr         ('0),
      .cl_awlen          ('0),
      .cl_wvalid         ('0),
      .cl_wready         (),
      .cl_wdata          ('0),
      .cl_wstrb          ('0),
      .cl_bvalid         (),
      .cl_bresp          (),
      .wr_illegal_valid  (),
      .wr_illegal_client (),
      .wr_illegal_check  ()
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: analysis %0d and texture %0d pixels after %0d cycles", received[ANA],
             received[TEX], cycle);
    end
  end

  // Ready from the random draw unless the testbench steers it
  assign out_ready = (ready_steer & ready_level) | (~ready_steer & ready_draw);

  // Sinks with random backpressure, checked in order
  for (genvar e = 0; e < ENGINES; e++) begin : g_sink
    always @(posedge clk) begin
      ready_draw[e] <= ($urandom_range(1, 100) <= ready_percent[e]);
      if (rst_n && done[e]) begin
        done_count[e]++;
        done_flag[e] = (e == ANA) ? ana_truncated : tex_error;
        done_flags[e].push_back(done_flag[e]);
      end
      if (rst_n && out_valid[e] && out_ready[e]) begin
        logic [33:0] got;
        got = {(e == ANA) ? {ana_sof, ana_eol} : 2'b00, out_data[e]};
        if (expected[e].size() == 0) begin
          mismatches++;
          $display("engine %0d: pixel beyond the frame: %09h", e, got);
        end else begin
          logic [33:0] want;
          want = expected[e].pop_front();
          if (e == TEX) want[33:32] = 2'b00;
          if (got !== want && !(allow_zero_run && got == {want[33:32], 32'd0})) begin
            mismatches++;
            if (mismatches <= 10) begin
              $display("engine %0d pixel %0d: got %09h, expected %09h", e, received[e], got, want);
            end
          end
          if (got !== want) zero_pixels++;
        end
        received[e]++;
      end

      // Count the failed beats that reach the engine
      if (rst_n && cl_rvalid[(e == ANA) ? AMV_RID_ANALYSIS : AMV_RID_TEXTURE] &&
          cl_rresp != AMV_AXI_RESP_OKAY) begin
        error_beats[e]++;
      end
    end
  end

  function automatic logic [39:0] pixel_addr(frame_t f, int line, int p);
    logic [39:0] base = {f.addr[39:5], 5'd0};
    logic [39:0] step = {8'd0, f.stride[31:5], 5'd0};
    if (!f.top_bottom) begin
      return base + line * step + 4 * p;
    end else if (p < f.width) begin
      return base + line * step + 4 * p;
    end
    return base + (f.height + line) * step + 4 * (p - f.width);
  endfunction

  // Fill a frame with random pixels and queue what the engine must deliver. Every line is written
  // before any is queued, because lines overlap when the stride is shorter than a line.
  task automatic load_frame(input int e, input frame_t f);
    for (int y = 0; y < f.height; y++) begin
      for (int p = 0; p < 2 * f.width; p++) begin
        memory.dram.write32(pixel_addr(f, y, p), $urandom());
      end
    end
    for (int y = 0; y < f.height; y++) begin
      for (int p = 0; p < 2 * f.width; p++) begin
        logic sof = (y == 0) && (p == 0);
        logic eol = (p == 2 * f.width - 1);
        expected[e].push_back({sof, eol, memory.dram.read32(pixel_addr(f, y, p))});
      end
    end
  endtask

  task automatic start_frame(input int e, input frame_t f);
    addr[e] <= f.addr;
    stride[e] <= f.stride;
    view_w[e] <= 11'(f.width);
    view_h[e] <= 11'(f.height);
    top_bottom[e] <= f.top_bottom;
    start[e] <= 1'b1;
    @(posedge clk);
    start[e] <= 1'b0;
  endtask

  task automatic wait_done(input int e, input int count);
    while (done_count[e] < count) @(posedge clk);
  endtask

  task automatic check_end(input string name, input int e, input bit flag);
    if (expected[e].size() != 0) begin
      mismatches++;
      $display("%s: %0d pixels missing", name, expected[e].size());
    end
    if (done_flag[e] !== flag) begin
      mismatches++;
      $display("%s: error flag %0b, expected %0b", name, done_flag[e], flag);
    end
  endtask

  // Run one frame on each engine at once
  task automatic run_pair(input string name, input frame_t fa, input frame_t ft);
    int base_a = done_count[ANA];
    int base_t = done_count[TEX];
    load_frame(ANA, fa);
    load_frame(TEX, ft);
    fork
      start_frame(ANA, fa);
      start_frame(TEX, ft);
    join
    fork
      wait_done(ANA, base_a + 1);
      wait_done(TEX, base_t + 1);
    join
    repeat (4) @(posedge clk);
    check_end({name, " analysis"}, ANA, 1'b0);
    check_end({name, " texture"}, TEX, 1'b0);
    $display("%s: %0d and %0d pixels, %0d mismatches so far", name, received[ANA], received[TEX],
             mismatches);
  endtask

  function automatic frame_t make(input logic [39:0] a, input int s, input int w, input int h,
                                  input bit tb);
    frame_t f;
    f.addr = a;
    f.stride = s;
    f.width = w;
    f.height = h;
    f.top_bottom = tb;
    return f;
  endfunction

  task automatic reset_block(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      if (ana_arvalid !== 1'b0 || tex_arvalid !== 1'b0 || out_valid !== 2'b00) begin
        mismatches++;
        $display("request or pixel valid during reset");
      end
    end
    rst_n <= 1'b1;
  endtask

  // Beats of the first burst of a frame, from the burst rule
  function automatic int first_burst_beats(input frame_t f);
    int pixels = f.top_bottom ? f.width : 2 * f.width;
    int beats = (pixels + 7) / 8;
    int room = 128 - int'(f.addr[11:5]);
    if (beats > 16) beats = 16;
    if (beats > room) beats = room;
    return beats;
  endfunction

  // Queue zero pixels for the first burst of a frame queued from pixel first on
  task automatic zero_first_burst(input int e, input int first, input frame_t f);
    int segment = f.top_bottom ? f.width : 2 * f.width;
    int pixels = 8 * first_burst_beats(f);
    if (pixels > segment) pixels = segment;
    for (int p = 0; p < pixels; p++) expected[e][first + p][31:0] = 32'd0;
  endtask

  // Start frame b on one engine as frame a ends, and check the flag of both done pulses. With hold
  // 0 the start comes at the edge that takes the last pixel of a, with ready high. Otherwise ready
  // is held low once that pixel has entered the output register, for hold edges and until the
  // failed beats of b have arrived, and the start comes at edge start_edge of the hold. The error
  // response goes on the first burst of a, or with error_on_b on the first burst of b.
  task automatic run_overlap(input string name, input int e, input frame_t fa, input frame_t fb,
                             input bit error_on_b, input logic [1:0] resp, input int hold,
                             input int start_edge);
    logic [3:0] id = (e == ANA) ? AMV_RID_ANALYSIS : AMV_RID_TEXTURE;
    int pixels_a = 2 * fa.width * fa.height;
    int last_a = received[e] + pixels_a - 1;
    int flags_before = done_flags[e].size();
    int beats_before = error_beats[e];
    int beats_want = first_burst_beats(error_on_b ? fb : fa);
    int edge_count = 0;
    if (expected[e].size() != 0) begin
      mismatches++;
      $display("%s: %0d pixels of an earlier frame still queued", name, expected[e].size());
      expected[e].delete();
    end
    load_frame(e, fa);
    load_frame(e, fb);
    zero_first_burst(e, error_on_b ? pixels_a : 0, error_on_b ? fb : fa);

    // Start a with ready high
    @(negedge clk);
    ready_level[e] = 1'b1;
    ready_steer[e] = 1'b1;
    if (!error_on_b) memory.dram.arm_error_id(id, resp, 1'b1, 1'b0, 1);
    start_frame(e, fa);
    @(negedge clk);
    while (received[e] < last_a) @(negedge clk);

    if (hold == 0) begin
      // Start b at the edge that takes the last pixel
      while (!out_valid[e]) @(negedge clk);
      start_frame(e, fb);
      @(negedge clk);
      if (received[e] != last_a + 1) begin
        mismatches++;
        $display("%s: the last pixel was not taken with the start", name);
      end
    end else begin
      // Hold the last pixel in the output register
      ready_level[e] = 1'b0;
      while (!out_valid[e]) @(negedge clk);
      while (edge_count < hold || (error_on_b && error_beats[e] == beats_before)) begin
        edge_count++;
        if (edge_count == start_edge) begin
          if (error_on_b) memory.dram.arm_error_id(id, resp, 1'b1, 1'b0, 1);
          start_frame(e, fb);
        end
        @(negedge clk);
        if (edge_count > 400) begin
          mismatches++;
          $display("%s: no failed beat of the next frame during the hold", name);
          break;
        end
      end
      if (!out_valid[e] || received[e] != last_a) begin
        mismatches++;
        $display("%s: the last pixel left the output register during the hold", name);
      end

      // Release the last pixel
      ready_level[e] = 1'b1;
      @(negedge clk);
      if (received[e] != last_a + 1) begin
        mismatches++;
        $display("%s: the last pixel was not taken after the hold", name);
      end
    end

    // Check the flag of each done pulse
    while (done_flags[e].size() < flags_before + 2) @(negedge clk);
    repeat (20) @(negedge clk);
    ready_steer[e] = 1'b0;
    if (expected[e].size() != 0) begin
      mismatches++;
      $display("%s: %0d pixels missing", name, expected[e].size());
    end
    if (error_beats[e] - beats_before != beats_want) begin
      mismatches++;
      $display("%s: %0d failed beats, expected %0d", name, error_beats[e] - beats_before, beats_want);
    end
    if (done_flags[e].size() != flags_before + 2) begin
      mismatches++;
      $display("%s: %0d done pulses, expected 2", name, done_flags[e].size() - flags_before);
    end else begin
      if (done_flags[e][flags_before] !== !error_on_b) begin
        mismatches++;
        $display("%s: first frame done with flag %0b, expected %0b", name,
                 done_flags[e][flags_before], !error_on_b);
      end
      if (done_flags[e][flags_before+1] !== error_on_b) begin
        mismatches++;
        $display("%s: second frame done with flag %0b, expected %0b", name,
                 done_flags[e][flags_before+1], error_on_b);
      end
    end
    $display("%s: flags %0b then %0b, %0d mismatches so far", name, done_flags[e][flags_before],
             done_flags[e][flags_before+1], mismatches);
  endtask

  // Note every illegal request that the arbiter reports
  always @(posedge clk) begin
    if (illegal_valid === 1'b1) illegal_seen <= 1'b1;
  end

  initial begin
    string build_dir;
    frame_t fa;
    frame_t ft;
    if (!$value$plusargs("build=%s", build_dir)) begin
      $fatal(1, "missing +build=<dir>");
    end
    start = '0;
    ready_percent[ANA] = 100;
    ready_percent[TEX] = 100;
    $display("frame_reader: build folder %s", build_dir);
    reset_block(3);

    // Side-by-side and top/bottom at the test size, sinks always ready
    fa = make(40'h01_0000_0000, 2560, 320, 180, 1'b0);
    ft = make(40'h02_0000_0040, 1344, 320, 180, 1'b1);
    run_pair("full size", fa, ft);

    // Half resolution, odd widths, unaligned base and stride bits, backpressure
    ready_percent[ANA] = 60;
    ready_percent[TEX] = 35;
    fa = make(40'h01_0000_0f80, 1280 + 17, 160, 24, 1'b0);
    ft = make(40'h02_0000_0fe0, 420 + 3, 101, 17, 1'b1);
    run_pair("half and odd", fa, ft);
    fa = make(40'h03_0000_0013, 4096 + 64, 67, 9, 1'b1);
    ft = make(40'h04_0000_0000, 4096 * 3, 250, 11, 1'b0);
    run_pair("page crossing", fa, ft);

    // Error responses on one burst of each engine
    allow_zero_run = 1'b1;
    zero_pixels = 0;
    memory.dram.arm_error_id(AMV_RID_ANALYSIS, AMV_AXI_RESP_SLVERR, 1'b1, 1'b0, 1);
    memory.dram.arm_error_id(AMV_RID_TEXTURE, AMV_AXI_RESP_DECERR, 1'b1, 1'b0, 1);
    fa = make(40'h05_0000_0000, 1024, 100, 12, 1'b0);
    ft = make(40'h06_0000_0000, 512, 100, 12, 1'b1);
    load_frame(ANA, fa);
    load_frame(TEX, ft);
    fork
      start_frame(ANA, fa);
      start_frame(TEX, ft);
    join
    fork
      wait_done(ANA, 4);
      wait_done(TEX, 4);
    join
    check_end("error analysis", ANA, 1'b1);
    check_end("error texture", TEX, 1'b1);
    if (zero_pixels == 0 || zero_pixels > 2 * 16 * 8) begin
      mismatches++;
      $display("error: %0d pixels of failed beats, expected 1 to 256", zero_pixels);
    end
    $display("error responses: %0d pixels delivered as zero", zero_pixels);
    allow_zero_run = 1'b0;
    memory.dram.clear_errors();

    // A later frame is clean again
    run_pair("after error", make(40'h07_0000_0000, 640, 80, 6, 1'b0),
             make(40'h08_0000_0000, 640, 80, 6, 1'b1));

    // Reset in mid-frame, then start both engines in the first cycle after it
    fa = make(40'h09_0000_0000, 1280, 160, 40, 1'b1);
    ft = make(40'h0a_0000_0000, 1280, 160, 40, 1'b0);
    load_frame(ANA, fa);
    load_frame(TEX, ft);
    begin
      automatic int base = received[ANA];
      fork
        start_frame(ANA, fa);
        start_frame(TEX, ft);
      join
      while (received[ANA] < base + 3000) @(posedge clk);
    end
    $display("reset after %0d analysis and %0d texture pixels", received[ANA], received[TEX]);
    reset_block(4);
    expected[ANA].delete();
    expected[TEX].delete();
    run_pair("after reset", fa, ft);

    // Start while busy is ignored
    fa = make(40'h0b_0000_0000, 1024, 64, 8, 1'b0);
    load_frame(ANA, fa);
    expected[TEX] = expected[ANA];
    fork
      start_frame(ANA, fa);
      start_frame(TEX, fa);
    join
    repeat (20) @(posedge clk);
    start_frame(ANA, make(40'h0c_0000_0000, 1024, 64, 8, 1'b1));
    fork
      wait_done(ANA, 7);
      wait_done(TEX, 7);
    join
    repeat (50) @(posedge clk);
    check_end("busy start", ANA, 1'b0);
    check_end("busy start", TEX, 1'b0);
    if (done_count[ANA] != 7) begin
      mismatches++;
      $display("a start while busy started a frame");
    end

    // Next frame started at the edge that takes the last pixel of a failed frame
    fa = make(40'h0e_0d34_a69a, 267, 65, 32, 1'b0);
    ft = make(40'h0f_0d34_a69a, 267, 65, 32, 1'b0);
    fork
      run_overlap("take edge analysis", ANA, fa, make(40'h10_0000_0000, 1024, 70, 32, 1'b0), 1'b0,
                  AMV_AXI_RESP_SLVERR, 0, 0);
      run_overlap("take edge texture", TEX, ft, make(40'h11_0000_0000, 1024, 70, 32, 1'b0), 1'b0,
                  AMV_AXI_RESP_DECERR, 0, 0);
    join

    // Next frame started while the last pixel of a failed frame waits
    fork
      run_overlap("held failed analysis", ANA, fa, make(40'h10_0000_0000, 1024, 70, 32, 1'b1),
                  1'b0, AMV_AXI_RESP_DECERR, 12, 5);
      run_overlap("held failed texture", TEX, ft, make(40'h11_0000_0000, 1024, 70, 32, 1'b1), 1'b0,
                  AMV_AXI_RESP_SLVERR, 12, 5);
    join

    // Next frame fails while the last pixel of a clean frame waits
    fork
      run_overlap("held clean analysis", ANA, fa, make(40'h01_2345_6780, 1024, 70, 32, 1'b0), 1'b1,
                  AMV_AXI_RESP_SLVERR, 12, 2);
      run_overlap("held clean texture", TEX, ft, make(40'h02_2345_6780, 1024, 70, 32, 1'b0), 1'b1,
                  AMV_AXI_RESP_SLVERR, 12, 2);
    join

    if (illegal_seen) begin
      mismatches++;
      $display("the arbiter reported an illegal burst");
    end
    memory.dram.check_idle();
    memory.dram.report();
    mismatches += memory.dram.error_count;
    $display("frame_reader: %0d analysis and %0d texture pixels, %0d mismatches", received[ANA],
             received[TEX], mismatches);
    if (mismatches != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
