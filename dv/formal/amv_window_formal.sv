// Window proof harness
module amv_window_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] panel_w,
    input logic [ 7:0] panel_h,
    input logic        cfg_m2m,
    input logic [ 5:0] cfg_margin,
    input logic        win_frame_start,
    input logic        win_retire_grant,
    input logic        win_discard,
    input logic [ 3:0] win_in_valid,
    input logic [ 3:0] in_eor,
    input logic [31:0] in_row,
    input logic [23:0] in_col,
    input logic [15:0] in_weight,
    input logic        win_out_ready
);

  localparam int PANEL_W_MAX = 16;
  localparam int ADDR_W = 10;
  localparam int UNITS = 4;
  localparam int RECORD_W = 69;

  logic [11:0] cfg_panel_w;
  logic [11:0] cfg_panel_h;
  logic [275:0] win_in_data;
  logic [3:0] win_in_ready;
  logic win_discard_done;
  logic win_frame_done;
  logic [11:0] win_retire_row;
  logic win_out_valid;
  logic [175:0] win_out_data;
  logic [47:0] win_sum_in;
  logic [47:0] win_sum_retired;
  logic [47:0] win_sum_late;
  logic [47:0] win_sum_early;
  logic [47:0] win_sum_discard;
  logic [31:0] win_count_late;
  logic [31:0] win_count_early;

  // Small panels, rows up to 255 and columns inside the panel, weights of up to 4 bits
  assign cfg_panel_w = {8'd0, panel_w};
  assign cfg_panel_h = {4'd0, panel_h};
  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      win_in_data[unit*RECORD_W+:RECORD_W] = {in_eor[unit], 22'd0, in_weight[unit*4+:4], 12'd0,
                                              in_weight[unit*4+:4], 4'd0, in_row[unit*8+:8],
                                              8'd0, in_col[unit*6+:6]};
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
      .win_in_valid    (win_in_valid),
      .win_in_ready    (win_in_ready),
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

  logic [20:0] past_config;
  always_ff @(posedge clk) past_config <= {panel_w, panel_h, cfg_m2m, cfg_margin, frame_active};

  always_comb begin
    assume (panel_w != '0 && panel_h != '0);
    if (win_frame_start) assume (!frame_active);
    if (win_discard) assume (frame_active && !discarding);
    if (started && past_config[0]) assume ({panel_w, panel_h, cfg_m2m, cfg_margin} == past_config[20:1]);
    for (int unit = 0; unit < UNITS; unit++) begin
      assume (in_col[unit*6+:6] < 3 * panel_w);
    end
  end

  // Units hold a record until it is taken
  logic [3:0] past_wait;
  logic [83:0] past_record;
  always_ff @(posedge clk) begin
    past_wait <= win_in_valid & ~win_in_ready;
    past_record <= {in_eor, in_row, in_col, in_weight};
  end

  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      if (started && past_wait[unit]) begin
        assume (win_in_valid[unit]);
        assume (in_eor[unit] == past_record[80+unit]);
        assume (in_row[unit*8+:8] == past_record[48+unit*8+:8]);
        assume (in_col[unit*6+:6] == past_record[24+unit*6+:6]);
        assume (in_weight[unit*4+:4] == past_record[unit*4+:4]);
      end
    end
  end

  // Watch one bank address: it must hold the sums of one row between two clears
  logic [3:0] watch_bank;
  logic [ADDR_W-1:0] watch_addr;
  always_ff @(posedge clk) begin
    watch_bank <= watch_bank;
    watch_addr <= watch_addr;
  end

  logic watch_add;
  logic [11:0] watch_row;
  logic watch_clear;
  always_comb begin
    watch_add = 1'b0;
    watch_row = '0;
    for (int unit = 0; unit < UNITS; unit++) begin
      if (dut.unit_take[unit] && !dut.unit_record[unit][RECORD_W-1] && !dut.unit_late[unit] &&
          !dut.unit_early[unit] && dut.unit_record[unit][3:0] == watch_bank &&
          dut.unit_addr[unit] == watch_addr) begin
        watch_add = 1'b1;
        watch_row = dut.unit_record[unit][25:14];
      end
    end
    watch_clear = dut.route_valid[watch_bank] && dut.route_clear[watch_bank] &&
                  dut.route_addr[watch_bank] == watch_addr;
  end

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

  // Weight of the contributions routed to the banks this cycle
  logic [47:0] routed_weight;
  always_comb begin
    routed_weight = '0;
    for (int bank = 0; bank < 16; bank++) begin
      if (dut.route_valid[bank] && !dut.route_clear[bank]) routed_weight = routed_weight + dut.route_weight[bank];
    end
  end

  // Follow the window's two sum stages
  logic [47:0] routed_weight_s1;
  logic [47:0] routed_weight_s2;
  logic [47:0] accumulated;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      routed_weight_s1 <= '0;
      routed_weight_s2 <= '0;
      accumulated <= '0;
    end else if (win_frame_start) begin
      routed_weight_s1 <= '0;
      routed_weight_s2 <= '0;
      accumulated <= '0;
    end else begin
      routed_weight_s1 <= routed_weight;
      routed_weight_s2 <= routed_weight_s1;
      accumulated <= accumulated + routed_weight_s2;
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
`ifdef OWNERSHIP
      p_live_row_kept : assert (!(watch_add && owner_valid) || owner_row == watch_row);
      p_not_mid_clear : assert (!(watch_add && watch_clear));
`else
      p_taken_once : assert (48'(dut.taken_weight) == 48'(dut.late_weight) + 48'(dut.early_weight) + routed_weight_s1);
      p_sums_split : assert (win_sum_in == win_sum_late + win_sum_early + accumulated);
`endif
    end
  end

endmodule
