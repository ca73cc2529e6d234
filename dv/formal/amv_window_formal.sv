// Window proof harness
module amv_window_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] panel_w,
    input logic [ 2:0] panel_h,
    input logic        cfg_m2m,
    input logic [ 1:0] margin,
    input logic        win_frame_start,
    input logic        win_retire_grant,
    input logic        win_discard,
    input logic [ 1:0] win_in_valid,
    input logic [ 3:0] in_count,
    input logic [ 3:0] in_eor,
    input logic [11:0] in_row,
    input logic [15:0] in_col,
    input logic [ 7:0] in_weight,
    input logic [ 3:0] in_mark,
    input logic        watch_unit,
    input logic [ 1:0] watch_bank,
    input logic [ 2:0] watch_addr,
    input logic        win_out_ready
);

  // Two units of two records on four banks, two rows of three words a bank, two-entry queues
  localparam int PANEL_W_MAX = 4;
  localparam int ADDR_W = 3;
  localparam int UNITS = 2;
  localparam int RECORDS = 2;
  localparam int BANKS = 4;
  localparam int ROWS = 2;
  localparam int QUEUE_DEPTH = 2;
  localparam int RETIRE_DEPTH = 2;
  localparam int RECORD_W = 70;
  localparam int ENTRY_W = ADDR_W + 55;
  localparam int VALUE_LSB = ADDR_W;
  localparam int WEIGHT_LSB = ADDR_W + 26;
  localparam int ROW_LSB = ADDR_W + 42;
  localparam int SUM_LATENCY = 9;
  localparam int LANES = UNITS * RECORDS;

  logic [11:0] cfg_panel_w;
  logic [11:0] cfg_panel_h;
  logic [5:0] cfg_margin;
  logic [LANES-1:0] win_in_mask;
  logic [LANES*RECORD_W-1:0] win_in_data;
  logic [UNITS-1:0] win_in_ready;
  logic win_discard_done;
  logic win_frame_done;
  logic win_frame_closed;
  logic [11:0] win_retire_row;
  logic win_out_wait;
  logic win_out_valid;
  logic [175:0] win_out_data;
  logic [47:0] win_sum_in;
  logic [47:0] win_sum_retired;
  logic [47:0] win_sum_late;
  logic [47:0] win_sum_early;
  logic [47:0] win_sum_discard;
  logic [31:0] win_count_late;
  logic [31:0] win_count_early;
  logic [11:0] lane_row[LANES];

  // Build the records: row 7 stands for the frame-end row, weights of up to 2 bits
  assign cfg_panel_w = {9'd0, panel_w};
  assign cfg_panel_h = {9'd0, panel_h};
  assign cfg_margin = {4'd0, margin};
  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      for (int record = 0; record < RECORDS; record++) begin
        int lane;
        lane = unit * RECORDS + record;
        lane_row[lane] = in_row[lane*3+:3] == 3'd7 ? 12'd4095 : {9'd0, in_row[lane*3+:3]};
        win_in_mask[lane] = record < in_count[unit*2+:2];
        win_in_data[lane*RECORD_W+:RECORD_W] = {1'b0, in_eor[lane], 25'd0, in_mark[lane], 14'd0,
                                                in_weight[lane*2+:2], lane_row[lane], 10'd0,
                                                in_col[lane*4+:4]};
      end
    end
  end

  amv_window #(
      .PANEL_W_MAX (PANEL_W_MAX),
      .ADDR_W      (ADDR_W),
      .UNITS       (UNITS),
      .RECORDS     (RECORDS),
      .BANKS       (BANKS),
      .ROWS        (ROWS),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .QUEUE_PTR_W (1),
      .RETIRE_DEPTH(RETIRE_DEPTH),
      .RETIRE_PTR_W(1)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_panel_w     (cfg_panel_w),
      .cfg_panel_h     (cfg_panel_h),
      .cfg_m2m         (cfg_m2m),
      .cfg_margin      (cfg_margin),
      .win_frame_start (win_frame_start),
      .win_retire_grant(win_retire_grant),
      .win_discard     (win_discard),
      .win_discard_done(win_discard_done),
      .win_frame_done  (win_frame_done),
      .win_frame_closed(win_frame_closed),
      .win_retire_row  (win_retire_row),
      .win_out_wait    (win_out_wait),
      .win_in_valid    (win_in_valid),
      .win_in_ready    (win_in_ready),
      .win_in_mask     (win_in_mask),
      .win_in_data     (win_in_data),
      .win_out_valid   (win_out_valid),
      .win_out_ready   (win_out_ready),
      .win_out_data    (win_out_data),
      .win_sum_in      (win_sum_in),
      .win_sum_retired (win_sum_retired),
      .win_sum_late    (win_sum_late),
      .win_sum_early   (win_sum_early),
      .win_sum_discard (win_sum_discard),
      .win_count_late  (win_count_late),
      .win_count_early (win_count_early)
  );

  // Start in reset, then run
  `include "amv_formal_reset.svh"
  `AMV_FORMAL_RESET_ONCE

  // Frames: a start only between frames, a discard only inside one, and a fixed configuration.
  // Units send records inside a frame only, so that every column lies in the frame's panel.
  logic frame_active;
  logic discarding;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active <= 1'b0;
      discarding <= 1'b0;
    end else begin
      if (win_frame_start) frame_active <= 1'b1;
      if (win_discard) discarding <= 1'b1;
      if (win_frame_done || win_discard_done) begin
        frame_active <= 1'b0;
        discarding <= 1'b0;
      end
    end
  end

  logic [9:0] past_config;
  always_ff @(posedge clk) past_config <= {panel_w, panel_h, cfg_m2m, margin, frame_active};

  always_comb begin
    assume (panel_w != '0 && panel_w <= PANEL_W_MAX && panel_h != '0);
    if (win_frame_start) assume (!frame_active);
    if (win_discard) assume (frame_active && !discarding);
    if (started && past_config[0]) assume ({panel_w, panel_h, cfg_m2m, margin} == past_config[9:1]);
    for (int unit = 0; unit < UNITS; unit++) begin
      assume (in_count[unit*2+:2] <= RECORDS);
      if (win_in_valid[unit]) assume (in_count[unit*2+:2] != 0 && frame_active);
      for (int record = 0; record < RECORDS; record++) begin
        assume (in_col[(unit*RECORDS+record)*4+:4] < 3 * panel_w);
        if (record + 1 < in_count[unit*2+:2]) assume (!in_eor[unit*RECORDS+record]);
      end
    end
  end

  // Units hold a group until it is taken
  logic [UNITS-1:0] past_wait;
  logic [47:0] past_group;
  always_ff @(posedge clk) begin
    past_wait <= win_in_valid & ~win_in_ready;
    past_group <= {in_count, in_eor, in_row, in_col, in_weight, in_mark};
  end

  always_comb begin
    if (started) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        if (past_wait[unit]) begin
          assume (win_in_valid[unit]);
          assume (in_count[unit*2+:2] == past_group[44+unit*2+:2]);
          for (int record = 0; record < RECORDS; record++) begin
            int lane;
            lane = unit * RECORDS + record;
            assume (in_eor[lane] == past_group[40+lane]);
            assume (in_row[lane*3+:3] == past_group[28+lane*3+:3]);
            assume (in_col[lane*4+:4] == past_group[12+lane*4+:4]);
            assume (in_weight[lane*2+:2] == past_group[4+lane*2+:2]);
            assume (in_mark[lane] == past_group[lane]);
          end
        end
      end
    end
  end

`ifdef QUEUES
  // Strengthening invariants of the induction: the level, flags and pointers of every bank
  // queue agree
  localparam int SLICE_LANE_W = 1 + 2 + 2 + ENTRY_W;
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_queue_unit
    // A group in the input slice carries the places that the port counted for it
    logic [RECORDS+RECORDS*SLICE_LANE_W-1:0] slice_words[2];
    logic slice_valid[2];
    logic place_bad;
    assign slice_words[0] = dut.g_port[unit].u_port.u_slice.main_data;
    assign slice_words[1] = dut.g_port[unit].u_port.u_slice.skid_data;
    assign slice_valid[0] = dut.g_port[unit].u_port.u_slice.main_valid;
    assign slice_valid[1] = dut.g_port[unit].u_port.u_slice.skid_valid;
    always_comb begin
      place_bad = 1'b0;
      for (int word = 0; word < 2; word++) begin
        for (int record = 0; record < RECORDS; record++) begin
          logic [1:0] place;
          place = '0;
          for (int other = 0; other < record; other++) begin
            if (!slice_words[word][other*SLICE_LANE_W+SLICE_LANE_W-1] &&
                slice_words[word][other*SLICE_LANE_W+ENTRY_W+2+:2] ==
                slice_words[word][record*SLICE_LANE_W+ENTRY_W+2+:2]) begin
              place = place + 1'b1;
            end
          end
          if (slice_valid[word] && slice_words[word][record*SLICE_LANE_W+ENTRY_W+:2] != place) place_bad = 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n) p_slice_places : assert (!place_bad);
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_queue_bank
      logic [1:0] level;
      assign level = 2'(dut.g_port[unit].u_port.g_queue[bank].u_queue.count);
      always_comb begin
        if (rst_n) begin
          p_queue_kept : assert (dut.g_port[unit].u_port.g_queue[bank].u_queue.count <= QUEUE_DEPTH &&
                                 dut.g_port[unit].u_port.g_queue[bank].u_queue.empty == (level == 0) &&
                                 dut.g_port[unit].u_port.g_queue[bank].u_queue.space == {level == 0, level <= 1} &&
                                 dut.g_port[unit].u_port.g_queue[bank].u_queue.write_ptr ==
                                 (dut.g_port[unit].u_port.g_queue[bank].u_queue.read_ptr ^ level[0]));
        end
      end
    end
  end
`endif

`ifdef OWNERSHIP
  // Watch one bank address, chosen by the prover and held: it must hold the sums of one row
  // between two clears
  logic [4:0] past_watch;
  always_ff @(posedge clk) past_watch <= {watch_bank, watch_addr};
  always_comb if (started) assume ({watch_bank, watch_addr} == past_watch);

  logic watch_add;
  logic watch_clear;
  logic [11:0] watch_row;
  assign watch_add = dut.route_valid[watch_bank] && !dut.sel_clear[watch_bank] &&
      dut.sel_entry[watch_bank][ADDR_W-1:0] == watch_addr;
  assign watch_clear = dut.route_valid[watch_bank] && dut.sel_clear[watch_bank] &&
      dut.sel_entry[watch_bank][ADDR_W-1:0] == watch_addr;
  assign watch_row = dut.sel_entry[watch_bank][ROW_LSB+:12];

  logic owner_valid;
  logic [11:0] owner_row;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid <= 1'b0;
    end else if (watch_clear) begin
      owner_valid <= 1'b0;
    end else if (watch_add) begin
      owner_valid <= 1'b1;
      owner_row <= watch_row;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_live_row_kept : assert (!(watch_add && owner_valid) || owner_row == watch_row);
    end
  end
`elsif RECORDS
  // Count the records taken and applied
  logic [7:0] taken_count;
  logic [7:0] popped_count;

  logic [7:0] level_sum[UNITS*BANKS+1];
  assign level_sum[0] = '0;
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign level_sum[unit*BANKS+bank+1] = level_sum[unit*BANKS+bank] +
          8'(dut.g_port[unit].u_port.g_queue[bank].u_queue.count);

    end
  end

  // Count the records each unit hands to the bank queues and those its banks select
  logic [3:0] unit_taken[UNITS];
  logic [3:0] unit_popped[UNITS];
  logic [3:0] unit_queued[UNITS];
  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      unit_queued[unit] = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        unit_queued[unit] += 4'(level_sum[unit*BANKS+bank+1] - level_sum[unit*BANKS+bank]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count <= '0;
      popped_count <= '0;
      for (int unit = 0; unit < UNITS; unit++) begin
        unit_taken[unit] <= '0;
        unit_popped[unit] <= '0;
      end
    end else begin
      taken_count <= taken_count + 8'($countones(dut.take_mask));
      popped_count <= popped_count + 8'($countones(dut.pop));
      for (int unit = 0; unit < UNITS; unit++) begin
        unit_taken[unit] <= unit_taken[unit] + 4'($countones(dut.take_mask[unit*RECORDS+:RECORDS]));
        unit_popped[unit] <= unit_popped[unit] + 4'($countones(dut.pop[unit*BANKS+:BANKS]));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      p_records_kept : assert (taken_count == popped_count + level_sum[UNITS*BANKS]);
      p_one_outcome : assert ((dut.route_late & dut.route_early) == '0 &&
                              ((dut.route_late | dut.route_early) & dut.route_valid) == '0);
      p_unit_queued : assert (unit_taken[0] - unit_popped[0] == unit_queued[0] &&
                              unit_taken[1] - unit_popped[1] == unit_queued[1]);
      p_token_behind : assert ((dut.token_apply & ~{unit_taken[1] == unit_popped[1],
                                                    unit_taken[0] == unit_popped[0]}) == 2'b00);
    end
  end
`elsif ORDER
  // Watch one unit and one bank, and one marked record among those the unit sends that bank
  logic [2:0] past_watch;
  always_ff @(posedge clk) past_watch <= {watch_unit, watch_bank};
  always_comb if (started) assume ({watch_unit, watch_bank} == past_watch);

  logic [3:0] sent_count;
  logic [3:0] sent_before;
  logic [3:0] selected_count;
  logic [3:0] sent_now;
  logic mark_sent;
  logic mark_now;

  // Number the records of the watched pair as the unit hands them over
  always_comb begin
    sent_now = '0;
    mark_now = 1'b0;
    sent_before = sent_count;
    for (int record = 0; record < RECORDS; record++) begin
      int lane;
      lane = 32'(watch_unit) * RECORDS + record;
      if (win_in_valid[watch_unit] && win_in_ready[watch_unit] && win_in_mask[lane] && !in_eor[lane] &&
          in_col[lane*4+:2] == watch_bank) begin
        if (in_mark[lane]) begin
          mark_now = 1'b1;
          sent_before = sent_count + sent_now;
        end
        sent_now = sent_now + 1'b1;
      end
    end
  end

  // Mark at most one record, and only one of the watched pair
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (in_mark[lane]) begin
        assume (!mark_sent && lane / RECORDS == 32'(watch_unit) && !in_eor[lane] &&
                in_col[lane*4+:2] == watch_bank);
        for (int other = 0; other < LANES; other++) begin
          if (other != lane) assume (!in_mark[other]);
        end
      end
    end
  end

  logic [3:0] mark_position;
  logic watch_selected;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_count <= '0;
      selected_count <= '0;
      mark_sent <= 1'b0;
      mark_position <= '0;
    end else begin
      sent_count <= sent_count + sent_now;
      if (mark_now) begin
        mark_sent <= 1'b1;
        mark_position <= sent_before;
      end
      if (watch_selected) selected_count <= selected_count + 1'b1;
    end
  end

  logic mark_selected;
  assign watch_selected = dut.sel_valid[watch_bank] && !dut.sel_clear[watch_bank] &&
      dut.sel_unit[watch_bank] == watch_unit;
  assign mark_selected = watch_selected && dut.sel_entry[watch_bank][VALUE_LSB];

  always_comb begin
    if (rst_n) begin
      p_bank_order : assert (!mark_selected || (mark_sent && selected_count == mark_position));
    end
  end
`else
  // Follow the sums of taken and late weight
  logic [47:0] taken_weight;
  logic [47:0] late_weight;
  logic [47:0] taken_total;
  logic [47:0] late_total;
  logic [47:0] taken_delay[SUM_LATENCY-1];
  logic [47:0] late_delay[SUM_LATENCY-1];

  always_comb begin
    taken_weight = '0;
    late_weight = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (dut.take_mask[lane]) taken_weight += dut.take_entry[lane*ENTRY_W+WEIGHT_LSB+:16];
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (dut.route_late[bank]) late_weight += dut.sel_entry[bank][WEIGHT_LSB+:16];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_total <= '0;
      late_total <= '0;
      for (int stage = 0; stage < SUM_LATENCY - 1; stage++) begin
        taken_delay[stage] <= '0;
        late_delay[stage] <= '0;
      end
    end else if (win_frame_start) begin
      taken_total <= '0;
      late_total <= '0;
      for (int stage = 0; stage < SUM_LATENCY - 1; stage++) begin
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

  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_sum_in : assert (win_sum_in == taken_delay[SUM_LATENCY-2]);
      p_sum_late : assert (win_sum_late == late_delay[SUM_LATENCY-2]);
    end
  end
`endif

endmodule
