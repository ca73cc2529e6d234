// Asynchronous FIFO proof harness
module amv_async_fifo_formal (
    input logic wr_clk,
    input logic rd_clk,
    input logic wr_rst_request,
    input logic rd_rst_request,
    input logic wr_valid,
    input logic rd_ready
);

  localparam int WIDTH = 5;
  localparam int ADDR_W = 2;
  localparam int IN_FLIGHT_MAX = 6;
  localparam logic [WIDTH-1:0] HALF = 1 << (WIDTH - 1);

  logic wr_ready;
  logic rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic [WIDTH-1:0] wr_data;

  // Resets assert at any time and release two edges of their own clock later, as through the
  // reset synchronizer
  logic [1:0] wr_rst_sync = 2'b00;
  logic [1:0] rd_rst_sync = 2'b00;
  logic wr_rst_n;
  logic rd_rst_n;
  assign wr_rst_n = wr_rst_sync[1];
  assign rd_rst_n = rd_rst_sync[1];

  always_ff @(posedge wr_clk or posedge wr_rst_request) begin
    if (wr_rst_request) wr_rst_sync <= 2'b00;
    else wr_rst_sync <= {wr_rst_sync[0], 1'b1};
  end

  always_ff @(posedge rd_clk or posedge rd_rst_request) begin
    if (rd_rst_request) rd_rst_sync <= 2'b00;
    else rd_rst_sync <= {rd_rst_sync[0], 1'b1};
  end

  amv_async_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data)
  );

  // Number every word written; the number never resets
  logic [WIDTH-1:0] sequence_next = '0;
  always_ff @(posedge wr_clk) begin
    if (wr_rst_n && wr_valid && wr_ready) sequence_next <= sequence_next + 1'b1;
  end
  assign wr_data = sequence_next;

  // Last word read, and the read handshake of the cycle before. The last word read is marked
  // stale once HALF or more words were written after it, as seen at a read edge. Resets drop
  // words, so the distance taken modulo 2 HALF would otherwise wrap between two reads.
  logic read_any = 1'b0;
  logic stale = 1'b0;
  logic [WIDTH-1:0] last_read;
  logic past_wait = 1'b0;
  logic [WIDTH-1:0] past_data;
  logic [WIDTH-1:0] age;
  logic [WIDTH-1:0] step;
  logic [WIDTH-1:0] last_age;
  assign age = sequence_next - rd_data;
  assign step = rd_data - last_read;
  assign last_age = sequence_next - last_read;

  always_ff @(posedge rd_clk) begin
    past_wait <= rd_rst_n && rd_valid && !rd_ready;
    past_data <= rd_data;
    if (rd_rst_n && rd_valid && rd_ready) begin
      read_any <= 1'b1;
      stale <= 1'b0;
      last_read <= rd_data;
    end else if (last_age >= HALF) begin
      stale <= 1'b1;
    end
  end

  // Properties
  always_ff @(posedge rd_clk) begin
    if (rd_rst_n && rd_valid && rd_ready) begin
      p_written : assert (age >= 1 && age <= IN_FLIGHT_MAX);
      if (read_any && !stale && last_age < HALF) p_in_order : assert (step >= 1 && step < HALF);
    end
    if (rd_rst_n && past_wait) begin
      p_held : assert (rd_valid && rd_data == past_data);
    end
    if (!rd_rst_n) p_rd_closed : assert (!rd_valid);
  end

  // Reachability: a second word read, and a word read after both sides were reset
  logic both_reset = 1'b0;
  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n && !wr_rst_n && read_any) both_reset <= 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    c_second : cover (rd_rst_n && rd_valid && rd_ready && read_any);
    c_after_reset : cover (rd_rst_n && rd_valid && rd_ready && both_reset);
  end

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) p_wr_closed : assert (!wr_ready);
  end

