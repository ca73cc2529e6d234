// Window proof harness
module amv_window_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [  4:0] panel_w,
    input logic [  5:0] panel_h,
    input logic         cfg_m2m,
    input logic [  5:0] cfg_margin,
    input logic         win_frame_start,
    input logic         win_retire_grant,
    input logic         win_discard,
    input logic [  3:0] win_in_valid,
    input logic [ 11:0] in_count,
    input logic [ 15:0] in_eor,
    input logic [ 95:0] in_row,
    input logic [111:0] in_col,
    input logic [ 31:0] in_weight,
    input logic         win_out_ready
);

  localparam int PANEL_W_MAX = 32;
  localparam int ADDR_W = 8;
  localparam int UNITS = 4;
  localparam int RECORDS = 4;
  localparam int RECORD_W = 70;
  localparam int BANKS = 32;
  localparam int ENTRY_W = ADDR_W + 55;
  localparam int WEIGHT_LSB = ADDR_W + 26;
  localparam int SUM_LATENCY = 9;

  logic [11:0] cfg_panel_w;
  logic [11:0] cfg_panel_h;
  logic [UNITS*RECORDS-1:0] win_in_mask;
  logic [UNITS*RECORDS*RECORD_W-1:0] win_in_data;
  logic [3:0] win_in_ready;
  logic win_discard_done;
  logic win_frame_done;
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

  // Small panels, rows up to 63, columns inside the panel, weights of up to 2 bits, prefix masks
  assign cfg_panel_w = {7'd0, panel_w};
  assign cfg_panel_h = {6'd0, panel_h};
  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      for (int record = 0; record < RECORDS; record++) begin
        int lane;
        lane = unit * RECORDS + record;
        win_in_mask[lane] = record < in_count[unit*3+:3];
        win_in_data[lane*RECORD_W+:RECORD_W] = {1'b0, in_eor[lane], 24'd0, in_weight[lane*2+:2], 14'd0,
                                                in_weight[lane*2+:2], 6'd0, in_row[lane*6+:6], 7'd0,
                                                in_col[lane*7+:7]};
      end
    end
  end

  amv_window #(
      .PANEL_W_MAX(PANEL_W_MAX),
      .ADDR_W     (ADDR_W)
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
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Frames: a start only between frames, a discard only inside one, and a fixed configuration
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

  logic [18:0] past_config;
  always_ff @(posedge clk) past_config <= {panel_w, panel_h, cfg_m2m, cfg_margin, frame_active};

  always_comb begin
    assume (panel_w != '0 && panel_h != '0);
    if (win_frame_start) assume (!frame_active);
    if (win_discard) assume (frame_active && !discarding);
    if (started && past_config[0]) assume ({panel_w, panel_h, cfg_m2m, cfg_margin} == past_config[18:1]);
    for (int unit = 0; unit < UNITS; unit++) begin
      assume (in_count[unit*3+:3] <= RECORDS);
      if (win_in_valid[unit]) assume (in_count[unit*3+:3] != 0);
      for (int record = 0; record < RECORDS; record++) begin
        assume (in_col[(unit*RECORDS+record)*7+:7] < 3 * panel_w);
        if (record + 1 < in_count[unit*3+:3]) assume (!in_eor[unit*RECORDS+record]);
      end
    end
  end

  // Units hold a group until it is taken
  logic [3:0] past_wait;
  logic [267:0] past_group;
  always_ff @(posedge clk) begin
    past_wait <= win_in_valid & ~win_in_ready;
    past_group <= {in_count, in_eor, in_row, in_col, in_weight};
  end

  always_comb begin
    if (started) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        if (past_wait[unit]) begin
          assume (win_in_valid[unit]);
          assume (in_count[unit*3+:3] == past_group[256+unit*3+:3]);
          for (int record = 0; record < RECORDS; record++) begin
            int lane;
            lane = unit * RECORDS + record;
            assume (in_eor[lane] == past_group[240+lane]);
            assume (in_row[lane*6+:6] == past_group[144+lane*6+:6]);
            assume (in_col[lane*7+:7] == past_group[32+lane*7+:7]);
            assume (in_weight[lane*2+:2] == past_group[lane*2+:2]);
          end
        end
      end
    end
  end

`ifdef OWNERSHIP
  // Watch one bank address: it must hold the sums of one row between two clears
  logic [4:0] watch_bank;
  logic [ADDR_W-1:0] watch_addr;
  always_ff @(posedge clk) begin
    watch_bank <= watch_bank;
    watch_addr <= watch_addr;
  end

  logic watch_add;
  logic watch_clear;
  logic [11:0] watch_row;
  assign watch_add = dut.route_valid[watch_bank] && !dut.sel_clear[watch_bank] &&
      dut.sel_entry[watch_bank][ADDR_W-1:0] == watch_addr;
  assign watch_clear = dut.route_valid[watch_bank] && dut.sel_clear[watch_bank] &&
      dut.sel_entry[watch_bank][ADDR_W-1:0] == watch_addr;
  assign watch_row = dut.sel_entry[watch_bank][ADDR_W+42+:12];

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
  logic [15:0] taken_count;
  logic [15:0] popped_count;
  logic [15:0] queued_count;

  // Sum the levels of the 128 bank queues
  logic [15:0] level_sum[UNITS*BANKS+1];
  assign level_sum[0] = '0;
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign level_sum[unit*BANKS+bank+1] = level_sum[unit*BANKS+bank] +
          16'(dut.g_port[unit].u_port.g_queue[bank].u_queue.count);
    end
  end
  assign queued_count = level_sum[UNITS*BANKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count <= '0;
      popped_count <= '0;
    end else begin
      taken_count <= taken_count + 16'($countones(dut.take_mask));
      popped_count <= popped_count + 16'($countones(dut.pop));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_records_kept : assert (taken_count == popped_count + queued_count);
      p_one_outcome : assert ((dut.route_late & dut.route_early) == '0 &&
                              ((dut.route_late | dut.route_early) & dut.route_valid) == '0);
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
    for (int lane = 0; lane < UNITS * RECORDS; lane++) begin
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
