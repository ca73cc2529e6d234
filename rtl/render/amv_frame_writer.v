// Output frame writer
module amv_frame_writer (
    clk,
    rst_n,
    fw_start,
    fw_addr,
    fw_stride,
    fw_panel_w,
    fw_panel_h,
    fw_in_valid,
    fw_in_ready,
    fw_in_data,
    fw_in_sof,
    fw_in_eol,
    aw_valid,
    aw_ready,
    aw_addr,
    aw_len,
    w_valid,
    w_ready,
    w_data,
    w_strb,
    b_valid,
    b_resp,
    fw_done,
    fw_error
);

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_if.vh"
  `include "amv_regs.vh"

  localparam integer BEAT_SHIFT = 5;
  localparam integer PIX_PER_BEAT = 8;
  localparam integer BUF_DEPTH = 32;
  localparam integer BUF_ADDR_W = 5;
  localparam integer BUF_W = AMV_AXI_DATA_W + AMV_AXI_STRB_W;
  localparam integer REQ_DEPTH = 4;
  localparam integer REQ_ADDR_W = 2;
  localparam integer REQ_W = AMV_AXI_ADDR_W + AMV_AXI_LEN_W;
  localparam integer ROW_BEAT_W = AMV_PANEL_X_W - 3;
  localparam integer BURST_W = 5;
  localparam integer PAGE_BEATS = 128;
  localparam integer PAGE_BEAT_W = 8;
  localparam integer OUTSTANDING_W = 6;
  localparam [BURST_W-1:0] BURST_MAX = 5'd16;
  localparam [3:0] PIXEL_STRB = 4'hF;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PIXELS = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;

  input wire clk;
  input wire rst_n;

  // Frame control
  input wire fw_start;
  // Rows start on a beat, so the low address and stride bits are not read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMV_AXI_ADDR_W-1:0] fw_addr;
  input wire [AMV_DESC_STRIDE_W-1:0] fw_stride;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AMV_PANEL_X_W-1:0] fw_panel_w;
  input wire [AMV_PANEL_Y_W-1:0] fw_panel_h;

  // Normalized pixels; the flags are read by the checker only
  input wire fw_in_valid;
  output wire fw_in_ready;
  input wire [AMV_VID_DATA_W-1:0] fw_in_data;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire fw_in_sof;
  input wire fw_in_eol;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write client
  output wire aw_valid;
  input wire aw_ready;
  output wire [AMV_AXI_ADDR_W-1:0] aw_addr;
  output wire [AMV_AXI_LEN_W-1:0] aw_len;
  output wire w_valid;
  input wire w_ready;
  output wire [AMV_AXI_DATA_W-1:0] w_data;
  output wire [AMV_AXI_STRB_W-1:0] w_strb;
  input wire b_valid;
  input wire [1:0] b_resp;

  output reg fw_done;
  output reg fw_error;

  reg [1:0] state;
  reg [AMV_PANEL_X_W-1:0] last_x;
  reg [AMV_PANEL_Y_W-1:0] last_y;
  reg [AMV_AXI_ADDR_W-1:0] stride;
  reg [ROW_BEAT_W-1:0] row_beats;
  reg [AMV_PANEL_X_W-1:0] pix_x;
  reg [AMV_PANEL_Y_W-1:0] pix_y;
  reg [AMV_AXI_DATA_W-1:0] beat_data;
  reg [AMV_AXI_STRB_W-1:0] beat_strb;

  reg [AMV_AXI_ADDR_W-1:0] row_addr;
  reg [AMV_AXI_ADDR_W-1:0] burst_addr;
  reg [ROW_BEAT_W-1:0] beats_left;
  reg [BURST_W-1:0] burst_count;
  reg [BURST_W-1:0] burst_len;
  reg [OUTSTANDING_W-1:0] outstanding;

  wire buf_in_ready;
  wire [BUF_ADDR_W:0] buf_level;
  wire req_in_ready;
  wire [REQ_ADDR_W:0] req_level;
  wire [REQ_W-1:0] req_data;
  wire take;
  wire [2:0] word;
  wire row_last;
  wire frame_last;
  wire beat_push;
  wire [AMV_AXI_DATA_W-1:0] push_data;
  wire [AMV_AXI_STRB_W-1:0] push_strb;
  wire burst_push;
  wire burst_row_end;
  wire [PAGE_BEAT_W-1:0] page_left;
  wire [AMV_AXI_ADDR_W-1:0] next_row_addr;
  wire [ROW_BEAT_W-1:0] width_beats;
  wire aw_take;
  wire drained;

  // Frame settings
  assign width_beats = fw_panel_w[AMV_PANEL_X_W-1:3] + {{(ROW_BEAT_W - 1) {1'b0}}, |fw_panel_w[2:0]};

  always @(posedge clk) begin
    if (fw_start & (state == ST_IDLE)) begin
      last_x <= fw_panel_w - 1'b1;
      last_y <= fw_panel_h - 1'b1;
      stride <= {
        {(AMV_AXI_ADDR_W - AMV_DESC_STRIDE_W) {1'b0}},
        fw_stride[AMV_DESC_STRIDE_W-1:BEAT_SHIFT],
        {BEAT_SHIFT{1'b0}}
      };
      row_beats <= width_beats;
    end
  end

  // Take pixels while both buffers have room
  assign fw_in_ready = (state == ST_PIXELS) & buf_in_ready & req_in_ready;
  assign take = fw_in_valid & fw_in_ready;
  assign word = pix_x[2:0];
  assign row_last = (pix_x == last_x);
  assign frame_last = row_last & (pix_y == last_y);
  assign beat_push = take & ((word == PIX_PER_BEAT[2:0] - 3'd1) | row_last);

  // Place each pixel in its beat
  genvar i;
  generate
    for (i = 0; i < PIX_PER_BEAT; i = i + 1) begin : g_word
      assign push_data[i*AMV_VID_DATA_W+:AMV_VID_DATA_W] =
          (word == i) ? fw_in_data : beat_data[i*AMV_VID_DATA_W+:AMV_VID_DATA_W];
      assign push_strb[i*4+:4] = (word == i) ? PIXEL_STRB : beat_strb[i*4+:4];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_strb <= {AMV_AXI_STRB_W{1'b0}};
      pix_x <= {AMV_PANEL_X_W{1'b0}};
      pix_y <= {AMV_PANEL_Y_W{1'b0}};
    end else if (fw_start & (state == ST_IDLE)) begin
      beat_strb <= {AMV_AXI_STRB_W{1'b0}};
      pix_x <= {AMV_PANEL_X_W{1'b0}};
      pix_y <= {AMV_PANEL_Y_W{1'b0}};
    end else if (take) begin
      beat_strb <= beat_push ? {AMV_AXI_STRB_W{1'b0}} : push_strb;
      if (row_last) begin
        pix_x <= {AMV_PANEL_X_W{1'b0}};
        pix_y <= pix_y + 1'b1;
      end else begin
        pix_x <= pix_x + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      beat_data <= push_data;
    end
  end

  // Beat buffer
  amv_sync_fifo #(
      .WIDTH (BUF_W),
      .DEPTH (BUF_DEPTH),
      .ADDR_W(BUF_ADDR_W)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_push),
      .in_ready (buf_in_ready),
      .in_data  ({push_strb, push_data}),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data ({w_strb, w_data}),
      .level    (buf_level)
  );

  // Close a burst at 16 beats, the page end or the row end
  assign page_left = PAGE_BEATS[PAGE_BEAT_W-1:0] - {1'b0, burst_addr[11:BEAT_SHIFT]};

  always @(*) begin
    burst_len = BURST_MAX;
    if (beats_left < {{(ROW_BEAT_W - BURST_W) {1'b0}}, burst_len}) begin
      burst_len = beats_left[BURST_W-1:0];
    end
    if (page_left < {{(PAGE_BEAT_W - BURST_W) {1'b0}}, burst_len}) begin
      burst_len = page_left[BURST_W-1:0];
    end
  end

  assign burst_push = beat_push & (burst_count + 1'b1 == burst_len);
  assign burst_row_end = (beats_left == {{(ROW_BEAT_W - BURST_W) {1'b0}}, burst_len});
  assign next_row_addr = row_addr + stride;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_count <= {BURST_W{1'b0}};
      beats_left  <= {ROW_BEAT_W{1'b0}};
    end else if (fw_start & (state == ST_IDLE)) begin
      burst_count <= {BURST_W{1'b0}};
      beats_left  <= width_beats;
    end else if (burst_push) begin
      burst_count <= {BURST_W{1'b0}};
      beats_left  <= burst_row_end ? row_beats :
                     beats_left - {{(ROW_BEAT_W - BURST_W) {1'b0}}, burst_len};
    end else if (beat_push) begin
      burst_count <= burst_count + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fw_start & (state == ST_IDLE)) begin
      row_addr   <= {fw_addr[AMV_AXI_ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
      burst_addr <= {fw_addr[AMV_AXI_ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
    end else if (burst_push) begin
      if (burst_row_end) begin
        row_addr   <= next_row_addr;
        burst_addr <= next_row_addr;
      end else begin
        burst_addr <= burst_addr + {{(AMV_AXI_ADDR_W - BURST_W - BEAT_SHIFT) {1'b0}}, burst_len,
                                    {BEAT_SHIFT{1'b0}}};
      end
    end
  end

  // Request queue, filled when the last beat of a burst is buffered
  amv_sync_fifo #(
      .WIDTH (REQ_W),
      .DEPTH (REQ_DEPTH),
      .ADDR_W(REQ_ADDR_W)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_push),
      .in_ready (req_in_ready),
      .in_data  ({burst_addr, {{(AMV_AXI_LEN_W - BURST_W) {1'b0}}, burst_len} - 1'b1}),
      .out_valid(aw_valid),
      .out_ready(aw_ready),
      .out_data (req_data),
      .level    (req_level)
  );

  assign aw_addr = req_data[REQ_W-1:AMV_AXI_LEN_W];
  assign aw_len  = req_data[AMV_AXI_LEN_W-1:0];
  assign aw_take = aw_valid & aw_ready;

  // Count responses still to come
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= {OUTSTANDING_W{1'b0}};
    end else begin
      outstanding <= outstanding + {{(OUTSTANDING_W - 1) {1'b0}}, aw_take} -
                     {{(OUTSTANDING_W - 1) {1'b0}}, b_valid};
    end
  end

  assign drained = (req_level == {(REQ_ADDR_W + 1) {1'b0}}) &
                   (buf_level == {(BUF_ADDR_W + 1) {1'b0}}) &
                   (outstanding == {OUTSTANDING_W{1'b0}});

  // Frame state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      fw_done <= 1'b0;
      fw_error <= 1'b0;
    end else begin
      fw_done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (fw_start) begin
            state <= ST_PIXELS;
            fw_error <= 1'b0;
          end
        end
        ST_PIXELS: begin
          if (take & frame_last) begin
            state <= ST_DRAIN;
          end
        end
        default: begin
          if (drained & ~b_valid) begin
            state   <= ST_IDLE;
            fw_done <= 1'b1;
          end
        end
      endcase
      if (b_valid & (b_resp != AMV_AXI_RESP_OKAY)) begin
        fw_error <= 1'b1;
      end
    end
  end

endmodule
