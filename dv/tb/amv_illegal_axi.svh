// Illegal AXI request injection

// No unit can make an illegal request from the registers, so the testbench forces the address of
// one request at an arbiter's client port and releases it after the handshake. The including
// testbench provides clk, cycle, apb, fail(), EDGE_OFFSET, ALL, the AXI port nets and dut.u_core.

localparam logic [31:0] AXI_ILLEGAL = 32'h1 << AMV_IRQ_AXI_ILLEGAL_BIT;
localparam logic [2:0] CHECK_ALIGN = 3'b1 << AMV_AXI_CHECK_ALIGN_BIT;
localparam logic [2:0] CHECK_PAGE = 3'b1 << AMV_AXI_CHECK_PAGE_BIT;

typedef struct {
  int client;
  int skip;
  logic [2:0] checks;
  bit done;
  logic [39:0] address;
  logic [39:0] forced;
  logic [7:0] length;
  longint taken;
} injection_t;

injection_t read_injection;
injection_t write_injection;
int requests_by_client[2][16];
int error_beats[16];
int error_lasts[16];
int error_responses[16];
int forced_at_port = 0;

// Address of a burst of length + 1 beats that fails exactly the given checks. A page crossing
// needs two beats or more, because the page check counts whole beats.
function automatic logic [39:0] illegal_address(input logic [39:0] address,
                                                input logic [7:0] length, input logic [2:0] checks);
  logic [39:0] page_end = (address | 40'hFFF) + 40'd1;
  logic [39:0] forced = address;
  if (checks & CHECK_PAGE) forced = page_end - 40'(32 * int'(length));
  if (checks & CHECK_ALIGN) forced += 40'd16;

  // Leave the request alone when no address fails exactly these checks
  if (amv_axi_rules::burst_checks(64'(forced), length) != checks) begin
    fail($sformatf("no address for a burst of %0d beats at 0x%h fails exactly checks %b", length + 1,
                   address, checks));
    return address;
  end
  return forced;
endfunction

function automatic void arm_injection(input bit write, input int client, input int skip,
                                      input logic [2:0] checks);
  injection_t entry;
  entry.client = client;
  entry.skip = skip;
  entry.checks = checks;
  entry.done = 1'b0;
  entry.taken = -1;
  if (write) write_injection = entry;
  else read_injection = entry;
endfunction

initial begin
  arm_injection(1'b0, -1, 0, 3'b0);
  arm_injection(1'b1, -1, 0, 3'b0);
end

// Requests taken per client, local answers at the client ports, and forced requests at the port
always @(posedge clk) begin
  for (int c = 0; c < AMV_RD_CLIENTS; c++) begin
    if (dut.u_core.rd_arvalid[c] === 1'b1 && dut.u_core.rd_arready[c] === 1'b1) requests_by_client[0][c]++;
    if (dut.u_core.rd_rvalid[c] === 1'b1 && dut.u_core.rd_rresp === AMV_AXI_RESP_SLVERR) begin
      error_beats[c]++;
      if (dut.u_core.rd_rlast === 1'b1) error_lasts[c]++;
    end
  end
  for (int c = 0; c < AMV_WR_CLIENTS; c++) begin
    if (dut.u_core.wr_awvalid[c] === 1'b1 && dut.u_core.wr_awready[c] === 1'b1) requests_by_client[1][c]++;
    if (dut.u_core.wr_bvalid[c] === 1'b1 && dut.u_core.wr_bresp === AMV_AXI_RESP_SLVERR) error_responses[c]++;
  end
  if (axi_arvalid === 1'b1 && read_injection.done && axi_arid == read_injection.client
      && axi_araddr == read_injection.forced && axi_arlen == read_injection.length) begin
    forced_at_port++;
  end
  if (axi_awvalid === 1'b1 && write_injection.done && axi_awid == write_injection.client
      && axi_awaddr == write_injection.forced && axi_awlen == write_injection.length) begin
    forced_at_port++;
  end
end

// Force the armed client's next new request after its skip count. A request counts as new in
// the first cycle of its valid, before the arbiter has sampled it. The core's net is forced
// rather than the arbiter's input port, because Verilator refuses to force an input port.
for (genvar c = 0; c < AMV_RD_CLIENTS; c++) begin : g_read_force
  initial begin
    bit pending;
    bit fresh;
    pending = 1'b0;
    forever begin
      @(negedge clk);
      fresh = dut.u_core.rd_arvalid[c] === 1'b1 && !pending;
      pending = dut.u_core.rd_arvalid[c] === 1'b1 && dut.u_core.rd_arready[c] !== 1'b1;
      if (fresh && read_injection.client == c && !read_injection.done) begin
        if (read_injection.skip > 0) begin
          read_injection.skip--;
        end else begin
          read_injection.address = dut.u_core.rd_araddr[c*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W];
          read_injection.length = dut.u_core.rd_arlen[c*AMV_AXI_LEN_W+:AMV_AXI_LEN_W];
          read_injection.forced = illegal_address(read_injection.address, read_injection.length,
                                                  read_injection.checks);
          force dut.u_core.rd_araddr[c*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W] = read_injection.forced;
          #(EDGE_OFFSET / 4);
          while (!(dut.u_core.rd_arvalid[c] === 1'b1 && dut.u_core.rd_arready[c] === 1'b1)) @(negedge clk);
          @(posedge clk);
          read_injection.taken = cycle;
          @(negedge clk);
          release dut.u_core.rd_araddr[c*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W];
          read_injection.done = 1'b1;
          pending = 1'b0;
          $display("illegal_axi: read client %0d request at 0x%h, %0d beats, taken at 0x%h in cycle %0d",
                   c, read_injection.address, read_injection.length + 1, read_injection.forced,
                   read_injection.taken);
        end
      end
    end
  end
end

for (genvar c = 0; c < AMV_WR_CLIENTS; c++) begin : g_write_force
  initial begin
    bit pending;
    bit fresh;
    pending = 1'b0;
    forever begin
      @(negedge clk);
      fresh = dut.u_core.wr_awvalid[c] === 1'b1 && !pending;
      pending = dut.u_core.wr_awvalid[c] === 1'b1 && dut.u_core.wr_awready[c] !== 1'b1;
      if (fresh && write_injection.client == c && !write_injection.done) begin
        if (write_injection.skip > 0) begin
          write_injection.skip--;
        end else begin
          write_injection.address = dut.u_core.wr_awaddr[c*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W];
          write_injection.length = dut.u_core.wr_awlen[c*AMV_AXI_LEN_W+:AMV_AXI_LEN_W];
          write_injection.forced = illegal_address(write_injection.address,
                                                   write_injection.length, write_injection.checks);
          force dut.u_core.wr_awaddr[c*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W] = write_injection.forced;
          #(EDGE_OFFSET / 4);
          while (!(dut.u_core.wr_awvalid[c] === 1'b1 && dut.u_core.wr_awready[c] === 1'b1)) @(negedge clk);
          @(posedge clk);
          write_injection.taken = cycle;
          @(negedge clk);
          release dut.u_core.wr_awaddr[c*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W];
          write_injection.done = 1'b1;
          pending = 1'b0;
          $display("illegal_axi: write client %0d request at 0x%h, %0d beats, taken at 0x%h in cycle %0d",
                   c, write_injection.address, write_injection.length + 1, write_injection.forced,
                   write_injection.taken);
        end
      end
    end
  end
end

// Wait for the local answer: length + 1 SLVERR beats with one RLAST, or one SLVERR response
task automatic wait_illegal_answer(input bit write, input longint max_cycles);
  injection_t entry = write ? write_injection : read_injection;
  longint start = cycle;
  int client = entry.client;
  while (!(write ? write_injection.done && error_responses[client] != 0
                 : read_injection.done && error_lasts[client] != 0) && cycle - start < max_cycles) begin
    repeat (10) @(posedge clk);
  end
  entry = write ? write_injection : read_injection;
  if (!entry.done) begin
    fail($sformatf("%s client %0d made %0d requests in %0d cycles and none was forced",
                   write ? "write" : "read", client, requests_by_client[write][client], max_cycles));
    return;
  end

  // Give a wrong answer time to show more beats or responses
  repeat (200) @(posedge clk);
  if (write) begin
    $display("illegal_axi: write client %0d got %0d SLVERR responses", client, error_responses[client]);
    if (error_responses[client] != 1) begin
      fail($sformatf("write client %0d got %0d SLVERR responses, expected 1", client,
                     error_responses[client]));
    end
  end else begin
    $display("illegal_axi: read client %0d got %0d SLVERR beats, %0d with RLAST", client,
             error_beats[client], error_lasts[client]);
    if (error_beats[client] != int'(entry.length) + 1 || error_lasts[client] != 1) begin
      fail($sformatf("read client %0d got %0d SLVERR beats and %0d RLAST, expected %0d and 1",
                     client, error_beats[client], error_lasts[client], entry.length + 1));
    end
  end
  if (forced_at_port != 0) fail("a forced request reached the AXI port");
endtask

// ERROR_INFO holds the client, direction and failed checks of the injected request, and no AXI error
task automatic check_illegal_report(input bit write);
  injection_t entry = write ? write_injection : read_injection;
  logic [31:0] expected = {8'd0, entry.checks, write, 4'(entry.client), 16'd0};
  $display("illegal_axi: ERROR_INFO expected 0x%h", expected);
  apb.read_expect(AMV_REG_ERROR_INFO, expected, ALL, 1'b0);
endtask
