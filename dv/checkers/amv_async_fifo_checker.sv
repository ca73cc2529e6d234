// Asynchronous FIFO checker
module amv_async_fifo_checker #(
    parameter int WIDTH  = 32,
    parameter int ADDR_W = 4
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic [ ADDR_W:0] wr_bin,
    input logic [ ADDR_W:0] wr_gray,
    input logic [ ADDR_W:0] wr_rd_gray_meta,
    input logic [ ADDR_W:0] wr_rd_gray,
    input logic             wr_open,
    input logic             wr_peer_ack,
    input logic [ ADDR_W:0] rd_bin,
    input logic [ ADDR_W:0] rd_gray,
    input logic [ ADDR_W:0] rd_wr_gray_meta,
    input logic [ ADDR_W:0] rd_wr_gray,
    input logic             rd_cleared,
    input logic             rd_ack,
    input logic             rd_hold,
    input logic [WIDTH-1:0] mem                [1<<ADDR_W],
    input logic             wr_hold_n,
    input logic             rd_hold_n,
    input logic             wr_close_req,
    input logic             wr_close_busy,
    input logic             wr_link_rst_n,
    input logic             rd_close_req,
    input logic             rd_close_busy,
    input logic             rd_link_rst_n,
    input logic             wr_own_up,
    input logic             wr_own_meta,
    input logic             wr_request_meta,
    input logic             wr_peer_close_req,
    input logic             wr_close_ack,
    input logic             wr_ack_meta,
    input logic [ ADDR_W:0] wr_pointer_meta,
    input logic             rd_own_up,
    input logic             rd_own_meta,
    input logic             rd_flag_meta,
    input logic             rd_ack_meta,
    input logic             rd_peer_close_flag,
    input logic             rd_peer_close_ack,
    input logic             rd_close_wait,
    input logic             rd_link_up,
    input logic [ ADDR_W:0] rd_pointer_meta,
    input logic [      1:0] wr_handshake_chain,
    input logic [      1:0] rd_handshake_chain,
    input logic [      1:0] wr_hold_first_chain,
    input logic [      1:0] wr_hold_chain,
    input logic [      1:0] rd_hold_first_chain,
    input logic [      1:0] rd_hold_chain
);

  // Nothing taken or offered by a side in reset
  a_wr_closed_in_reset :
  assert property (@(posedge wr_clk) !wr_rst_n |-> !wr_ready)
  else $error("%m: write side ready during its reset");

  a_rd_closed_in_reset :
  assert property (@(posedge rd_clk) !rd_rst_n |-> !rd_valid)
  else $error("%m: read side valid during its reset");

  // Read handshake, held across a write-side reset too
  amv_valid_ready_checker #(
      .WIDTH(WIDTH)
  ) u_read (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .valid(rd_valid),
      .ready(rd_ready),
      .data (rd_data)
  );

  // Words written, oldest first, each with its write number. A read may skip words that a reset
  // dropped, never go back.
  localparam int IN_FLIGHT_MAX = (1 << ADDR_W) + 2;
  logic        [WIDTH-1:0] written       [$];
  int unsigned             written_number[$];
  int unsigned             write_count;
  logic                    unwritten;
  logic                    too_old;

  always @(posedge wr_clk) begin
    if (wr_rst_n && wr_valid && wr_ready) begin
      written.push_back(wr_data);
      written_number.push_back(write_count);
      write_count <= write_count + 1;
    end
  end

  initial write_count = 0;

  // The write count is taken before any write of the same edge, as the read cannot see that one
  always @(posedge rd_clk) begin
    unwritten = 1'b0;
    too_old   = 1'b0;
    if (rd_rst_n && rd_valid && rd_ready) begin
      while (written.size() != 0 && written[0] != rd_data) begin
        void'(written.pop_front());
        void'(written_number.pop_front());
      end
      if (written.size() == 0) begin
        unwritten = 1'b1;
      end else begin
        void'(written.pop_front());
        too_old = write_count - written_number.pop_front() > IN_FLIGHT_MAX;
      end
    end
  end

  a_read_written :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !unwritten)
  else $error("%m: a word read that was not written, or out of order");

  // A word read was written at most the FIFO depth plus two writes earlier
  a_read_recent :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !too_old)
  else $error("%m: a word read more than %0d writes after it was written", IN_FLIGHT_MAX);

  // Pointer state, as the proof's invariants state it
  localparam int PTR_W = ADDR_W + 1;
  localparam int DEPTH = 1 << ADDR_W;

  function automatic logic [PTR_W-1:0] to_binary(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] binary;
    binary[PTR_W-1] = gray[PTR_W-1];
    for (int bit_index = PTR_W - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  logic [PTR_W-1:0] used;
  logic [PTR_W-1:0] rd_seen[2];
  logic [PTR_W-1:0] wr_seen[2];
  assign used = wr_bin - rd_bin;
  assign rd_seen[0] = to_binary(rd_wr_gray_meta);
  assign rd_seen[1] = to_binary(rd_wr_gray);
  assign wr_seen[0] = to_binary(wr_rd_gray_meta);
  assign wr_seen[1] = to_binary(wr_rd_gray);

  // Each side's own reset closes its link at once and the other side follows a few of its own
  // edges later. The two sides' state matches again once the other side has followed.
  logic settled;
  assign settled = wr_hold_n && rd_hold_n && !(rd_close_req && wr_link_rst_n) && !(wr_close_req && rd_link_rst_n);

  a_gray_kept :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      wr_gray == (wr_bin ^ (wr_bin >> 1)) && rd_gray == (rd_bin ^ (rd_bin >> 1)))
  else $error("%m: a Gray pointer differs from its binary pointer");

  a_ack_order :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) settled |->
      (!wr_open || wr_peer_ack) && (!wr_peer_ack || rd_ack) && (!rd_ack || rd_cleared))
  else $error("%m: write side open ahead of the read side acknowledge");

  a_closed_write :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      settled && !wr_open |-> wr_bin == 0 && rd_seen[0] == 0 && rd_seen[1] == 0 && (!wr_peer_ack || wr_seen[0] == 0))
  else $error("%m: write pointer or its copies moved before the write side opened");

  a_closed_read :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      settled && rd_cleared && !wr_open |-> rd_bin == 0 && !rd_hold)
  else $error("%m: read side moved before the write side opened");

  a_open_pointers :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      settled && wr_open |-> used <= DEPTH && rd_seen[1] - rd_bin <= rd_seen[0] - rd_bin && rd_seen[0] - rd_bin <= used &&
          used <= wr_bin - wr_seen[0] && wr_bin - wr_seen[0] <= wr_bin - wr_seen[1] &&
          PTR_W'(wr_bin - wr_seen[1]) <= DEPTH)
  else $error("%m: pointer copies out of order between the read and write pointers");

  // Count no more than DEPTH words on the write side, also while the read side is in reset
  a_open_room :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      wr_open |-> PTR_W'(wr_bin - wr_seen[0]) <= DEPTH && PTR_W'(wr_bin - wr_seen[1]) <= DEPTH)
  else $error("%m: the write side counts more than %0d words in the FIFO", DEPTH);

  a_open_held :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      settled && wr_open && rd_hold |-> rd_seen[1] != rd_bin)
  else $error("%m: a presented word outside the words written");

  // Check the state only once both sides have been reset, because it starts unknown
  bit   wr_reset_seen = 1'b0;
  bit   rd_reset_seen = 1'b0;
  logic started;
  assign started = wr_reset_seen && rd_reset_seen;

  always @(posedge wr_clk or negedge wr_rst_n) if (!wr_rst_n) wr_reset_seen <= 1'b1;
  always @(posedge rd_clk or negedge rd_rst_n) if (!rd_rst_n) rd_reset_seen <= 1'b1;

  // A side's link is open only while its handshake is idle, and its port is closed while its own
  // reset is held
  logic sync_ok;
  assign sync_ok = (!wr_link_rst_n || !wr_close_busy) && (!rd_link_rst_n || !rd_close_busy) &&
      (wr_hold_n || !wr_ready) && (rd_hold_n || !rd_valid);

  a_sync_kept_wr :
  assert property (@(posedge wr_clk) started |-> sync_ok)
  else $error("%m: the reset handshake left its states");

  a_sync_kept_rd :
  assert property (@(posedge rd_clk) started |-> sync_ok)
  else $error("%m: the reset handshake left its states");

  // Number the words as the proof does: every word written takes the next number, which never
  // resets. Each memory slot keeps the number of the word last written to it, so that words
  // are told apart even when their data repeats.
  localparam int HALF = 2 * DEPTH;
  logic        [WIDTH-1:0] recent_word     [ HALF];
  int unsigned             slot_number     [DEPTH];
  bit                      slot_written    [DEPTH] = '{default: 1'b0};
  int unsigned             last_read;
  bit                      read_any = 1'b0;
  bit                      stale = 1'b0;
  int unsigned             last_age;
  int unsigned             held_age;
  logic                    held_known;
  logic                    words_ok;

  always @(posedge wr_clk) begin
    if (wr_rst_n && wr_valid && wr_ready) begin
      recent_word[write_count%HALF] <= wr_data;
      slot_number[wr_bin[ADDR_W-1:0]] <= write_count;
      slot_written[wr_bin[ADDR_W-1:0]] <= 1'b1;
    end
  end

  // Mark the last word read stale once HALF or more words were written after it, as the proof
  // does to keep its numbers from wrapping
  always @(posedge rd_clk) begin
    if (rd_rst_n && rd_valid && rd_ready) begin
      read_any  <= 1'b1;
      stale     <= 1'b0;
      last_read <= slot_number[rd_bin[ADDR_W-1:0]];
    end else if (last_age >= HALF) begin
      stale <= 1'b1;
    end
  end

  always_comb begin
    logic [ADDR_W-1:0] slot;
    int unsigned number;
    last_age = write_count - last_read;
    slot = rd_bin[ADDR_W-1:0];
    held_age = write_count - slot_number[slot];
    held_known = slot_written[slot] && held_age >= 1 && held_age <= DEPTH &&
        rd_data == recent_word[slot_number[slot]%HALF];

    // The words held are the last ones written, in order
    words_ok = used <= DEPTH && used <= write_count;
    for (int index = 0; index < DEPTH; index++) begin
      if (words_ok && index < used) begin
        slot   = ADDR_W'(rd_bin + PTR_W'(index));
        number = write_count - used + index;
        if (!slot_written[slot] || slot_number[slot] != number || mem[slot] != recent_word[number%HALF]) begin
          words_ok = 1'b0;
        end
      end
    end
  end

  a_open_words_wr :
  assert property (@(posedge wr_clk) started && settled && wr_open |-> words_ok)
  else $error("%m: the words held are not the last %0d written", used);

  a_open_words_rd :
  assert property (@(posedge rd_clk) started && settled && wr_open |-> words_ok)
  else $error("%m: the words held are not the last %0d written", used);

  // A word presented across a write reset was written at most DEPTH writes before
  a_held_recent :
  assert property (@(posedge rd_clk) started && !rd_cleared && rd_hold |-> held_known)
  else $error("%m: a word held across a write reset is %0d writes old", held_age);

  // The last word read is within HALF words of the writes and older than every word still to read
  a_last_near :
  assert property (@(posedge rd_clk) started && read_any && !stale |->
      last_age != 0 && (rd_cleared ? (wr_open ? int'(last_age) - int'(used) < HALF : last_age < HALF) :
                        last_age < HALF + DEPTH))
  else $error("%m: the last word read is %0d writes old", last_age);

  a_last_older :
  assert property (@(posedge rd_clk) started && settled && read_any && !stale && last_age < HALF |->
      (!wr_open || used < last_age) && (rd_cleared || !rd_hold || held_age < last_age))
  else $error("%m: a word still to read is older than the last word read");

  // Handshake and link state, as the proof's invariants state it. A property that reads both
  // sides is checked on one side's clock from sampled values, which are taken before any flop of
  // the time step updates, so the other side's registers hold a settled value even when the two
  // clocks rise together.
  logic [PTR_W-1:0] rd_first;
  logic [PTR_W-1:0] wr_first;
  logic             asking;
  logic             reset_read_open;
  assign rd_first = to_binary(rd_pointer_meta);
  assign wr_first = to_binary(wr_pointer_meta);
  assign asking = wr_open && (!rd_link_up || !rd_hold_n);
  assign reset_read_open = rd_close_req && wr_link_rst_n && !wr_open;

  // Reset synchronizers fill from their first flop, which is high only while their input is
  a_reset_chains_wr :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) started |->
      (!wr_handshake_chain[1] || wr_handshake_chain[0]) && (!wr_handshake_chain[0] || wr_rst_n || rd_rst_n) &&
      (!wr_hold_first_chain[1] || wr_hold_first_chain[0]) && (!wr_hold_first_chain[0] || wr_rst_n) &&
      (!wr_hold_chain[1] || wr_hold_chain[0]) && (!wr_hold_chain[0] || wr_hold_first_chain[1]))
  else $error("%m: a write side reset synchronizer filled out of order");

  a_reset_chains_rd :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started |->
      (!rd_handshake_chain[1] || rd_handshake_chain[0]) && (!rd_handshake_chain[0] || wr_rst_n || rd_rst_n) &&
      (!rd_hold_first_chain[1] || rd_hold_first_chain[0]) && (!rd_hold_first_chain[0] || rd_rst_n) &&
      (!rd_hold_chain[1] || rd_hold_chain[0]) && (!rd_hold_chain[0] || rd_hold_first_chain[1]))
  else $error("%m: a read side reset synchronizer filled out of order");

  // A side sees its own hold end two edges late, and its link is up only after that
  a_own_seen_wr :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) started |->
      (!wr_hold_n || !wr_own_up || wr_own_meta) && (!wr_hold_n || !wr_link_rst_n || (wr_own_meta && wr_own_up)))
  else $error("%m: the write side link is up before its own hold was seen to end");

  a_own_seen_rd :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started |->
      (!rd_hold_n || !rd_own_up || rd_own_meta) && (!rd_hold_n || !rd_link_up || (rd_own_meta && rd_own_up)))
  else $error("%m: the read side link is up before its own hold was seen to end");

  // A read side holds no word until it has seen its own hold end
  a_rd_held :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started && rd_hold |->
      rd_hold_n && rd_own_up && rd_own_meta)
  else $error("%m: a word held before the read side saw its hold end");

  a_ask_reset :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started && rd_close_req && wr_link_rst_n |-> !rd_hold)
  else $error("%m: a word held while the read side asks an open write side");

  // Request and acknowledge pipelines follow the read side's request
  a_ask_link :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started && rd_close_req |->
      (!wr_peer_close_req || wr_request_meta) && (!wr_close_ack || wr_peer_close_req) &&
      (!rd_ack_meta || wr_close_ack) && (!rd_peer_close_ack || rd_ack_meta))
  else $error("%m: an acknowledge ahead of the request");

  a_wait_link :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started && !rd_close_req |->
      (!wr_request_meta || wr_peer_close_req) && (!wr_peer_close_req || wr_close_ack) &&
      (!wr_close_ack || rd_ack_meta) && (!rd_ack_meta || rd_peer_close_ack))
  else $error("%m: an acknowledge fell ahead of the request");

  a_up_link :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started && rd_link_up |->
      !wr_request_meta && !wr_peer_close_req && !wr_close_ack && !rd_ack_meta && !rd_peer_close_ack)
  else $error("%m: a request or acknowledge in flight while the read link is up");

  a_flag_link :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started |->
      (!rd_peer_close_flag || rd_flag_meta || !rd_link_up || wr_close_req || !wr_link_rst_n) &&
      (!rd_link_up || !rd_flag_meta || wr_close_req || !wr_link_rst_n) &&
      (!rd_flag_meta || !wr_link_rst_n || rd_ack_meta) && (!rd_peer_close_flag || !wr_link_rst_n || rd_peer_close_ack))
  else $error("%m: the write side close flag crossed out of order");

  // A read side that an open write side still writes to has been reset, presents nothing and
  // keeps its pointer, which the write side's copies trail
  a_asked_empty :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) started && asking |->
      !rd_hold && (!rd_cleared || !rd_hold_n) && used <= DEPTH && used <= wr_bin - wr_first &&
      wr_bin - wr_first <= wr_bin - wr_seen[0] && wr_bin - wr_seen[0] <= wr_bin - wr_seen[1] &&
      PTR_W'(wr_bin - wr_seen[1]) <= DEPTH)
  else $error("%m: a reset read side out of step with the open write side");

  a_asked_copies :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started && asking && rd_link_up |->
      rd_seen[1] - rd_bin <= rd_seen[0] - rd_bin && rd_seen[0] - rd_bin <= rd_first - rd_bin &&
      rd_first - rd_bin <= used)
  else $error("%m: write pointer copies out of order while the read side was reset");

  a_asked_words :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started && asking && rd_link_up |-> words_ok)
  else
    $error("%m: the words held while the read side was reset are not the last %0d written", used);

  // A write side up again but not yet asked has not opened, and an acknowledge on its way
  // follows the cleared read pointer
  a_ask_closed :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started && reset_read_open |->
      wr_bin == 0 && !rd_hold && (!(wr_ack_meta || wr_peer_ack) || rd_bin == 0))
  else $error("%m: the write side moved before the read side asked");

  a_cleared_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started && wr_link_rst_n && !wr_open && rd_cleared |->
      rd_bin == 0 && !rd_hold)
  else $error("%m: a cleared read side read before the write side opened");

  // A running read side that has not cleared has sent no acknowledge and seen no word
  a_run_closed :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started && rd_link_up && !rd_cleared |->
      !rd_ack && !wr_ack_meta && !wr_peer_ack && !wr_open && wr_bin == 0)
  else $error("%m: an acknowledge before the read side cleared");

  // Write pointer as the read side may still see it: kept through a write side reset until the
  // read side follows, and cleared as the write side opens its link again
  logic [PTR_W-1:0] kept_pointer = '0;
  logic [PTR_W-1:0] kept_used;
  logic             kept_ok;
  assign kept_used = kept_pointer - rd_bin;

  always @(posedge wr_clk) begin
    if (wr_link_rst_n) begin
      kept_pointer <= (wr_rst_n && wr_valid && wr_ready) ? wr_bin + 1'b1 : wr_bin;
    end else if (!wr_peer_close_req && wr_own_up && !wr_close_req) begin
      kept_pointer <= '0;
    end
  end

  always_comb begin
    logic [ADDR_W-1:0] slot;
    int unsigned number;
    kept_ok = kept_used <= DEPTH && kept_used <= write_count;
    for (int index = 0; index < DEPTH; index++) begin
      if (kept_ok && index < kept_used) begin
        slot   = ADDR_W'(rd_bin + PTR_W'(index));
        number = write_count - kept_used + index;
        if (!slot_written[slot] || slot_number[slot] != number || mem[slot] != recent_word[number%HALF]) begin
          kept_ok = 1'b0;
        end
      end
    end
  end

  // A waiting read side has closed the write side, which reopens with nothing written
  a_wait_closed :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started && rd_close_wait |->
      !wr_open && !wr_ack_meta && !wr_peer_ack && wr_bin == 0 && (!wr_link_rst_n || kept_pointer == 0) &&
      (rd_ack_meta || rd_flag_meta || kept_pointer == 0) &&
      (rd_peer_close_ack || rd_peer_close_flag || kept_pointer == 0))
  else $error("%m: the write side open while the read side waits");

  a_run_clean :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started && rd_link_up && !rd_cleared |->
      rd_first == 0 && rd_seen[0] == 0 && rd_seen[1] == 0 && kept_pointer == 0)
  else $error("%m: a write pointer seen before the read side cleared");

  // A running read side that has not yet seen the write side go down reads the words kept
  logic going_down;
  assign going_down = !wr_link_rst_n && rd_link_up && rd_cleared;

  a_down_pointers :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started && going_down |->
      kept_used <= DEPTH && (!rd_hold || (kept_used != 0 && rd_seen[1] != rd_bin)) &&
      (rd_flag_meta || rd_first - rd_bin <= kept_used) &&
      (rd_peer_close_flag || rd_seen[0] - rd_bin <= kept_used) && rd_seen[1] - rd_bin <= kept_used &&
      (rd_peer_close_flag || rd_seen[1] - rd_bin <= rd_seen[0] - rd_bin) &&
      (rd_flag_meta || rd_peer_close_flag || rd_seen[0] - rd_bin <= rd_first - rd_bin))
  else $error("%m: write pointer copies outside the words kept through a write reset");

  a_down_words :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) started && going_down |-> kept_ok)
  else $error("%m: the words kept through a write reset are not the last %0d written", kept_used);

  a_down_older :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      started && going_down && read_any && !stale && last_age < HALF |-> kept_used < last_age)
  else $error("%m: a word kept through a write reset is older than the last word read");

endmodule
