// AXI burst rules of the block
package amv_axi_rules;

  localparam int LEN_MAX = 15;
  localparam int BEAT_BYTES = 32;
  localparam int PAGE_BYTES = 4096;

  // INCR burst of 32-byte beats, aligned, at most 16 beats, inside one 4 KB page
  function automatic logic burst_legal(logic [63:0] addr, logic [7:0] len);
    int unsigned offset;
    offset = int'(addr % PAGE_BYTES);
    return (len <= LEN_MAX) && (addr % BEAT_BYTES == 0) &&
        (offset + (int'(len) + 1) * BEAT_BYTES <= PAGE_BYTES);
  endfunction

  // Failed checks of a request: bit 0 not aligned, bit 1 over 16 beats, bit 2 across a page
  function automatic logic [2:0] burst_checks(logic [63:0] addr, logic [7:0] len);
    int unsigned first_beat;
    first_beat = int'((addr % PAGE_BYTES) / BEAT_BYTES);
    return {
      first_beat + int'(len) >= PAGE_BYTES / BEAT_BYTES, len > LEN_MAX, addr % BEAT_BYTES != 0
    };
  endfunction

endpackage
