// Frame read engine
module amv_frame_fetch (
    clk,
    rst_n,
    ff_start,
    ff_addr,
    ff_stride,
    ff_view_w,
    ff_view_h,
    ff_top_bottom,
    ff_done,
    ff_error,
    ff_arvalid,
    ff_arready,
    ff_araddr,
    ff_arlen,
    ff_rvalid,
    ff_rdata,
    ff_rresp,
    ff_out_valid,
    ff_out_ready,
    ff_out_data,
    ff_out_sof,
    ff_out_eol
);

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_if.vh"
  `include "amv_regs.vh"

  localparam integer BUF_DEPTH = 32;
  localparam integer BUF_ADDR_W = 5;
  localparam integer BUF_W = AMV_AXI_DATA_W + 1;
  localparam integer BEAT_SHIFT = 5;
  localparam integer PIX_PER_BEAT = 8;
  localparam integer SEG_PIX_W = AMV_VIEW_X_W + 1;
  localparam integer SEG_BEAT_W = SEG_PIX_W - 3;
  localparam integer BURST_W = 5;
  localparam integer PAGE_BEATS = 128;
  localparam integer PAGE_BEAT_W = 8;
  localparam [BURST_W-1:0] BURST_MAX = 5'd16;

  input wire clk;
  input wire rst_n;

  // Frame control
  input wire ff_start;
  // Lines start on a beat, so the low address and stride bits are not read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMV_AXI_ADDR_W-1:0] ff_addr;
  input wire [AMV_DESC_STRIDE_W-1:0] ff_stride;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AMV_VIEW_X_W-1:0] ff_view_w;
  input wire [AMV_VIEW_Y_W-1:0] ff_view_h;
  input wire ff_top_bottom;
  output reg ff_done;
  output reg ff_error;

  // Read client
  output reg ff_arvalid;
  input wire ff_arready;
  output reg [AMV_AXI_ADDR_W-1:0] ff_araddr;
  output wire [AMV_AXI_LEN_W-1:0] ff_arlen;
  input wire ff_rvalid;
  input wire [AMV_AXI_DATA_W-1:0] ff_rdata;
  input wire [AMV_AXI_RESP_W-1:0] ff_rresp;

  // Pixels
  output reg ff_out_valid;
  input wire ff_out_ready;
  output reg [AMV_VID_DATA_W-1:0] ff_out_data;
  output reg ff_out_sof;
  output reg ff_out_eol;

  // Frame settings
  reg [AMV_VIEW_Y_W-1:0] view_h;
  reg top_bottom;
  reg [AMV_AXI_ADDR_W-1:0] stride;
  reg [SEG_PIX_W-1:0] seg_pixels;
  reg [SEG_BEAT_W-1:0] seg_beats;

  // Request side
  reg req_active;
  reg req_init;
  reg [AMV_VIEW_Y_W-1:0] init_count;
  reg [AMV_VIEW_Y_W-1:0] req_row;
  reg req_side;
  reg [AMV_AXI_ADDR_W-1:0] row_left_addr;
  reg [AMV_AXI_ADDR_W-1:0] row_right_addr;
  reg [AMV_AXI_ADDR_W-1:0] req_addr;
  reg [SEG_BEAT_W-1:0] req_beats_left;
  reg [BURST_W-1:0] burst_len;
  reg [BUF_ADDR_W:0] reserved;

  wire [PAGE_BEAT_W-1:0] page_left;
  reg [BURST_W-1:0] next_len;
  wire credit_ok;
  wire ar_issue;
  wire ar_take;
  wire seg_end;
  wire row_end;
  wire frame_req_end;
  wire [AMV_AXI_ADDR_W-1:0] next_row_addr;

  // Pixel side
  reg pix_active;
  reg [AMV_VIEW_Y_W-1:0] pix_row;
  reg pix_side;
  reg [SEG_PIX_W-1:0] pix_index;
  wire buf_valid;
  wire buf_pop;
  wire [BUF_W-1:0] buf_data;
  // Room is promised by the credit count and only the checker reads it
  /* verilator lint_off UNUSEDSIGNAL */
  wire buf_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire out_load;
  wire pix_take;
  wire pix_seg_last;
  wire pix_row_last;
  wire pix_frame_last;
  wire [2:0] word_select;
  reg [AMV_VID_DATA_W-1:0] pix_word;
  reg out_last;
  reg frame_error;
  reg out_error;
  wire busy;
  wire [SEG_PIX_W-1:0] start_pixels;
  wire [SEG_BEAT_W-1:0] start_beats;

  assign busy = req_active | req_init | pix_active;

  // Segment length in pixels and beats
  assign start_pixels = ff_top_bottom ? {1'b0, ff_view_w} : {ff_view_w, 1'b0};
  assign start_beats = start_pixels[SEG_PIX_W-1:3] + {{(SEG_BEAT_W - 1) {1'b0}}, |start_pixels[2:0]};

  // Latch the frame at its start
  always @(posedge clk) begin
    if (ff_start & ~busy) begin
      view_h <= ff_view_h;
      top_bottom <= ff_top_bottom;
      stride <= {
        {(AMV_AXI_ADDR_W - AMV_DESC_STRIDE_W) {1'b0}},
        ff_stride[AMV_DESC_STRIDE_W-1:BEAT_SHIFT],
        {BEAT_SHIFT{1'b0}}
      };
      seg_pixels <= start_pixels;
      seg_beats <= start_beats;
    end
  end

  // Size the next burst
  assign page_left = PAGE_BEATS[PAGE_BEAT_W-1:0] - {1'b0, req_addr[11:BEAT_SHIFT]};

  always @(*) begin
    next_len = BURST_MAX;
    if (req_beats_left < {{(SEG_BEAT_W - BURST_W) {1'b0}}, next_len}) begin
      next_len = req_beats_left[BURST_W-1:0];
    end
    if (page_left < {{(PAGE_BEAT_W - BURST_W) {1'b0}}, next_len}) begin
      next_len = page_left[BURST_W-1:0];
    end
  end

  assign credit_ok = ({1'b0, reserved} + {2'b00, next_len}) <= BUF_DEPTH[BUF_ADDR_W+1:0];
  assign ar_issue = req_active & ~req_init & ~ff_arvalid & credit_ok;
  assign ar_take = ff_arvalid & ff_arready;
  assign seg_end = (req_beats_left == {{(SEG_BEAT_W - BURST_W) {1'b0}}, burst_len});
  assign row_end = seg_end & (req_side | ~top_bottom);
  assign frame_req_end = row_end & (req_row == view_h - 1'b1);
  assign next_row_addr = row_left_addr + stride;
  assign ff_arlen = {{(AMV_AXI_LEN_W - BURST_W) {1'b0}}, burst_len} - 1'b1;

  // Walk the segments of the frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_active <= 1'b0;
      req_init <= 1'b0;
      init_count <= {AMV_VIEW_Y_W{1'b0}};
      req_row <= {AMV_VIEW_Y_W{1'b0}};
      req_side <= 1'b0;
      req_beats_left <= {SEG_BEAT_W{1'b0}};
      ff_arvalid <= 1'b0;
      burst_len <= {BURST_W{1'b0}};
    end else if (ff_start & ~busy) begin
      req_active <= 1'b1;
      req_init <= ff_top_bottom;
      init_count <= ff_view_h;
      req_row <= {AMV_VIEW_Y_W{1'b0}};
      req_side <= 1'b0;
      req_beats_left <= start_beats;
    end else begin
      // Form the right view base for top/bottom
      if (req_init) begin
        init_count <= init_count - 1'b1;
        if (init_count == {{(AMV_VIEW_Y_W - 1) {1'b0}}, 1'b1}) begin
          req_init <= 1'b0;
        end
      end

      if (ar_issue) begin
        ff_arvalid <= 1'b1;
        burst_len  <= next_len;
      end

      if (ar_take) begin
        ff_arvalid <= 1'b0;
        if (frame_req_end) begin
          req_active <= 1'b0;
        end else if (row_end) begin
          req_row <= req_row + 1'b1;
          req_side <= 1'b0;
          req_beats_left <= seg_beats;
        end else if (seg_end) begin
          req_side <= 1'b1;
          req_beats_left <= seg_beats;
        end else begin
          req_beats_left <= req_beats_left - {{(SEG_BEAT_W - BURST_W) {1'b0}}, burst_len};
        end
      end
    end
  end

  // Addresses
  always @(posedge clk) begin
    if (ff_start & ~busy) begin
      row_left_addr <= {ff_addr[AMV_AXI_ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
      row_right_addr <= {ff_addr[AMV_AXI_ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
      req_addr <= {ff_addr[AMV_AXI_ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
    end else begin
      if (req_init) begin
        row_right_addr <= row_right_addr + stride;
      end
      if (ar_issue) begin
        ff_araddr <= req_addr;
      end
      if (ar_take) begin
        if (row_end) begin
          row_left_addr <= next_row_addr;
          row_right_addr <= row_right_addr + stride;
          req_addr <= next_row_addr;
        end else if (seg_end) begin
          req_addr <= row_right_addr;
        end else begin
          req_addr <= req_addr + {{(AMV_AXI_ADDR_W - BURST_W - BEAT_SHIFT) {1'b0}}, burst_len,
                                  {BEAT_SHIFT{1'b0}}};
        end
      end
    end
  end

  // Count buffer beats promised to bursts in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= {(BUF_ADDR_W + 1) {1'b0}};
    end else begin
      reserved <= reserved + (ar_issue ? {1'b0, next_len} : {(BUF_ADDR_W + 1) {1'b0}}) -
                  {{BUF_ADDR_W{1'b0}}, buf_pop};
    end
  end

  // Beat buffer, with room for every beat requested
  /* verilator lint_off PINCONNECTEMPTY */
  amv_sync_fifo #(
      .WIDTH (BUF_W),
      .DEPTH (BUF_DEPTH),
      .ADDR_W(BUF_ADDR_W)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ff_rvalid),
      .in_ready (buf_in_ready),
      .in_data  ({ff_rresp != AMV_AXI_RESP_OKAY, ff_rdata}),
      .out_valid(buf_valid),
      .out_ready(buf_pop),
      .out_data (buf_data),
      .level    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Split beats into pixels
  assign word_select = pix_index[2:0];
  assign pix_seg_last = (pix_index == seg_pixels - 1'b1);
  assign pix_row_last = pix_seg_last & (pix_side | ~top_bottom);
  assign pix_frame_last = pix_row_last & (pix_row == view_h - 1'b1);
  assign out_load = ~ff_out_valid | ff_out_ready;
  assign pix_take = out_load & pix_active & buf_valid;
  assign buf_pop = pix_take & ((word_select == PIX_PER_BEAT[2:0] - 3'd1) | pix_seg_last);

  always @(*) begin
    pix_word = buf_data[AMV_VID_DATA_W*word_select+:AMV_VID_DATA_W];
    if (buf_data[BUF_W-1]) begin
      pix_word = {AMV_VID_DATA_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_active <= 1'b0;
      pix_row <= {AMV_VIEW_Y_W{1'b0}};
      pix_side <= 1'b0;
      pix_index <= {SEG_PIX_W{1'b0}};
    end else if (ff_start & ~busy) begin
      pix_active <= 1'b1;
      pix_row <= {AMV_VIEW_Y_W{1'b0}};
      pix_side <= 1'b0;
      pix_index <= {SEG_PIX_W{1'b0}};
    end else if (pix_take) begin
      if (pix_frame_last) begin
        pix_active <= 1'b0;
      end
      if (pix_row_last) begin
        pix_row   <= pix_row + 1'b1;
        pix_side  <= 1'b0;
        pix_index <= {SEG_PIX_W{1'b0}};
      end else if (pix_seg_last) begin
        pix_side  <= 1'b1;
        pix_index <= {SEG_PIX_W{1'b0}};
      end else begin
        pix_index <= pix_index + 1'b1;
      end
    end
  end

  // Output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_out_valid <= 1'b0;
      out_last <= 1'b0;
    end else if (out_load) begin
      ff_out_valid <= pix_take;
      out_last <= pix_take & pix_frame_last;
    end
  end

  // Gather the frame's error beats as their pixels leave the buffer. The flag moves into the
  // output register with the last pixel, because the next frame can start and read from then on.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_error <= 1'b0;
      out_error <= 1'b0;
    end else if (pix_take) begin
      if (pix_frame_last) begin
        frame_error <= 1'b0;
        out_error <= frame_error | buf_data[BUF_W-1];
      end else begin
        frame_error <= frame_error | buf_data[BUF_W-1];
      end
    end
  end

  always @(posedge clk) begin
    if (pix_take) begin
      ff_out_data <= pix_word;
      ff_out_sof  <= (pix_row == {AMV_VIEW_Y_W{1'b0}}) & ~pix_side &
                     (pix_index == {SEG_PIX_W{1'b0}});
      ff_out_eol <= pix_row_last;
    end
  end

  // Done and error
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_done  <= 1'b0;
      ff_error <= 1'b0;
    end else begin
      ff_done  <= ff_out_valid & ff_out_ready & out_last;
      ff_error <= ff_out_valid & ff_out_ready & out_last & out_error;
    end
  end

endmodule
