// Window checker
module amv_window_checker #(
    parameter int UNITS = 4,
    parameter int RECORDS = 4,
    parameter int BANKS = 32,
    parameter int BANK_W = 5,
    parameter int ADDR_W = 15,
    parameter int ENTRY_W = 70,
    parameter int RECORD_W = 70,
    parameter int ROWS = 48,
    parameter int SLOT_ADDRESSES = 360
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               win_frame_start,
    input logic [                UNITS-1:0]   win_in_valid,
    input logic [                UNITS-1:0]   win_in_ready,
    input logic [        UNITS*RECORDS-1:0]   win_in_mask,
    input logic [UNITS*RECORDS*RECORD_W-1:0]  win_in_data,
    input logic                               win_out_valid,
    input logic                               win_out_ready,
    input logic [                    175:0]   win_out_data,
    input logic [          UNITS*BANKS-1:0]   pop,
    input logic [  UNITS*BANKS*ENTRY_W-1:0]   head_data,
    input logic [        UNITS*RECORDS-1:0]   take_mask,
    input logic [ UNITS*RECORDS*BANK_W-1:0]   take_bank,
    input logic [UNITS*RECORDS*ENTRY_W-1:0]   take_entry,
    input logic [                UNITS-1:0]   token_apply,
    input logic [                UNITS-1:0]   expected_tag,
    input logic [                      1:0]   state,
    input logic                               init_sweep,
    input logic [                BANKS-1:0]   sel_valid,
    input logic [                BANKS-1:0]   sel_clear,
    input logic [                      1:0]   sel_unit   [BANKS],
    input logic [              ENTRY_W-1:0]   sel_entry  [BANKS],
    input logic [                BANKS-1:0]   route_valid,
    input logic [                BANKS-1:0]   route_late,
    input logic [                BANKS-1:0]   route_early,
    input logic                               win_frame_closed,
    input logic                               win_discard_done,
    input logic [                     47:0]   win_sum_in,
    input logic [                     47:0]   win_sum_retired,
    input logic [                     47:0]   win_sum_late,
    input logic [                     47:0]   win_sum_early,
    input logic [                     47:0]   win_sum_discard,
    input logic [                BANKS-1:0]   op_valid,
    input logic [                BANKS-1:0]   op_clear,
    input logic [                BANKS-1:0]   op_sweep,
    input logic [               ADDR_W-1:0]   op_addr    [BANKS],
    input logic [                 ROWS-1:0]   row_written,
    input logic [                      5:0]   sweep_slot,
    input logic [                      2:0]   sweep_settle
);

  localparam int ROW_LSB = ADDR_W + 42;
  localparam int TAG_BIT = ADDR_W + 54;
  localparam logic [1:0] STATE_SWEEP = 2'd2;

  // Records of each unit and bank in the order the window took them
  logic [ENTRY_W-1:0] expected[UNITS][BANKS][$];
  int unsigned owner[int unsigned];
  logic order_error;
  logic token_error;
  logic owner_error;
  logic tag_error;
  logic accept_tag_error;
  int unsigned taken_count;
  int unsigned popped_count;
  int unsigned queued_count;
  logic cleared[UNITS];
  logic cleared_tag[UNITS];
  logic sweep_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (expected[unit, bank]) expected[unit][bank].delete();
      owner.delete();
      order_error = 1'b0;
      token_error = 1'b0;
      owner_error = 1'b0;
      tag_error = 1'b0;
      accept_tag_error = 1'b0;
      taken_count = 0;
      popped_count = 0;
      sweep_seen = 1'b0;
      foreach (cleared[unit]) cleared[unit] = 1'b0;
    end else begin
      order_error = 1'b0;
      token_error = 1'b0;
      owner_error = 1'b0;
      tag_error = 1'b0;
      accept_tag_error = 1'b0;

      // Compare each popped record with the oldest one taken for its queue
      for (int unit = 0; unit < UNITS; unit++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (pop[unit*BANKS+bank]) begin
            popped_count++;
            if (expected[unit][bank].size() == 0) begin
              order_error = 1'b1;
            end else if (expected[unit][bank].pop_front() != head_data[(unit*BANKS+bank)*ENTRY_W+:ENTRY_W]) begin
              order_error = 1'b1;
            end
          end
        end
      end

      // A token applies only behind every record of its unit
      for (int unit = 0; unit < UNITS; unit++) begin
        if (token_apply[unit]) begin
          for (int bank = 0; bank < BANKS; bank++) begin
            if (expected[unit][bank].size() != 0) token_error = 1'b1;
          end
        end
      end

      // Note the records taken this cycle
      for (int unit = 0; unit < UNITS; unit++) begin
        for (int record = 0; record < RECORDS; record++) begin
          int lane;
          lane = unit * RECORDS + record;
          if (take_mask[lane]) begin
            taken_count++;
            expected[unit][take_bank[lane*BANK_W+:BANK_W]].push_back(take_entry[lane*ENTRY_W+:ENTRY_W]);
            if (take_entry[lane*ENTRY_W+TAG_BIT] != expected_tag[unit]) accept_tag_error = 1'b1;
          end
        end
      end

      // Follow the owner row of every bank address between two clears
      for (int bank = 0; bank < BANKS; bank++) begin
        int unsigned key;
        key = (bank << 16) | sel_entry[bank][ADDR_W-1:0];
        if (route_valid[bank] && sel_clear[bank]) begin
          owner.delete(key);
        end else if (route_valid[bank]) begin
          if (owner.exists(key) && owner[key] != sel_entry[bank][ROW_LSB+:12]) owner_error = 1'b1;
          owner[key] = sel_entry[bank][ROW_LSB+:12];
        end
      end

      // Mark the frames whose clear has begun, until the unit's tag comes round again
      if (state == STATE_SWEEP && !init_sweep && !sweep_seen) begin
        for (int unit = 0; unit < UNITS; unit++) begin
          cleared[unit] = 1'b1;
          cleared_tag[unit] = ~expected_tag[unit];
        end
      end
      sweep_seen = state == STATE_SWEEP;
      for (int unit = 0; unit < UNITS; unit++) begin
        if (token_apply[unit] && expected_tag[unit] == cleared_tag[unit]) cleared[unit] = 1'b0;
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (sel_valid[bank] && !sel_clear[bank] && cleared[sel_unit[bank]] &&
            sel_entry[bank][TAG_BIT] == cleared_tag[sel_unit[bank]]) begin
          tag_error = 1'b1;
        end
      end
    end
  end

  // Follow the taken and late weight through the nine cycles of the sum adders
  localparam int SUM_LATENCY = 9;
  localparam int WEIGHT_LSB = ADDR_W + 26;
  logic [47:0] taken_weight;
  logic [47:0] late_weight;
  logic [47:0] taken_total;
  logic [47:0] late_total;
  logic [47:0] taken_delay[SUM_LATENCY-1];
  logic [47:0] late_delay[SUM_LATENCY-1];

  always_comb begin
    taken_weight = '0;
    late_weight = '0;
    for (int lane = 0; lane < UNITS * RECORDS; lane++) begin
      if (take_mask[lane]) taken_weight += take_entry[lane*ENTRY_W+WEIGHT_LSB+:16];
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (route_late[bank]) late_weight += sel_entry[bank][WEIGHT_LSB+:16];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || win_frame_start) begin
      taken_total <= '0;
      late_total <= '0;
      foreach (taken_delay[stage]) begin
        taken_delay[stage] <= '0;
        late_delay[stage] <= '0;
      end
    end else begin
      taken_total <= taken_total + taken_weight;
      late_total <= late_total + late_weight;
      taken_delay[0] <= taken_total;
      late_delay[0] <= late_total;
      for (int stage = 1; stage < SUM_LATENCY - 1; stage++) begin
        taken_delay[stage] <= taken_delay[stage-1];
        late_delay[stage] <= late_delay[stage-1];
      end
    end
  end

  a_sum_in :
  assert property (@(posedge clk) disable iff (!rst_n) win_sum_in == taken_delay[SUM_LATENCY-2])
  else $error("%m: weight in %0d, expected %0d", win_sum_in, taken_delay[SUM_LATENCY-2]);

  a_sum_late :
  assert property (@(posedge clk) disable iff (!rst_n) win_sum_late == late_delay[SUM_LATENCY-2])
  else $error("%m: late weight %0d, expected %0d", win_sum_late, late_delay[SUM_LATENCY-2]);

  always_comb begin
    queued_count = 0;
    foreach (expected[unit, bank]) queued_count += expected[unit][bank].size();
  end

  // Records of one unit to one bank leave in order, none lost or made up
  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_error)
  else $error("%m: a record left a bank queue out of order or was never taken");

  a_records_kept :
  assert property (@(posedge clk) disable iff (!rst_n) taken_count == popped_count + queued_count)
  else $error("%m: %0d records taken, %0d applied, %0d queued", taken_count, popped_count, queued_count);

  a_token_behind_records :
  assert property (@(posedge clk) disable iff (!rst_n) !token_error)
  else $error("%m: a token was applied ahead of a record of its unit");

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) (route_late & route_early) == '0 &&
                   ((route_late | route_early) & route_valid) == '0)
  else $error("%m: a record was given more than one outcome");

  // A live row keeps its slot until its retire clears it
  a_live_row_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !owner_error)
  else $error("%m: a row was accumulated onto another live row");

  // Nothing of a cleared frame reaches a bank, and records carry their unit's frame tag
  a_cleared_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_error)
  else $error("%m: a record of a cleared frame reached a bank");

  a_accept_tag :
  assert property (@(posedge clk) disable iff (!rst_n) !accept_tag_error)
  else $error("%m: a record was taken with another frame tag than its unit expects");

  // Handshakes hold until taken
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_hold
    a_input_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     win_in_valid[unit] && !win_in_ready[unit] |=> win_in_valid[unit] &&
                     $stable(win_in_mask[unit*RECORDS+:RECORDS]) &&
                     $stable(win_in_data[unit*RECORDS*RECORD_W+:RECORDS*RECORD_W]))
    else $error("%m: unit %0d changed a group before it was taken", unit);
  end

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   win_out_valid && !win_out_ready |=> win_out_valid && $stable(win_out_data))
  else $error("%m: a retired pixel changed before it was taken");

  // The weight sums balance at every frame close and at the end of every early-end clear
  a_sums_balance :
  assert property (@(posedge clk) disable iff (!rst_n) (win_frame_closed || win_discard_done) |->
                   win_sum_in == win_sum_retired + win_sum_late + win_sum_early + win_sum_discard)
  else $error("%m: weight in %0d does not balance the retired, late, early and discarded sums", win_sum_in);

  // Addresses that hold a record, counted per row slot from the bank operations alone
  logic holds[BANKS][int unsigned];
  int unsigned held[ROWS];
  logic skip_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (holds[bank]) holds[bank].delete();
      foreach (held[slot]) held[slot] = 0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        int unsigned slot;
        slot = op_addr[bank] / SLOT_ADDRESSES;
        if (op_valid[bank] && !op_clear[bank] && !op_sweep[bank]) begin
          if (!holds[bank].exists(op_addr[bank])) begin
            holds[bank][op_addr[bank]] = 1'b1;
            held[slot]++;
          end
        end else if (op_valid[bank] && holds[bank].exists(op_addr[bank])) begin
          holds[bank].delete(op_addr[bank]);
          held[slot]--;
        end
      end
    end
  end

  // The sweep passes over a slot only when nothing in it was written
  assign skip_error = state == STATE_SWEEP && !init_sweep && sweep_settle == 3'd4 &&
      !row_written[sweep_slot] && held[sweep_slot] != 0;

  a_sweep_skips_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !skip_error)
  else $error("%m: the sweep skipped row slot %0d, which holds records", sweep_slot);

  // An early end leaves the window empty
  a_discard_empties :
  assert property (@(posedge clk) disable iff (!rst_n) win_discard_done |-> held.sum() == 0)
  else $error("%m: records were left in the window after an early end");

endmodule