`ifdef INVARIANTS
  // Strengthening invariants of the induction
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

  logic wr_flag;
  logic wr_acking;
  logic wr_up;
  logic wr_hold_n;
  logic req_meta;
  logic wr_own_meta;
  logic rd_own_meta;
  logic req_seen;
  logic rd_ask;
  logic rd_wait;
  logic rd_up;
  logic rd_hold_n;
  logic flag_meta;
  logic ack_meta;
  logic flag_seen;
  logic ack_seen;
  logic a_window;
  logic b_window;
  logic settled;
  logic wr_open;
  logic open_meta;
  logic open_seen;
  logic [PTR_W-1:0] wr_bin;
  logic [PTR_W-1:0] rd_bin;
  logic [PTR_W-1:0] used;
  logic [PTR_W-1:0] wr_seen [3];
  logic [PTR_W-1:0] rd_seen [3];
  logic [WIDTH-1:0] held_age;
  logic words_ok;

  assign wr_flag = dut.wr_close_flag;
  assign wr_acking = dut.wr_close_ack;
  assign wr_up = dut.wr_link_up;
  assign wr_hold_n = dut.wr_hold_n;
  assign req_meta = dut.u_wr_close_sync.meta[0];
  assign wr_own_meta = dut.u_wr_close_sync.meta[1];
  assign rd_own_meta = dut.u_rd_close_sync.meta[2];
  assign req_seen = dut.wr_peer_close_req;
  assign rd_ask = dut.rd_close_req;
  assign rd_wait = dut.rd_close_wait;
  assign rd_up = dut.rd_link_up;
  assign rd_hold_n = dut.rd_hold_n;
  assign flag_meta = dut.u_rd_close_sync.meta[1];
  assign ack_meta = dut.u_rd_close_sync.meta[0];
  assign flag_seen = dut.rd_peer_close_flag;
  assign ack_seen = dut.rd_peer_close_ack;
  assign wr_open = dut.wr_open;
  assign open_meta = dut.u_wr_ack_sync.meta;
  assign open_seen = dut.wr_peer_ack;
  assign wr_bin = dut.wr_bin;
  assign rd_bin = dut.rd_bin;
  assign used = wr_bin - rd_bin;
  assign held_age = sequence_next - rd_data;

  // Write pointer as the read side may still see it: kept through a write side reset, in which
  // nothing is written, until the read side has followed, and cleared as the write side opens
  // its link again
  logic [PTR_W-1:0] wr_bin_kept = '0;
  logic [PTR_W-1:0] kept_used;
  logic kept_ok;
  always_ff @(posedge wr_clk) begin
    if (wr_up) wr_bin_kept <= (wr_rst_n && wr_valid && wr_ready) ? wr_bin + 1'b1 : wr_bin;
    else if (!dut.wr_close_ack_next && !dut.wr_close_flag_next) wr_bin_kept <= '0;
  end
  assign kept_used = wr_bin_kept - rd_bin;

  always_comb begin
    kept_ok = 1'b1;
    for (int index = 0; index < DEPTH; index++) begin
      if (PTR_W'(index) < kept_used &&
          dut.mem[2'(rd_bin + PTR_W'(index))] != WIDTH'(sequence_next - WIDTH'(kept_used) + WIDTH'(index))) begin
        kept_ok = 1'b0;
      end
    end
  end

  // The two sides' state matches once the other side has followed a reset. The read side clears
  // its acknowledge as it closes its link to ask, but the write side drops its copies only once
  // it sees the request, so they may still hold an acknowledge sent before.
  assign a_window = wr_open && (!rd_up || !rd_hold_n);
  assign b_window = !wr_up && rd_up;
  assign settled = rd_hold_n && !a_window && !b_window && !(rd_ask && wr_up);

  // Write pointers as the read side sees them, and read pointers as the write side does, oldest
  // copy last
  assign rd_seen[0] = to_binary(dut.u_rd_ptr_sync.meta);
  assign rd_seen[1] = to_binary(dut.rd_wr_gray_meta);
  assign rd_seen[2] = to_binary(dut.rd_wr_gray);
  assign wr_seen[0] = to_binary(dut.u_wr_ptr_sync.meta);
  assign wr_seen[1] = to_binary(dut.wr_rd_gray_meta);
  assign wr_seen[2] = to_binary(dut.wr_rd_gray);

  // Words held are the last ones written, numbered in order
  always_comb begin
    words_ok = 1'b1;
    for (int index = 0; index < DEPTH; index++) begin
      if (PTR_W'(index) < used &&
          dut.mem[2'(rd_bin + PTR_W'(index))] != WIDTH'(sequence_next - WIDTH'(used) + WIDTH'(index))) begin
        words_ok = 1'b0;
      end
    end
  end

  always_comb begin
    p_sync_kept : assert (wr_rst_sync != 2'b10 && rd_rst_sync != 2'b10 &&
                          (int'(rd_ask) + int'(rd_wait) + int'(rd_up) == 1) &&
                          dut.rd_link_open == rd_up &&
                          (wr_up == (!wr_acking && !wr_flag)));

    // A read side holds no word from its reset until its own synchronizer has seen the hold end
    p_rd_held : assert ((rd_hold_n && dut.rd_own_up && rd_own_meta) || !dut.rd_hold);

    // The write side is still up while the read side asks only after a read side reset
    p_ask_reset : assert (!rd_ask || !wr_up || !dut.rd_hold);

    // Reset synchronizers fill from their first flop, which is high only while their input is
    p_reset_chains : assert ((!dut.u_wr_hs_reset.u_sync.sync || dut.u_wr_hs_reset.u_sync.meta) &&
                             (!dut.u_rd_hs_reset.u_sync.sync || dut.u_rd_hs_reset.u_sync.meta) &&
                             (!dut.u_wr_hs_reset.u_sync.meta || wr_rst_n || rd_rst_n) &&
                             (!dut.u_rd_hs_reset.u_sync.meta || wr_rst_n || rd_rst_n) &&
                             (!dut.u_wr_hold_first.u_sync.sync || dut.u_wr_hold_first.u_sync.meta) &&
                             (!dut.u_wr_hold_first.u_sync.meta || wr_rst_n) &&
                             (!dut.u_wr_hold.u_sync.sync || dut.u_wr_hold.u_sync.meta) &&
                             (!dut.u_wr_hold.u_sync.meta || dut.wr_hold_first_n) &&
                             (!dut.u_rd_hold_first.u_sync.sync || dut.u_rd_hold_first.u_sync.meta) &&
                             (!dut.u_rd_hold_first.u_sync.meta || rd_rst_n) &&
                             (!dut.u_rd_hold.u_sync.sync || dut.u_rd_hold.u_sync.meta) &&
                             (!dut.u_rd_hold.u_sync.meta || dut.rd_hold_first_n));

    // A side sees its own hold rise two edges late, and its link opens only after that, so the
    // hold stays low until the link has closed after a reset
    p_own_seen : assert ((!rd_hold_n || !dut.rd_own_up || rd_own_meta) &&
                         (!rd_hold_n || !rd_up || (rd_own_meta && dut.rd_own_up)) &&
                         (rd_hold_n || !rd_rst_sync[0] || !rd_own_meta) &&
                         (rd_hold_n || !rd_rst_n || (!dut.rd_own_up && !rd_own_meta)) &&
                         (rd_hold_n || !(dut.u_rd_hold.u_sync.meta || dut.u_rd_hold_first.u_sync.sync ||
                                         dut.u_rd_hold_first.u_sync.meta) ||
                          (!rd_up && !dut.rd_own_up && !rd_own_meta)) &&
                         (!wr_hold_n || !dut.wr_own_up || wr_own_meta) &&
                         (!wr_hold_n || !wr_up || (wr_own_meta && dut.wr_own_up)) &&
                         (wr_hold_n || !wr_rst_sync[0] || !wr_own_meta) &&
                         (wr_hold_n || !wr_rst_n || (!dut.wr_own_up && !wr_own_meta)) &&
                         (wr_hold_n || !(dut.u_wr_hold.u_sync.meta || dut.u_wr_hold_first.u_sync.sync ||
                                         dut.u_wr_hold_first.u_sync.meta) ||
                          (!wr_up && !dut.wr_own_up && !wr_own_meta)));

    // Request and acknowledge pipelines: ones spread from the read side's request while it asks,
    // and zeros while it does not
    p_ask_link : assert (!rd_ask || ((!req_seen || req_meta) && (!wr_acking || req_seen) &&
                                     (!ack_meta || wr_acking) && (!ack_seen || ack_meta)));
    p_wait_link : assert (rd_ask || ((!req_meta || req_seen) && (!req_seen || wr_acking) &&
                                     (!wr_acking || ack_meta) && (!ack_meta || ack_seen)));
    p_up_link : assert (!rd_up || (!req_meta && !req_seen && !wr_acking && !ack_meta && !ack_seen));
    p_flag_link : assert ((!flag_seen || flag_meta || !rd_up || wr_flag || !wr_up) &&
                          (!rd_up || !flag_meta || wr_flag || !wr_up) &&
                          (!flag_meta || !wr_up || ack_meta) && (!flag_seen || !wr_up || ack_seen));

    // A read side that the write side still writes to has been reset, so presents nothing,
    // and keeps its pointer, which the write side's copies trail
    if (a_window) begin
      p_asked_empty : assert (!dut.rd_hold && (!dut.rd_cleared || !rd_hold_n) && used <= DEPTH &&
                              used <= wr_bin - wr_seen[0] &&
                              wr_bin - wr_seen[0] <= wr_bin - wr_seen[1] &&
                              wr_bin - wr_seen[1] <= wr_bin - wr_seen[2] &&
                              PTR_W'(wr_bin - wr_seen[2]) <= DEPTH);
      if (rd_up) begin
        p_asked_copies : assert (rd_seen[2] - rd_bin <= rd_seen[1] - rd_bin &&
                                 rd_seen[1] - rd_bin <= rd_seen[0] - rd_bin &&
                                 rd_seen[0] - rd_bin <= used);
        p_asked_words : assert (words_ok);
      end
    end

    // A read side that waits for the acknowledge to fall has closed the write side, which opens
    // its link again with nothing written
    p_wait_closed : assert (!rd_wait || (!wr_open && !open_meta && !open_seen && wr_bin == 0 &&
                                         (!wr_up || wr_bin_kept == 0) &&
                                         (ack_meta || flag_meta || wr_bin_kept == 0) &&
                                         (ack_seen || flag_seen || wr_bin_kept == 0)));

    // A write side that has not yet seen the read side ask has not opened since it came up. An
    // acknowledge on its way was sent after the read pointer was cleared, and nothing was read
    // since.
    if (rd_ask && wr_up && !wr_open) begin
      p_ask_closed : assert (wr_bin == 0 && !dut.rd_hold &&
                             (!(open_meta || open_seen) ||
                              (rd_bin == 0 && (!read_any || stale || last_age < HALF))));
    end

    // A read side that has cleared reads nothing until the write side, up again, opens
    p_cleared_empty : assert (!wr_up || wr_open || !dut.rd_cleared || (rd_bin == 0 && !dut.rd_hold));

    // A running read side that has not cleared yet has sent no acknowledge
    p_run_closed : assert (!rd_up || dut.rd_cleared || (!dut.rd_ack && !open_meta && !open_seen && !wr_open && wr_bin == 0));

    // A running read side that has not cleared yet has seen no word written
    if (rd_up && !dut.rd_cleared) begin
      p_run_clean : assert (rd_seen[0] == 0 && rd_seen[1] == 0 && rd_seen[2] == 0 && wr_bin_kept == 0);
    end

    // A running read side that has not yet seen the write side go down reads the words kept
    if (b_window && dut.rd_cleared) begin
      p_down_pointers : assert (kept_used <= DEPTH && (!dut.rd_hold || (kept_used != 0 && rd_seen[2] != rd_bin)) &&
                                (flag_meta || rd_seen[0] - rd_bin <= kept_used) &&
                                (flag_seen || rd_seen[1] - rd_bin <= kept_used) &&
                                rd_seen[2] - rd_bin <= kept_used &&
                                (flag_seen || rd_seen[2] - rd_bin <= rd_seen[1] - rd_bin) &&
                                (flag_meta || flag_seen || rd_seen[1] - rd_bin <= rd_seen[0] - rd_bin));
      p_down_words : assert (kept_ok);
      if (read_any && !stale && last_age < HALF) begin
        p_down_older : assert (kept_used < last_age);
      end
    end

    // The kept pointer follows the write pointer while the write side is up
    if (wr_up) begin
      p_kept : assert (wr_bin_kept == wr_bin);
    end

    p_gray_kept : assert (dut.wr_gray == (wr_bin ^ (wr_bin >> 1)) && dut.rd_gray == (rd_bin ^ (rd_bin >> 1)));
    p_ack_order : assert ((!settled || ((!wr_open || open_seen) && (!open_seen || open_meta) && (!open_meta || dut.rd_ack))) &&
                          (!dut.rd_ack || dut.rd_cleared) && (!dut.rd_cleared || rd_up) &&
                          (!open_meta || wr_up) && (!wr_open || wr_up) && (wr_open || wr_bin == 0));

    // Before the write side opens: nothing written, the read side empty once it has cleared,
    // and the cleared read pointer already in the write side's copies the acknowledge has passed.
    // The copies hold also while the read side's reset has not yet crossed, since an
    // acknowledge sent before it may still open the write side.
    if (settled && !wr_open) begin
      p_closed_write : assert (wr_bin == 0 && rd_seen[0] == 0 && rd_seen[1] == 0 && rd_seen[2] == 0);
      p_closed_read : assert (!dut.rd_cleared || (rd_bin == 0 && !dut.rd_hold));
    end
    if (wr_up && !wr_open) begin
      p_closed_copies : assert (wr_bin == 0 && (!(open_meta || open_seen) || wr_seen[0] == 0) &&
                                (!open_seen || wr_seen[1] == 0) &&
                                (!rd_up || (rd_seen[0] == 0 && rd_seen[1] == 0 && rd_seen[2] == 0)));
    end

    // While open: pointer copies in order between the two pointers, the words held, and a
    // presented word among them
    if (settled && wr_open) begin
      p_open_pointers : assert (used <= DEPTH &&
                                rd_seen[2] - rd_bin <= rd_seen[1] - rd_bin &&
                                rd_seen[1] - rd_bin <= rd_seen[0] - rd_bin &&
                                rd_seen[0] - rd_bin <= used &&
                                used <= wr_bin - wr_seen[0] &&
                                wr_bin - wr_seen[0] <= wr_bin - wr_seen[1] &&
                                wr_bin - wr_seen[1] <= wr_bin - wr_seen[2] &&
                                PTR_W'(wr_bin - wr_seen[2]) <= DEPTH);
      p_open_words : assert (words_ok);
      p_open_held : assert (!dut.rd_hold || rd_seen[2] != rd_bin);
    end

    // A word held across a write reset stays recent, as nothing is written until it is taken
    if (!dut.rd_cleared && dut.rd_hold) begin
      p_held_recent : assert (held_age >= 1 && held_age <= DEPTH);
    end

    // The handshake of the cycle before
    if (past_wait && rd_rst_n) begin
      p_held_kept : assert (dut.rd_hold && past_data == rd_data);
    end

    // The last word read is older than every word still to read, and the write side writes at
    // most DEPTH words between two read edges, so the distance cannot wrap unseen
    if (read_any && !stale) begin
      p_last_near : assert (last_age != 0 &&
                            (a_window ? last_age - WIDTH'(used) < HALF :
                             dut.rd_cleared ? (wr_open ? last_age - WIDTH'(used) < HALF :
                                               b_window ? last_age - WIDTH'(kept_used) < HALF :
                                               last_age < HALF) :
                             rd_wait ? last_age < HALF :
                             last_age < HALF + DEPTH));
      if (last_age < HALF) begin
        p_last_older : assert ((!wr_open || !(settled || a_window) || used < last_age) &&
                               (dut.rd_cleared || !dut.rd_hold || held_age < last_age));
      end
    end
  end
`endif

endmodule
