// Video stream input
module amv_stream_in (
    clk,
    rst_n,
    cfg_view_w,
    cfg_view_h,
    si_frame_allow,
    si_frame_keep,
    vin_tdata,
    vin_tuser,
    vin_tlast,
    vin_tvalid,
    vin_tready,
    si_valid,
    si_ready,
    si_data,
    si_sof,
    si_eol,
    si_frame_start,
    si_frame_end,
    si_truncated,
    si_frame_abort,
    si_sof_wait
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"

  localparam integer LINE_X_W = AMV_VIEW_X_W + 1;
  localparam integer IN_W = AMV_VID_DATA_W + 2;
  localparam integer OUT_W = AMV_VID_DATA_W + 2;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_ADDR_W = 2;

  localparam [1:0] ST_WAIT = 2'd0;
  localparam [1:0] ST_LINE = 2'd1;
  localparam [1:0] ST_CROP = 2'd2;
  localparam [1:0] ST_PAD = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [AMV_VIEW_X_W-1:0] cfg_view_w;
  input wire [AMV_VIEW_Y_W-1:0] cfg_view_h;
  input wire si_frame_allow;
  input wire si_frame_keep;

  // AXI4-Stream slave
  input wire [AMV_VID_DATA_W-1:0] vin_tdata;
  input wire vin_tuser;
  input wire vin_tlast;
  input wire vin_tvalid;
  output wire vin_tready;

  // Frame stream
  output wire si_valid;
  input wire si_ready;
  output wire [AMV_VID_DATA_W-1:0] si_data;
  output wire si_sof;
  output wire si_eol;

  // Frame events
  output reg si_frame_start;
  output reg si_frame_end;
  output reg si_truncated;
  output reg si_frame_abort;
  output wire si_sof_wait;

  reg [1:0] state;
  reg [LINE_X_W-1:0] last_x;
  reg [AMV_VIEW_Y_W-1:0] last_y;
  reg [LINE_X_W-1:0] pix_x;
  reg [AMV_VIEW_Y_W-1:0] pix_y;
  reg synced;
  reg late;
  reg truncated;
  reg frame_over;

  wire in_valid;
  wire in_ready;
  wire [AMV_VID_DATA_W-1:0] in_data;
  wire in_user;
  wire in_last;
  wire room;
  wire start_ok;
  wire take;
  wire emit;
  wire emit_sof;
  wire [AMV_VID_DATA_W-1:0] emit_data;
  wire line_end;
  wire frame_end;
  wire long_line;
  wire short_line;
  // Level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OUT_ADDR_W:0] out_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the port so that tready comes from a flop. The slice also holds tready low in reset.
  amv_reg_slice #(
      .WIDTH(IN_W)
  ) u_in_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vin_tvalid),
      .in_ready (vin_tready),
      .in_data  ({vin_tlast, vin_tuser, vin_tdata}),
      .out_valid(in_valid),
      .out_ready(in_ready),
      .out_data ({in_last, in_user, in_data})
  );

  // Take a pixel when its outcome can be taken
  assign start_ok = si_frame_allow & room;

  assign in_ready = (state == ST_WAIT) ? (~in_user | start_ok) :
                    (state == ST_LINE) ? (~in_user & room) :
                    (state == ST_CROP) ? ~in_user :
                    1'b0;

  assign take = in_valid & in_ready;

  // Pixels that enter the frame stream
  assign emit = ((state == ST_WAIT) & take & in_user & si_frame_keep) |
                ((state == ST_LINE) & take) | ((state == ST_PAD) & room);
  assign emit_sof = (state == ST_WAIT);
  assign emit_data = (state == ST_PAD) ? {AMV_VID_DATA_W{1'b0}} : in_data;
  assign line_end = (pix_x == last_x);
  assign frame_end = line_end & (pix_y == last_y);
  assign long_line = (state != ST_PAD) & line_end & ~in_last;
  assign short_line = (state != ST_PAD) & ~line_end & in_last;

  // Frame settings, sampled at the start of frame
  always @(posedge clk) begin
    if ((state == ST_WAIT) & take & in_user) begin
      last_x <= {cfg_view_w, 1'b0} - 1'b1;
      last_y <= cfg_view_h - 1'b1;
    end
  end

  // Line and frame state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_WAIT;
      pix_x <= {LINE_X_W{1'b0}};
      pix_y <= {AMV_VIEW_Y_W{1'b0}};
      synced <= 1'b0;
      late <= 1'b0;
      truncated <= 1'b0;
      frame_over <= 1'b0;
    end else begin
      case (state)
        ST_WAIT: begin
          if (take & in_user & ~si_frame_keep) begin
            synced <= 1'b0;
            late   <= 1'b0;
          end else if (take & in_user) begin
            synced <= 1'b1;
            late <= 1'b0;
            truncated <= late;
            frame_over <= 1'b0;
            pix_x <= {{(LINE_X_W - 1) {1'b0}}, 1'b1};
            pix_y <= {AMV_VIEW_Y_W{1'b0}};
            if (in_last) begin
              state <= ST_PAD;
              truncated <= 1'b1;
            end else begin
              state <= ST_LINE;
            end
          end else if (take & synced) begin
            late <= 1'b1;
          end
        end

        // An early start of frame ends the frame where it is and waits for its own slot
        ST_LINE: begin
          if (in_valid & in_user) begin
            state <= ST_WAIT;
          end else if (take) begin
            pix_x <= line_end ? {LINE_X_W{1'b0}} : pix_x + 1'b1;
            if (line_end) begin
              pix_y <= pix_y + 1'b1;
            end
            if (long_line) begin
              state <= ST_CROP;
              truncated <= 1'b1;
              frame_over <= frame_end;
            end else if (short_line) begin
              state <= ST_PAD;
              truncated <= 1'b1;
            end else if (frame_end) begin
              state <= ST_WAIT;
            end
          end
        end

        ST_CROP: begin
          if (in_valid & in_user) begin
            state <= frame_over ? ST_WAIT : ST_LINE;
          end else if (take & in_last) begin
            state <= frame_over ? ST_WAIT : ST_LINE;
          end
        end

        default: begin
          if (room) begin
            pix_x <= line_end ? {LINE_X_W{1'b0}} : pix_x + 1'b1;
            if (line_end) begin
              pix_y <= pix_y + 1'b1;
              state <= frame_end ? ST_WAIT : ST_LINE;
            end
          end
        end
      endcase
    end
  end

  // Frame events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      si_frame_start <= 1'b0;
      si_frame_end   <= 1'b0;
      si_truncated   <= 1'b0;
      si_frame_abort <= 1'b0;
    end else begin
      si_frame_start <= (state == ST_WAIT) & take & in_user;
      si_frame_end   <= emit & (state != ST_WAIT) & frame_end;
      si_truncated   <= truncated | long_line | short_line;
      si_frame_abort <= (state == ST_LINE) & in_valid & in_user;
    end
  end

  // A start of frame waits at the input
  assign si_sof_wait = (state == ST_WAIT) & in_valid & in_user;

  // Output buffer
  amv_sync_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (room),
      .in_data  ({emit_sof, (state != ST_WAIT) & line_end, emit_data}),
      .out_valid(si_valid),
      .out_ready(si_ready),
      .out_data ({si_sof, si_eol, si_data}),
      .level    (out_level)
  );

endmodule
