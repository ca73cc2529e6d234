// Frame reader
module amv_frame_reader (
    clk,
    rst_n,
    ana_start,
    ana_addr,
    ana_stride,
    ana_view_w,
    ana_view_h,
    ana_top_bottom,
    ana_done,
    ana_arvalid,
    ana_arready,
    ana_araddr,
    ana_arlen,
    ana_rvalid,
    tex_start,
    tex_addr,
    tex_stride,
    tex_view_w,
    tex_view_h,
    tex_top_bottom,
    tex_done,
    tex_arvalid,
    tex_arready,
    tex_araddr,
    tex_arlen,
    tex_rvalid,
    rd_rdata,
    rd_rresp,
    ana_valid,
    ana_ready,
    ana_data,
    ana_sof,
    ana_eol,
    ana_truncated,
    tex_valid,
    tex_ready,
    tex_data,
    tex_error
);

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_if.vh"
  `include "amv_regs.vh"

  input wire clk;
  input wire rst_n;

  // Analysis engine, frame n
  input wire ana_start;
  input wire [AMV_AXI_ADDR_W-1:0] ana_addr;
  input wire [AMV_DESC_STRIDE_W-1:0] ana_stride;
  input wire [AMV_VIEW_X_W-1:0] ana_view_w;
  input wire [AMV_VIEW_Y_W-1:0] ana_view_h;
  input wire ana_top_bottom;
  output wire ana_done;
  output wire ana_arvalid;
  input wire ana_arready;
  output wire [AMV_AXI_ADDR_W-1:0] ana_araddr;
  output wire [AMV_AXI_LEN_W-1:0] ana_arlen;
  input wire ana_rvalid;

  // Texture engine, frame n-2
  input wire tex_start;
  input wire [AMV_AXI_ADDR_W-1:0] tex_addr;
  input wire [AMV_DESC_STRIDE_W-1:0] tex_stride;
  input wire [AMV_VIEW_X_W-1:0] tex_view_w;
  input wire [AMV_VIEW_Y_W-1:0] tex_view_h;
  input wire tex_top_bottom;
  output wire tex_done;
  output wire tex_arvalid;
  input wire tex_arready;
  output wire [AMV_AXI_ADDR_W-1:0] tex_araddr;
  output wire [AMV_AXI_LEN_W-1:0] tex_arlen;
  input wire tex_rvalid;

  // Shared read data
  input wire [AMV_AXI_DATA_W-1:0] rd_rdata;
  input wire [AMV_AXI_RESP_W-1:0] rd_rresp;

  // Frame stream toward the unpacker
  output wire ana_valid;
  input wire ana_ready;
  output wire [AMV_VID_DATA_W-1:0] ana_data;
  output wire ana_sof;
  output wire ana_eol;
  output wire ana_truncated;

  // Texture toward the warp interpolation
  output wire tex_valid;
  input wire tex_ready;
  output wire [AMV_VID_DATA_W-1:0] tex_data;
  output wire tex_error;

  // Texture rows need no flags, since the render path counts them
  /* verilator lint_off PINCONNECTEMPTY */
  amv_frame_fetch u_analysis (
      .clk          (clk),
      .rst_n        (rst_n),
      .ff_start     (ana_start),
      .ff_addr      (ana_addr),
      .ff_stride    (ana_stride),
      .ff_view_w    (ana_view_w),
      .ff_view_h    (ana_view_h),
      .ff_top_bottom(ana_top_bottom),
      .ff_done      (ana_done),
      .ff_error     (ana_truncated),
      .ff_arvalid   (ana_arvalid),
      .ff_arready   (ana_arready),
      .ff_araddr    (ana_araddr),
      .ff_arlen     (ana_arlen),
      .ff_rvalid    (ana_rvalid),
      .ff_rdata     (rd_rdata),
      .ff_rresp     (rd_rresp),
      .ff_out_valid (ana_valid),
      .ff_out_ready (ana_ready),
      .ff_out_data  (ana_data),
      .ff_out_sof   (ana_sof),
      .ff_out_eol   (ana_eol)
  );

  amv_frame_fetch u_texture (
      .clk          (clk),
      .rst_n        (rst_n),
      .ff_start     (tex_start),
      .ff_addr      (tex_addr),
      .ff_stride    (tex_stride),
      .ff_view_w    (tex_view_w),
      .ff_view_h    (tex_view_h),
      .ff_top_bottom(tex_top_bottom),
      .ff_done      (tex_done),
      .ff_error     (tex_error),
      .ff_arvalid   (tex_arvalid),
      .ff_arready   (tex_arready),
      .ff_araddr    (tex_araddr),
      .ff_arlen     (tex_arlen),
      .ff_rvalid    (tex_rvalid),
      .ff_rdata     (rd_rdata),
      .ff_rresp     (rd_rresp),
      .ff_out_valid (tex_valid),
      .ff_out_ready (tex_ready),
      .ff_out_data  (tex_data),
      .ff_out_sof   (),
      .ff_out_eol   ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
