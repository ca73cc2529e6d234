// APB4 master model

`timescale 1ns / 1ps

module amv_apb_master #(
    parameter int ADDR_W = 16,
    parameter int DATA_W = 32
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [    ADDR_W-1:0] paddr,
    output logic [    DATA_W-1:0] pwdata,
    output logic [  DATA_W/8-1:0] pstrb,
    output logic [           2:0] pprot,
    input  logic [    DATA_W-1:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr
);

  localparam int STRB_W = DATA_W / 8;
  localparam realtime DRIVE_DELAY = 0.1;

  // Settings and results
  int error_count = 0;
  int access_count = 0;
  int expected_wait_states = 1;
  bit check_wait_states = 1'b1;
  int timeout_cycles = 10000;
  bit verbose = 1'b0;
  int last_wait_states = 0;
  bit last_saw_reset = 1'b0;

  // Callers in parallel threads take turns on the bus
  semaphore bus = new(1);

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = 3'b000;
  end

  // One transfer, whose setup phase takes the cycle that begins at the next rising edge.
  // Outputs change a little after the edge, with blocking assignments, because two
  // nonblocking updates of one signal in one time step were applied out of order.
  task automatic transfer(input logic write, input logic [ADDR_W-1:0] addr,
                          input logic [DATA_W-1:0] wdata, input logic [STRB_W-1:0] strb,
                          output logic [DATA_W-1:0] rdata, output logic slverr);
    int waits;
    bit saw_reset;
    bus.get(1);

    // Setup phase
    @(posedge clk);
    #(DRIVE_DELAY);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : '0;
    pstrb = write ? strb : '0;
    saw_reset = !rst_n;
    @(posedge clk);
    saw_reset |= !rst_n;

    // Access phase
    #(DRIVE_DELAY);
    penable = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      saw_reset |= !rst_n;
      if (pready === 1'b1) break;
      if (pready !== 1'b0) begin
        $error("apb: pready is %b at 0x%h", pready, addr);
        error_count++;
      end
      waits++;
      if (waits > timeout_cycles) begin
        $fatal(1, "apb: no pready after %0d cycles at 0x%h", waits, addr);
      end
    end
    rdata = prdata;
    slverr = pslverr;
    #(DRIVE_DELAY);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pstrb = '0;
    access_count++;
    last_wait_states = waits;
    last_saw_reset = saw_reset;
    bus.put(1);

    // Check wait states
    if (check_wait_states && !saw_reset && waits != expected_wait_states) begin
      $error("apb: %s 0x%h took %0d wait states, expected %0d", write ? "write" : "read", addr,
             waits, expected_wait_states);
      error_count++;
    end
    if (slverr !== 1'b0 && slverr !== 1'b1) begin
      $error("apb: pslverr is %b at 0x%h", slverr, addr);
      error_count++;
    end
    if (verbose) begin
      $display("%t apb: %s 0x%h data 0x%h strb %b slverr %b", $time, write ? "write" : "read ",
               addr, write ? wdata : rdata, strb, slverr);
    end
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                       input logic [STRB_W-1:0] strb, output logic slverr);
    logic [DATA_W-1:0] unused;
    transfer(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                      output logic slverr);
    transfer(1'b0, addr, '0, '0, data, slverr);
  endtask

  // Write and check the error response
  task automatic write_expect(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                              input logic [STRB_W-1:0] strb, input logic expect_slverr);
    logic slverr;
    write(addr, data, strb, slverr);
    if (slverr !== expect_slverr) begin
      $error("apb: write 0x%h data 0x%h strb %b gave pslverr %b, expected %b", addr, data, strb,
             slverr, expect_slverr);
      error_count++;
    end
  endtask

  // Read and check the masked data and the error response. An error read must return zero.
  task automatic read_expect(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] expect_data,
                             input logic [DATA_W-1:0] mask, input logic expect_slverr);
    logic [DATA_W-1:0] data;
    logic slverr;
    read(addr, data, slverr);
    if (slverr !== expect_slverr) begin
      $error("apb: read 0x%h gave pslverr %b, expected %b", addr, slverr, expect_slverr);
      error_count++;
    end
    if (expect_slverr) begin
      if (data !== '0) begin
        $error("apb: error read 0x%h returned 0x%h, expected zero", addr, data);
        error_count++;
      end
    end else if ((data & mask) !== (expect_data & mask)) begin
      $error("apb: read 0x%h returned 0x%h, expected 0x%h under mask 0x%h", addr, data,
             expect_data, mask);
      error_count++;
    end
  endtask

  // Read until the masked data matches, or fail after a number of reads
  task automatic poll(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] expect_data,
                      input logic [DATA_W-1:0] mask, input int max_reads, output bit matched);
    logic [DATA_W-1:0] data;
    logic slverr;
    matched = 1'b0;
    for (int i = 0; i < max_reads; i++) begin
      read(addr, data, slverr);
      if (!slverr && (data & mask) === (expect_data & mask)) begin
        matched = 1'b1;
        break;
      end
    end
  endtask

endmodule
