// Asynchronous FIFO proof harness
module amv_async_fifo_formal (
    input logic wr_clk,
    input logic rd_clk,
    input logic wr_rst_request,
    input logic rd_rst_request,
    input logic wr_valid,
    input logic rd_ready
);

  localparam int WIDTH = 4;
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
  // stale once eight or more words were written after it, as seen at a read edge. Write resets
  // drop words, so the distance taken modulo 16 would otherwise wrap between two reads.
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

  logic wr_link;
  logic rd_link;
  logic wr_open;
  logic ack_meta;
  logic ack;
  logic [PTR_W-1:0] wr_bin;
  logic [PTR_W-1:0] rd_bin;
  logic [PTR_W-1:0] used;
  logic [PTR_W-1:0] wr_seen [3];
  logic [PTR_W-1:0] rd_seen [3];
  logic [WIDTH-1:0] held_age;
  logic words_ok;

  assign wr_link = dut.wr_link_rst_n;
  assign rd_link = dut.rd_link_rst_n;
  assign wr_open = dut.wr_open;
  assign ack_meta = dut.u_wr_ack_sync.meta;
  assign ack = dut.wr_peer_ack;
  assign wr_bin = dut.wr_bin;
  assign rd_bin = dut.rd_bin;
  assign used = wr_bin - rd_bin;
  assign held_age = sequence_next - rd_data;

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
                          (!dut.u_wr_link_reset.u_sync.meta || (wr_rst_n && rd_rst_n)) &&
                          (!dut.u_rd_link_reset.u_sync.meta || (wr_rst_n && rd_rst_n)) &&
                          (!wr_link || dut.u_wr_link_reset.u_sync.meta) &&
                          (!rd_link || dut.u_rd_link_reset.u_sync.meta));
    p_gray_kept : assert (dut.wr_gray == (wr_bin ^ (wr_bin >> 1)) && dut.rd_gray == (rd_bin ^ (rd_bin >> 1)));
    p_ack_order : assert ((!wr_open || ack) && (!ack || ack_meta) && (!ack_meta || dut.rd_ack) &&
                          (!dut.rd_ack || dut.rd_cleared) && (!dut.rd_cleared || rd_link) &&
                          (!ack_meta || wr_link) && (!wr_open || wr_link));

    // Before the write side opens: nothing written, the read side empty once it has cleared,
    // and the cleared read pointer already in the write side's copies the acknowledge has passed
    if (!wr_open) begin
      p_closed_write : assert (wr_bin == 0 && rd_seen[0] == 0 && rd_seen[1] == 0 && rd_seen[2] == 0);
      p_closed_read : assert (!dut.rd_cleared || (rd_bin == 0 && !dut.rd_hold));
      p_closed_copies : assert ((!ack_meta || wr_seen[0] == 0) && (!ack || wr_seen[1] == 0));
    end

    // While open: pointer copies in order between the two pointers, the words held, and a
    // presented word among them
    if (wr_open) begin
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
      p_last_near : assert (last_age != 0 && (dut.rd_cleared ? (wr_open ? last_age - WIDTH'(used) < HALF : last_age < HALF) :
                            last_age < HALF + DEPTH));
      if (last_age < HALF) begin
        p_last_older : assert ((!wr_open || used < last_age) &&
                               (dut.rd_cleared || !dut.rd_hold || held_age < last_age));
      end
    end
  end
`endif

endmodule
