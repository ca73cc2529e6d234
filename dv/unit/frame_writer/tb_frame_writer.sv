// Frame writer testbench
`timescale 1ns / 1ps

module tb_frame_writer;

  `include "amv_axi.vh"

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam logic [31:0] SENTINEL = 32'hDEAD_BEEF;

  typedef struct {
    logic [39:0] addr;
    logic [31:0] stride;
    int width;
    int height;
  } frame_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic start;
  logic [39:0] addr;
  logic [31:0] stride;
  logic [11:0] panel_w;
  logic [11:0] panel_h;
  logic in_valid;
  logic in_ready;
  logic [31:0] in_data;
  logic in_sof;
  logic in_eol;
  logic done;
  logic error;

  logic aw_valid;
  logic [AMV_WR_CLIENTS-1:0] cl_awready;
  logic [39:0] aw_addr;
  logic [7:0] aw_len;
  logic w_valid;
  logic [AMV_WR_CLIENTS-1:0] cl_wready;
  logic [255:0] w_data;
  logic [31:0] w_strb;
  logic [AMV_WR_CLIENTS-1:0] cl_bvalid;
  logic [1:0] cl_bresp;
  logic illegal_valid;
  logic illegal_seen = 1'b0;

  int cycle;
  int mismatches;
  int done_count;
  bit done_error;
  int valid_percent = 100;
  logic [33:0] stimulus[$];
  int sent;
  bit driving;

  always #0.833 clk = ~clk;

  amv_frame_writer dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .fw_start   (start),
      .fw_addr    (addr),
      .fw_stride  (stride),
      .fw_panel_w (panel_w),
      .fw_panel_h (panel_h),
      .fw_in_valid(in_valid),
      .fw_in_ready(in_ready),
      .fw_in_data (in_data),
      .fw_in_sof  (in_sof),
      .fw_in_eol  (in_eol),
      .aw_valid   (aw_valid),
      .aw_ready   (cl_awready[AMV_WID_FRAME_WRITER]),
      .aw_addr    (aw_addr),
      .aw_len     (aw_len),
      .w_valid    (w_valid),
      .w_ready    (cl_wready[AMV_WID_FRAME_WRITER]),
      .w_data     (w_data),
      .w_strb     (w_strb),
      .b_valid    (cl_bvalid[AMV_WID_FRAME_WRITER]),
      .b_resp     (cl_bresp),
      .fw_done    (done),
      .fw_error   (error)
  );

  amv_unit_memory memory (
      .clk               (clk),
      .rst_n             (rst_n),
      .cl_arvalid        ('0),
      .cl_arready        (),
      .cl_araddr         ('0),
      .cl_arlen          ('0),
      .cl_rvalid         (),
      .cl_rdata          (),
      .cl_rresp          (),
      .cl_rlast          (),
      .rd_illegal_valid  (),
      .rd_illegal_client (),
      .rd_illegal_check  (),
      .cl_awvalid        ({{(AMV_WR_CLIENTS - 1) {1'b0}}, aw_valid}),
      .cl_awready        (cl_awready),
      .cl_awaddr         ({{(AMV_WR_CLIENTS - 1) {40'd0}}, aw_addr}),
      .cl_awlen          ({{(AMV_WR_CLIENTS - 1) {8'd0}}, aw_len}),
      .cl_wvalid         ({{(AMV_WR_CLIENTS - 1) {1'b0}}, w_valid}),
      .cl_wready         (cl_wready),
      .cl_wdata          ({{(AMV_WR_CLIENTS - 1) {256'd0}}, w_data}),
      .cl_wstrb          ({{(AMV_WR_CLIENTS - 1) {32'd0}}, w_strb}),
      .cl_bvalid         (cl_bvalid),
      .cl_bresp          (cl_bresp),
      .wr_illegal_valid  (illegal_valid),
      .wr_illegal_client (),
      .wr_illegal_check  ()
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d of %0d pixels sent after %0d cycles", sent, stimulus.size(), cycle);
    end
  end

  // Pixel source with random gaps, holding each pixel until taken
  always @(posedge clk) begin
    if (!rst_n || !driving) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        sent++;
      end
      if (!in_valid || in_ready) begin
        if (sent < stimulus.size() &&
            $urandom_range(1, 100) <= valid_percent) begin
          in_valid <= 1'b1;
          {in_eol, in_sof, in_data} <= stimulus[sent];
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && done) begin
      done_count++;
      done_error = error;
    end
  end

  function automatic frame_t make(input logic [39:0] a, input int s, input int w, input int h);
    frame_t f;
    f.addr = a;
    f.stride = s;
    f.width = w;
    f.height = h;
    return f;
  endfunction

  function automatic logic [39:0] row_addr(frame_t f, int y);
    return {f.addr[39:5], 5'd0} + y * {8'd0, f.stride[31:5], 5'd0};
  endfunction

  // Fill the frame and the gaps behind its rows with a sentinel, and queue random pixels
  task automatic prepare(input frame_t f, output logic [31:0] pixels[]);
    int gap = ({f.stride[31:5], 5'd0} - 4 * f.width) / 4;
    pixels = new[f.width * f.height];
    stimulus.delete();
    for (int y = 0; y < f.height; y++) begin
      for (int x = 0; x < f.width + gap && x < f.width + 16; x++) begin
        memory.dram.write32(row_addr(f, y) + 4 * x, SENTINEL);
      end
      for (int x = 0; x < f.width; x++) begin
        pixels[y*f.width+x] = {2'b00, 30'($urandom())};
        stimulus.push_back({x == f.width - 1, x == 0 && y == 0, pixels[y*f.width+x]});
      end
    end
    sent = 0;
  endtask

  task automatic start_frame(input frame_t f);
    addr <= f.addr;
    stride <= f.stride;
    panel_w <= 12'(f.width);
    panel_h <= 12'(f.height);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  task automatic check_frame(input string name, input frame_t f, input logic [31:0] pixels[],
                             input bit flag);
    int gap = ({f.stride[31:5], 5'd0} - 4 * f.width) / 4;
    int errors = 0;
    for (int y = 0; y < f.height; y++) begin
      for (int x = 0; x < f.width + gap && x < f.width + 16; x++) begin
        logic [31:0] want = (x < f.width) ? pixels[y*f.width+x] : SENTINEL;
        logic [31:0] got = memory.dram.read32(row_addr(f, y) + 4 * x);
        if (got !== want) begin
          errors++;
          if (errors <= 5) begin
            $display("%s: pixel %0d of row %0d is %08h, expected %08h", name, x, y, got, want);
          end
        end
      end
    end
    if (done_error !== flag) begin
      errors++;
      $display("%s: error flag %0b, expected %0b", name, done_error, flag);
    end
    mismatches += errors;
    $display("%s: %0dx%0d at 0x%h, stride %0d, %0d errors", name, f.width, f.height, f.addr,
             f.stride, errors);
  endtask

  task automatic run_frame(input string name, input frame_t f, input bit flag = 1'b0);
    logic [31:0] pixels[];
    int base = done_count;
    prepare(f, pixels);
    driving = 1'b1;
    start_frame(f);
    while (done_count == base) @(posedge clk);
    driving = 1'b0;
    if (memory.dram.outstanding_writes() != 0) begin
      mismatches++;
      $display("%s: done with %0d writes outstanding", name, memory.dram.outstanding_writes());
    end
    check_frame(name, f, pixels, flag);
  endtask

  task automatic reset_block(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      if (aw_valid !== 1'b0 || w_valid !== 1'b0 || in_ready !== 1'b0) begin
        mismatches++;
        $display("request or ready high during reset");
      end
    end
    rst_n <= 1'b1;
  endtask

  // Note every illegal request that the arbiter reports
  always @(posedge clk) begin
    if (illegal_valid === 1'b1) illegal_seen <= 1'b1;
  end

  initial begin
    string build_dir;
    frame_t f;
    logic [31:0] pixels[];
    if (!$value$plusargs("build=%s", build_dir)) begin
      $fatal(1, "missing +build=<dir>");
    end
    start = 1'b0;
    driving = 1'b0;
    $display("frame_writer: build folder %s", build_dir);
    reset_block(3);

    // Test panel, source always valid
    run_frame("panel 640x360", make(40'h01_0000_0000, 2560, 640, 360));

    // Odd widths, page crossings and unaligned address bits, with gaps
    valid_percent = 70;
    run_frame("odd width", make(40'h02_0000_0fa0, 4 * 101 + 100, 101, 13));
    run_frame("page crossing", make(40'h03_0000_0013, 4096 + 96, 333, 7));
    run_frame("narrow", make(40'h04_0000_0000, 64, 3, 20));
    memory.dram.w_ready_percent = 20;
    memory.dram.aw_ready_percent = 30;
    run_frame("slow memory", make(40'h05_0000_0060, 1024, 250, 9));
    memory.dram.w_ready_percent = 70;
    memory.dram.aw_ready_percent = 70;

    // An error response is reported with the done pulse, and the next frame is clean
    memory.dram.arm_error_id(AMV_WID_FRAME_WRITER, AMV_AXI_RESP_SLVERR, 1'b0, 1'b1, 1);
    prepare(make(40'h06_0000_0000, 512, 100, 6), pixels);
    driving = 1'b1;
    start_frame(make(40'h06_0000_0000, 512, 100, 6));
    while (done_count < 6) @(posedge clk);
    driving = 1'b0;
    if (done_error !== 1'b1) begin
      mismatches++;
      $display("error response not reported");
    end
    $display("error response: reported %0b", done_error);
    memory.dram.clear_errors();
    run_frame("after error", make(40'h07_0000_0000, 512, 100, 6));

    // Reset in mid-frame, then a start in the first cycle after it
    f = make(40'h08_0000_0000, 2048, 400, 30);
    prepare(f, pixels);
    driving = 1'b1;
    start_frame(f);
    while (sent < 5000) @(posedge clk);
    $display("reset after %0d pixels", sent);
    driving = 1'b0;
    reset_block(4);
    run_frame("after reset", f);

    // Start while busy is ignored
    f = make(40'h09_0000_0000, 1024, 64, 4);
    prepare(f, pixels);
    driving = 1'b1;
    start_frame(f);
    start_frame(make(40'h0a_0000_0000, 1024, 8, 1));
    while (done_count < 9) @(posedge clk);
    repeat (100) @(posedge clk);
    driving = 1'b0;
    check_frame("busy start", f, pixels, 1'b0);
    if (done_count != 9) begin
      mismatches++;
      $display("a start while busy started a frame");
    end

    if (illegal_seen) begin
      mismatches++;
      $display("the arbiter reported an illegal burst");
    end
    memory.dram.check_idle();
    memory.dram.report();
    mismatches += memory.dram.error_count;
    $display("frame_writer: %0d frames, %0d mismatches", done_count, mismatches);
    if (mismatches != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
