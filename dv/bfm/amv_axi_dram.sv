// AXI4 DRAM slave model

`timescale 1ns / 1ps

package amv_dram_pkg;

  // Content hooks of the DRAM model. A testbench whose data, strobes or responses follow from the
  // address extends this class and hands an object to the model's content handle.
  class amv_dram_content;

    // Data of a beat never written, by default the model's fill word
    virtual function logic [255:0] fill(input longint unsigned byte_addr,
                                        input logic [255:0] fill_word);
      return fill_word;
    endfunction

    // Response of one read beat where no error rule applies
    virtual function logic [1:0] read_response(input longint unsigned byte_addr);
      return 2'b00;
    endfunction

    // Response of a write burst where no error rule applies
    virtual function logic [1:0] write_response(input longint unsigned byte_addr, input int len,
                                                input int id);
      return 2'b00;
    endfunction

    // Each write beat once it is matched to its address, in the order of the data channel
    virtual function void write_beat(input longint unsigned byte_addr, input logic [255:0] data,
                                     input logic [31:0] strb, input int id, input int beat);
    endfunction

  endclass

endpackage

module amv_axi_dram #(
    parameter int ADDR_W = 40,
    parameter int DATA_W = 256,
    parameter int ID_W = 4,
    parameter int LEN_W = 8,
    parameter string NAME = "dram"
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // Write address
    input  logic [      ID_W-1:0] awid,
    input  logic [    ADDR_W-1:0] awaddr,
    input  logic [     LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic [           3:0] awcache,
    input  logic [           2:0] awprot,
    input  logic                  awvalid,
    output logic                  awready,
    // Write data
    input  logic [    DATA_W-1:0] wdata,
    input  logic [  DATA_W/8-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    // Write response
    output logic [      ID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,
    // Read address
    input  logic [      ID_W-1:0] arid,
    input  logic [    ADDR_W-1:0] araddr,
    input  logic [     LEN_W-1:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,
    input  logic                  arvalid,
    output logic                  arready,
    // Read data
    output logic [      ID_W-1:0] rid,
    output logic [    DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  localparam int STRB_W = DATA_W / 8;
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int IDS = 1 << ID_W;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;

  typedef struct {
    addr_t addr;
    logic [LEN_W-1:0] len;
    logic [ID_W-1:0] id;
    logic [1:0] resp;
    longint ready_cycle;
    int beat;
    int serial;
  } burst_t;

  typedef struct {
    int serial;
    addr_t word;
    data_t data;
    logic [STRB_W-1:0] strb;
    bit last;
  } beat_t;

  typedef struct {
    addr_t lo;
    addr_t hi;
    logic [ID_W-1:0] id;
    bit by_id;
    logic [1:0] resp;
    bit on_read;
    bit on_write;
    int remaining;
  } error_rule_t;

  // Settings, changed by the testbench at any time
  int aw_ready_percent = 70;
  int w_ready_percent = 70;
  int ar_ready_percent = 70;
  int r_valid_percent = 80;
  int read_latency_min = 4;
  int read_latency_max = 40;
  int write_latency_min = 2;
  int write_latency_max = 40;
  int b_valid_percent = 100;
  bit read_interleave = 1'b1;
  bit check_attributes = 1'b1;
  bit check_w_after_aw = 1'b0;
  bit w_ready_needs_address = 1'b0;
  bit unwritten_fails = 1'b0;
  data_t fill_word = '0;
  amv_dram_pkg::amv_dram_content content = null;
  bit verbose = 1'b0;

  // Results
  int error_count = 0;
  int ar_count = 0;
  int aw_count = 0;
  int r_beats = 0;
  int w_beats = 0;
  int b_count = 0;
  int error_responses = 0;
  int unwritten_reads = 0;
  longint cycle = 0;

  // Committed memory, one entry a beat-sized word. A write becomes visible here only
  // when its response is presented, so reads may pass any write still buffered.
  data_t mem[addr_t];

  burst_t aw_queue[$];
  beat_t w_queue[$];
  beat_t staged[$];
  burst_t b_queue[$];
  burst_t r_queue[$];
  error_rule_t rules[$];

  burst_t w_current;
  bit w_current_active = 1'b0;
  int w_current_beat = 0;
  int serial_next = 0;
  int r_serial = -1;

  // Previous-cycle channel state for stability checks
  logic aw_held = 1'b0;
  logic w_held = 1'b0;
  logic ar_held = 1'b0;
  logic [ID_W+ADDR_W+LEN_W+11:0] aw_payload_prev;
  logic [DATA_W+STRB_W:0] w_payload_prev;
  logic [ID_W+ADDR_W+LEN_W+11:0] ar_payload_prev;

  // Clear report_errors only to test the checks themselves: failures are then counted
  // and printed without failing the run.
  bit report_errors = 1'b1;

  function automatic void fail(input string text);
    if (report_errors) $error("%s: %s", NAME, text);
    else $display("%s: check fired: %s", NAME, text);
    error_count++;
  endfunction

  function automatic int pick_latency(input int low, input int high);
    if (high <= low) return low;
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // Data of one word, from the fill where it was never written
  function automatic data_t word_data(input addr_t word);
    if (mem.exists(word)) return mem[word];
    if (content != null) return content.fill(longint'(word) << BEAT_SHIFT, fill_word);
    return fill_word;
  endfunction

  // Memory access for the testbench
  function automatic data_t read_word(input addr_t byte_addr);
    return word_data(byte_addr >> BEAT_SHIFT);
  endfunction

  function automatic void write_word(input addr_t byte_addr, input data_t data);
    mem[byte_addr>>BEAT_SHIFT] = data;
  endfunction

  function automatic logic [31:0] read32(input addr_t byte_addr);
    data_t word = read_word(byte_addr);
    return word[{byte_addr[BEAT_SHIFT-1:2], 5'd0}+:32];
  endfunction

  function automatic void write32(input addr_t byte_addr, input logic [31:0] value);
    data_t word = read_word(byte_addr);
    word[{byte_addr[BEAT_SHIFT-1:2], 5'd0}+:32] = value;
    write_word(byte_addr, word);
  endfunction

  function automatic bit written(input addr_t byte_addr);
    return mem.exists(byte_addr >> BEAT_SHIFT);
  endfunction

  function automatic void clear_memory();
    mem.delete();
  endfunction

  // Load 32-bit hex words, one a line, from byte_addr upward; returns the word count
  function automatic int load_file32(input string path, input addr_t byte_addr);
    int fd;
    int count = 0;
    logic [31:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return 0;
    end
    while ($fscanf(fd, "%h", value) == 1) begin
      write32(byte_addr + 4 * count, value);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  // Load beat-sized hex words, one a line
  function automatic int load_file_words(input string path, input addr_t byte_addr);
    int fd;
    int count = 0;
    data_t value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return 0;
    end
    while ($fscanf(fd, "%h", value) == 1) begin
      write_word(byte_addr + BEAT_BYTES * count, value);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  // Load lines of a byte address and a beat-sized word, both in hex; returns the line count
  function automatic int load_file_pairs(input string path);
    int fd;
    int count = 0;
    addr_t byte_addr;
    data_t value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return 0;
    end
    while ($fscanf(fd, "%h %h", byte_addr, value) == 2) begin
      write_word(byte_addr, value);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  // Write count 32-bit words from byte_addr upward, one a line
  function automatic void dump_file32(input string path, input addr_t byte_addr,
                                      input int count);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot create %s", path));
      return;
    end
    for (int i = 0; i < count; i++) $fdisplay(fd, "%08h", read32(byte_addr + 4 * i));
    $fclose(fd);
  endfunction

  // Compare count 32-bit words against a file; returns the mismatch count
  function automatic int compare_file32(input string path, input addr_t byte_addr,
                                        input int count);
    int fd;
    int mismatches = 0;
    logic [31:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return 1;
    end
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", value) != 1) begin
        fail($sformatf("%s ends after %0d words", path, i));
        mismatches++;
        break;
      end
      if (read32(byte_addr + 4 * i) !== value) begin
        if (mismatches < 10) begin
          $display("%s: word %0d at 0x%h is 0x%h, expected 0x%h", NAME, i, byte_addr + 4 * i,
                   read32(byte_addr + 4 * i), value);
        end
        mismatches++;
      end
    end
    $fclose(fd);
    return mismatches;
  endfunction

  // Error injection. count 0 keeps the rule armed until cleared.
  function automatic void arm_error_range(input addr_t lo, input addr_t hi, input logic [1:0] resp,
                                          input bit on_read, input bit on_write,
                                          input int count);
    error_rule_t rule;
    rule.lo = lo;
    rule.hi = hi;
    rule.id = '0;
    rule.by_id = 1'b0;
    rule.resp = resp;
    rule.on_read = on_read;
    rule.on_write = on_write;
    rule.remaining = count;
    rules.push_back(rule);
  endfunction

  function automatic void arm_error_id(input logic [ID_W-1:0] id, input logic [1:0] resp,
                                       input bit on_read, input bit on_write, input int count);
    error_rule_t rule;
    rule.lo = '0;
    rule.hi = '0;
    rule.id = id;
    rule.by_id = 1'b1;
    rule.resp = resp;
    rule.on_read = on_read;
    rule.on_write = on_write;
    rule.remaining = count;
    rules.push_back(rule);
  endfunction

  function automatic void clear_errors();
    rules.delete();
  endfunction

  function automatic logic [1:0] response_for(input burst_t burst, input bit is_write);
    addr_t first = burst.addr;
    addr_t last = ((burst.addr >> BEAT_SHIFT) + burst.len) << BEAT_SHIFT;
    for (int i = 0; i < rules.size(); i++) begin
      bit hit;
      if (is_write ? !rules[i].on_write : !rules[i].on_read) continue;
      if (rules[i].by_id) hit = (burst.id == rules[i].id);
      else hit = (first < rules[i].hi) && (last + BEAT_BYTES > rules[i].lo);
      if (hit) begin
        logic [1:0] resp = rules[i].resp;
        if (rules[i].remaining > 0) begin
          rules[i].remaining--;
          if (rules[i].remaining == 0) rules.delete(i);
        end
        return resp;
      end
    end
    if (content != null && is_write) return content.write_response(longint'(burst.addr),
                                                                  int'(burst.len), int'(burst.id));
    return RESP_OKAY;
  endfunction

  // Status for the testbench
  function automatic int outstanding_reads();
    return r_queue.size();
  endfunction

  function automatic int outstanding_writes();
    return aw_queue.size() + b_queue.size() + (w_current_active ? 1 : 0);
  endfunction

  function automatic int outstanding();
    return outstanding_reads() + outstanding_writes();
  endfunction

  // Burst rules shared by both address channels
  function automatic void check_address(input string channel, input logic [ID_W-1:0] id,
                                        input addr_t addr, input logic [LEN_W-1:0] len,
                                        input logic [2:0] size, input logic [1:0] burst,
                                        input logic [3:0] cache, input logic [2:0] prot);
    longint start_offset = addr[11:0];
    longint end_offset = start_offset - addr[BEAT_SHIFT-1:0] + (len + 1) * BEAT_BYTES;
    if ($isunknown({id, addr, len, size, burst, cache, prot})) begin
      fail($sformatf("%s payload has unknown bits", channel));
    end
    if (len > 15) begin
      fail($sformatf("%s burst of %0d beats at 0x%h exceeds 16", channel, len + 1, addr));
    end
    if (end_offset > 4096) begin
      fail($sformatf("%s burst of %0d beats at 0x%h crosses a 4 KB boundary", channel, len + 1,
                     addr));
    end
    if (size != BEAT_SHIFT) begin
      fail($sformatf("%s size %0d at 0x%h, expected %0d", channel, size, addr, BEAT_SHIFT));
    end
    if (burst != 2'b01) begin
      fail($sformatf("%s burst type %0d at 0x%h is not INCR", channel, burst, addr));
    end
    if (check_attributes && (cache != 4'b0011 || prot != 3'b000)) begin
      fail($sformatf("%s cache %b prot %b at 0x%h", channel, cache, prot, addr));
    end
    if (check_attributes && addr[BEAT_SHIFT-1:0] != 0) begin
      fail($sformatf("%s address 0x%h is not aligned to a beat", channel, addr));
    end
  endfunction

  // Indices of bursts that may go next: the oldest of each ID, once its latency is over
  function automatic void eligible(ref burst_t queue[$], output int picks[$]);
    bit [IDS-1:0] seen = '0;
    picks.delete();
    for (int i = 0; i < queue.size(); i++) begin
      if (!seen[queue[i].id]) begin
        seen[queue[i].id] = 1'b1;
        if (queue[i].ready_cycle <= cycle) picks.push_back(i);
      end
    end
  endfunction

  function automatic int find_serial(ref burst_t queue[$], input int serial);
    for (int i = 0; i < queue.size(); i++) if (queue[i].serial == serial) return i;
    return -1;
  endfunction

  // Keep responses of one ID in order by never letting a later one become ready first
  function automatic longint ordered_ready(ref burst_t queue[$], input logic [ID_W-1:0] id,
                                           input longint ready);
    longint result = ready;
    for (int i = 0; i < queue.size(); i++) begin
      if (queue[i].id == id && queue[i].ready_cycle > result) result = queue[i].ready_cycle;
    end
    return result;
  endfunction

  function automatic void commit(input burst_t burst);
    for (int i = staged.size() - 1; i >= 0; i--) begin
      if (staged[i].serial == burst.serial) begin
        if (burst.resp == RESP_OKAY) begin
          data_t word = word_data(staged[i].word);
          for (int b = 0; b < STRB_W; b++) begin
            if (staged[i].strb[b]) word[8*b+:8] = staged[i].data[8*b+:8];
          end
          mem[staged[i].word] = word;
        end
        staged.delete(i);
      end
    end
  endfunction

  // Match queued data beats to accepted write addresses, in address order
  function automatic void take_write_data();
    while (w_queue.size() > 0 && (w_current_active || aw_queue.size() > 0)) begin
      beat_t beat;
      bit last_expected;
      if (!w_current_active) begin
        w_current = aw_queue.pop_front();
        w_current_active = 1'b1;
        w_current_beat = 0;
      end
      beat = w_queue.pop_front();
      last_expected = (w_current_beat == w_current.len);
      if (beat.last != last_expected) begin
        fail($sformatf("wlast %0d on beat %0d of a %0d-beat burst at 0x%h id %0d", beat.last,
                       w_current_beat, w_current.len + 1, w_current.addr, w_current.id));
      end
      beat.serial = w_current.serial;
      beat.word = (w_current.addr >> BEAT_SHIFT) + w_current_beat;
      if (content != null) begin
        content.write_beat(longint'(beat.word) << BEAT_SHIFT, beat.data, beat.strb,
                           int'(w_current.id), w_current_beat);
      end
      staged.push_back(beat);
      w_current_beat++;
      if (last_expected) begin
        burst_t response = w_current;
        response.resp = response_for(w_current, 1'b1);
        response.ready_cycle = ordered_ready(
            b_queue, response.id, cycle + pick_latency(write_latency_min, write_latency_max));
        b_queue.push_back(response);
        w_current_active = 1'b0;
      end
    end
  endfunction

  // Channel process
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      staged.delete();
      b_queue.delete();
      r_queue.delete();
      w_current_active = 1'b0;
      r_serial = -1;
      aw_held = 1'b0;
      w_held = 1'b0;
      ar_held = 1'b0;
    end else begin
      int picks[$];
      cycle++;

      // Check valid levels and held payloads
      if ($isunknown({awvalid, wvalid, arvalid, bready, rready})) begin
        fail("a valid or ready of the master is unknown");
      end
      if (aw_held && (awvalid !== 1'b1 || {awid, awaddr, awlen, awsize, awburst, awcache, awprot} !== aw_payload_prev)) begin
        fail("awvalid dropped or AW payload changed before awready");
      end
      if (w_held && (wvalid !== 1'b1 || {wdata, wstrb, wlast} !== w_payload_prev)) begin
        fail("wvalid dropped or W payload changed before wready");
      end
      if (ar_held && (arvalid !== 1'b1 || {arid, araddr, arlen, arsize, arburst, arcache, arprot} !== ar_payload_prev)) begin
        fail("arvalid dropped or AR payload changed before arready");
      end
      aw_held = awvalid === 1'b1 && !awready;
      w_held = wvalid === 1'b1 && !wready;
      ar_held = arvalid === 1'b1 && !arready;
      aw_payload_prev = {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
      w_payload_prev = {wdata, wstrb, wlast};
      ar_payload_prev = {arid, araddr, arlen, arsize, arburst, arcache, arprot};

      // Accept write addresses
      if (awvalid === 1'b1 && awready) begin
        burst_t burst;
        check_address("AW", awid, awaddr, awlen, awsize, awburst, awcache, awprot);
        burst.addr = awaddr;
        burst.len = awlen;
        burst.id = awid;
        burst.resp = RESP_OKAY;
        burst.ready_cycle = 0;
        burst.beat = 0;
        burst.serial = serial_next++;
        aw_queue.push_back(burst);
        aw_count++;
        if (verbose) $display("%t %s: AW id %0d addr 0x%h len %0d", $time, NAME, awid, awaddr, awlen);
      end

      // Accept write data
      if (wvalid === 1'b1 && wready) begin
        beat_t beat;
        if (check_w_after_aw && !w_current_active && aw_queue.size() == 0 && w_queue.size() == 0) begin
          fail("write data arrived ahead of its address");
        end
        beat.serial = -1;
        beat.last = (wlast === 1'b1);
        beat.word = '0;
        beat.data = wdata;
        beat.strb = wstrb;
        w_queue.push_back(beat);
        w_beats++;
      end
      take_write_data();

      // Retire or present write responses
      if (bvalid && bready === 1'b1) begin
        b_count++;
        b_queue.delete(0);
      end
      if (!bvalid || bready === 1'b1) begin
        eligible(b_queue, picks);
        if (picks.size() > 0 && (b_valid_percent >= 100 || chance(b_valid_percent))) begin
          automatic int index = picks[$urandom_range(picks.size() - 1, 0)];
          automatic burst_t response = b_queue[index];
          b_queue.delete(index);
          b_queue.push_front(response);
          commit(response);
          if (response.resp != RESP_OKAY) error_responses++;
          bvalid <= 1'b1;
          bid <= response.id;
          bresp <= response.resp;
        end else begin
          bvalid <= 1'b0;
        end
      end

      // Accept read addresses
      if (arvalid === 1'b1 && arready) begin
        burst_t burst;
        check_address("AR", arid, araddr, arlen, arsize, arburst, arcache, arprot);
        burst.addr = araddr;
        burst.len = arlen;
        burst.id = arid;
        burst.beat = 0;
        burst.serial = serial_next++;
        burst.resp = response_for(burst, 1'b0);
        burst.ready_cycle = ordered_ready(r_queue, arid,
                                          cycle + pick_latency(read_latency_min, read_latency_max));
        r_queue.push_back(burst);
        ar_count++;
        if (verbose) $display("%t %s: AR id %0d addr 0x%h len %0d", $time, NAME, arid, araddr, arlen);
      end

      // Retire or present read beats
      if (rvalid && rready === 1'b1) begin
        automatic int index = find_serial(r_queue, r_serial);
        r_beats++;
        if (rresp != RESP_OKAY) error_responses++;
        if (r_queue[index].beat == r_queue[index].len) begin
          r_queue.delete(index);
          r_serial = -1;
        end else begin
          r_queue[index].beat++;
          if (read_interleave) r_serial = -1;
        end
      end
      if (!rvalid || rready === 1'b1) begin
        automatic int index = -1;
        if (r_serial >= 0) begin
          index = find_serial(r_queue, r_serial);
        end else begin
          eligible(r_queue, picks);
          if (picks.size() > 0) index = picks[$urandom_range(picks.size() - 1, 0)];
        end
        if (index >= 0 && chance(r_valid_percent)) begin
          automatic burst_t burst = r_queue[index];
          automatic addr_t word = (burst.addr >> BEAT_SHIFT) + burst.beat;
          automatic logic [1:0] resp = burst.resp;
          r_serial = burst.serial;
          if (!mem.exists(word)) begin
            unwritten_reads++;
            if (unwritten_fails) fail($sformatf("read of unwritten address 0x%h", word << BEAT_SHIFT));
          end
          if (resp == RESP_OKAY && content != null) begin
            resp = content.read_response(longint'(word) << BEAT_SHIFT);
          end
          rvalid <= 1'b1;
          rid <= burst.id;
          rdata <= word_data(word);
          rresp <= resp;
          rlast <= (burst.beat == burst.len);
        end else begin
          rvalid <= 1'b0;
          rlast <= 1'b0;
        end
      end

      // Randomize ready for the next cycle
      awready <= chance(aw_ready_percent);
      wready <= chance(w_ready_percent) && (!w_ready_needs_address || w_current_active ||
                                            aw_queue.size() > 0);
      arready <= chance(ar_ready_percent);
    end
  end

  // Master valids must be low from the second edge of a port reset on
  int reset_edges = 0;

  always @(posedge clk) begin
    reset_edges = rst_n === 1'b0 ? reset_edges + 1 : 0;
    if (reset_edges >= 2 && (awvalid !== 1'b0 || wvalid !== 1'b0 || arvalid !== 1'b0)) begin
      fail("a master valid is not low during the AXI reset");
    end
  end

  // Report at the end of the run
  function automatic void report();
    $display("%s: %0d AR, %0d R beats, %0d AW, %0d W beats, %0d B, %0d error responses, %0d outstanding, %0d protocol errors",
             NAME, ar_count, r_beats, aw_count, w_beats, b_count, error_responses, outstanding(),
             error_count);
  endfunction

  // Check that nothing is left half done
  function automatic void check_idle();
    if (outstanding() != 0) begin
      fail($sformatf("%0d reads and %0d writes outstanding", outstanding_reads(),
                     outstanding_writes()));
    end
    if (w_queue.size() != 0) begin
      fail($sformatf("%0d write data beats without a write address", w_queue.size()));
    end
  endfunction

endmodule
