// Binner checker
module amv_binner_checker #(
    parameter int REC_W = 66,
    parameter int ADDR_W = 40,
    parameter int DATA_W = 256,
    parameter int OFFSET_W = 8,
    parameter int WIN_ADDR_W = 12,
    parameter int WIN_LATENCY = 5
) (
    input logic                clk,
    input logic                rst_n,
    input logic                bin_start_allowed,
    input logic                match_valid,
    input logic                match_ready,
    input logic [   REC_W-1:0] match_data,
    input logic                aw_valid,
    input logic                aw_ready,
    input logic [  ADDR_W-1:0] aw_addr,
    input logic [         7:0] aw_len,
    input logic                w_valid,
    input logic                w_ready,
    input logic [  DATA_W-1:0] w_data,
    input logic [DATA_W/8-1:0] w_strb,
    input logic                b_valid,
    input logic                bin_done,
    input logic                bin_dropped,
    input logic                valid_s4,
    input logic                mark_s4,
    input logic [OFFSET_W-1:0] row_offset_s4,
    input logic                win_rd_en,
    input logic [WIN_ADDR_W-1:0] win_rd_addr,
    input logic                win_rd_valid,
    input logic [  DATA_W-1:0] win_rd_data,
    input logic                win_wr_en,
    input logic [WIN_ADDR_W-1:0] win_wr_addr,
    input logic [  DATA_W-1:0] win_wr_data
);

  logic [DATA_W-1:0] window[logic [WIN_ADDR_W-1:0]];
  logic [DATA_W:0] window_expected[$];
  int unsigned since_reset;

  int unsigned addresses;
  int unsigned beats;
  int unsigned responses;

  // Count handshakes on the three channels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addresses <= 0;
      beats <= 0;
      responses <= 0;
    end else begin
      addresses <= addresses + (aw_valid && aw_ready);
      beats <= beats + (w_valid && w_ready);
      responses <= responses + b_valid;
    end
  end

  // Hold every stream until taken
  amv_valid_ready_checker #(
      .WIDTH(REC_W)
  ) u_match (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(match_valid),
      .ready(match_ready),
      .data (match_data)
  );

  amv_valid_ready_checker #(
      .WIDTH(ADDR_W + 8)
  ) u_aw (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(aw_valid),
      .ready(aw_ready),
      .data ({aw_len, aw_addr})
  );

  amv_valid_ready_checker #(
      .WIDTH(DATA_W + DATA_W / 8)
  ) u_w (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(w_valid),
      .ready(w_ready),
      .data ({w_strb, w_data})
  );

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !match_ready)
  else $error("%m: match taken during reset");

  // Single whole-word bursts
  a_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> aw_len == 8'd0 && aw_addr[4:0] == 5'd0)
  else $error("%m: burst of %0d beats at %h", aw_len + 1, aw_addr);

  a_full_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> &w_strb)
  else $error("%m: partial write strobe %h", w_strb);

  // Never write a set while its solve reads it
  a_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(aw_valid) |-> bin_start_allowed)
  else $error("%m: write requested while the bin set is busy");

  a_write_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid && aw_ready |-> bin_start_allowed)
  else $error("%m: write taken while the bin set is busy");

  // Data follows its address, responses follow their data
  a_data_after_address :
  assert property (@(posedge clk) disable iff (!rst_n) beats <= addresses)
  else $error("%m: %0d data beats for %0d addresses", beats, addresses);

  a_response_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> responses < beats)
  else $error("%m: write response without a write");

  // Done only when every write has its response
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n) bin_done |-> responses == addresses && !aw_valid && !w_valid)
  else $error("%m: done with %0d of %0d responses", responses, addresses);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bin_done |=> !bin_done)
  else $error("%m: done held for two cycles");

  // A match never falls into a row that was written already
  a_row_open :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s4 && !mark_s4 |-> !row_offset_s4[OFFSET_W-1])
  else $error("%m: match below the last marker's bound");

  // Check the window's returns from a full loop after a reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else begin
      if (since_reset < WIN_LATENCY) begin
        since_reset <= since_reset + 1;
      end
    end
  end

  a_window_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= WIN_LATENCY |-> win_rd_valid == $past(win_rd_en, WIN_LATENCY))
  else $error("%m: window return off its latency");

  // Every window read returns the last word written to its cell
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // Writes in flight are lost in a reset, and the binner takes no stored
      // word written before it
      window_expected.delete();
      window.delete();
    end else begin
      if (win_rd_valid && since_reset >= WIN_LATENCY) begin
        if (window_expected.size() == 0) begin
          $error("%m: window return without a read");
        end else begin
          logic [DATA_W:0] head;
          head = window_expected.pop_front();
          if (head[DATA_W] && win_rd_data !== head[DATA_W-1:0]) begin
            $error("%m: window read returned a word that was not the last one written");
          end
        end
      end
      if (win_rd_en) begin
        window_expected.push_back(window.exists(win_rd_addr) ? {1'b1, window[win_rd_addr]} : '0);
      end
      if (win_wr_en) begin
        window[win_wr_addr] = win_wr_data;
      end
    end
  end

  a_drop_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({bin_done, bin_dropped}))
  else $error("%m: unknown done or drop pulse");

endmodule
