// Inline build top
module amv_inline_top (
    clk,
    rst_n,
    por_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awcache,
    axi_awprot,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_wvalid,
    axi_wready,
    axi_bid,
    axi_bresp,
    axi_bvalid,
    axi_bready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arcache,
    axi_arprot,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_rvalid,
    axi_rready,
    panel_clk,
    panel_rst_n,
    vin_tdata,
    vin_tuser,
    vin_tlast,
    vin_tvalid,
    vin_tready,
    vout_tdata,
    vout_tuser,
    vout_tlast,
    vout_tvalid,
    vout_tready
);

  `include "amv_axi.vh"
  `include "amv_regs.vh"
  `include "amv_sizes.vh"
  `include "amv_if.vh"

  localparam [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam [2:0] AXI_PROT_DATA = 3'b000;

  input wire clk;
  input wire rst_n;
  input wire por_n;

  // APB
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [AMV_APB_ADDR_W-1:0] apb_paddr;
  input wire [AMV_APB_DATA_W-1:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output wire [AMV_APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq;

  // AXI write address
  output wire [AMV_AXI_ID_W-1:0] axi_awid;
  output wire [AMV_AXI_ADDR_W-1:0] axi_awaddr;
  output wire [AMV_AXI_LEN_W-1:0] axi_awlen;
  output wire [2:0] axi_awsize;
  output wire [1:0] axi_awburst;
  output wire [3:0] axi_awcache;
  output wire [2:0] axi_awprot;
  output wire axi_awvalid;
  input wire axi_awready;

  // AXI write data and response
  output wire [AMV_AXI_DATA_W-1:0] axi_wdata;
  output wire [AMV_AXI_STRB_W-1:0] axi_wstrb;
  output wire axi_wlast;
  output wire axi_wvalid;
  input wire axi_wready;
  input wire [AMV_AXI_ID_W-1:0] axi_bid;
  input wire [1:0] axi_bresp;
  input wire axi_bvalid;
  output wire axi_bready;

  // AXI read address and data
  output wire [AMV_AXI_ID_W-1:0] axi_arid;
  output wire [AMV_AXI_ADDR_W-1:0] axi_araddr;
  output wire [AMV_AXI_LEN_W-1:0] axi_arlen;
  output wire [2:0] axi_arsize;
  output wire [1:0] axi_arburst;
  output wire [3:0] axi_arcache;
  output wire [2:0] axi_arprot;
  output wire axi_arvalid;
  input wire axi_arready;
  input wire [AMV_AXI_ID_W-1:0] axi_rid;
  input wire [AMV_AXI_DATA_W-1:0] axi_rdata;
  input wire [1:0] axi_rresp;
  input wire axi_rlast;
  input wire axi_rvalid;
  output wire axi_rready;

  // Video input
  input wire [AMV_VID_DATA_W-1:0] vin_tdata;
  input wire vin_tuser;
  input wire vin_tlast;
  input wire vin_tvalid;
  output wire vin_tready;

  // Panel output
  input wire panel_clk;
  input wire panel_rst_n;
  output wire [AMV_VID_DATA_W-1:0] vout_tdata;
  output wire vout_tuser;
  output wire vout_tlast;
  output wire vout_tvalid;
  input wire vout_tready;

  // Core reset, panel reset and the path between them
  wire core_rst_n;
  wire panel_sync_rst_n;
  wire vid_frame_start;
  wire vid_line_end;
  wire [AMV_OUT_DELAY_FIELD_W-1:0] vid_out_delay;
  wire [AMV_PANEL_STEP_Y_W-1:0] vid_step_y;
  wire [AMV_PANEL_Y_W-1:0] vid_panel_h;
  wire [AMV_VIEW_Y_W-1:0] vid_view_h;
  wire out_valid;
  wire out_ready;
  wire [AMV_VID_DATA_W-1:0] out_data;
  wire out_sof;
  wire out_eol;
  wire out_retire_grant;
  wire out_discard_inc;
  wire out_underrun_inc;

  // Fixed transaction attributes
  assign axi_awcache = AXI_CACHE_MODIFIABLE;
  assign axi_arcache = AXI_CACHE_MODIFIABLE;
  assign axi_awprot  = AXI_PROT_DATA;
  assign axi_arprot  = AXI_PROT_DATA;

  // Core
  amv_core #(
      .INLINE(1)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .por_n(por_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .core_rst_sync_n(core_rst_n),
      .vin_tdata(vin_tdata),
      .vin_tuser(vin_tuser),
      .vin_tlast(vin_tlast),
      .vin_tvalid(vin_tvalid),
      .vin_tready(vin_tready),
      .vid_frame_start(vid_frame_start),
      .vid_line_end(vid_line_end),
      .vid_out_delay(vid_out_delay),
      .vid_step_y(vid_step_y),
      .vid_panel_h(vid_panel_h),
      .vid_view_h(vid_view_h),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .out_sof(out_sof),
      .out_eol(out_eol),
      .out_retire_grant(out_retire_grant),
      .out_discard_inc(out_discard_inc),
      .out_underrun_inc(out_underrun_inc)
  );

  // Sample the panel reset on the panel clock, so that it asserts at panel clock edges too. The
  // underrun count of the panel output lives through a panel reset and takes its step from
  // registers that this reset clears. por_n clears the two registers, so the panel side is in
  // reset from power-up.
  amv_sync_2ff #(
      .WIDTH(1)
  ) u_panel_reset (
      .clk  (panel_clk),
      .rst_n(por_n),
      .d    (panel_rst_n),
      .q    (panel_sync_rst_n)
  );

  // Panel output path
  amv_panel_out u_panel_out (
      .clk(clk),
      .rst_n(core_rst_n),
      .panel_clk(panel_clk),
      .panel_rst_n(panel_sync_rst_n),
      .cfg_out_delay(vid_out_delay),
      .cfg_step_y(vid_step_y),
      .cfg_panel_h(vid_panel_h),
      .cfg_view_h(vid_view_h),
      .po_frame_start(vid_frame_start),
      .po_line_end(vid_line_end),
      .po_retire_grant(out_retire_grant),
      .po_in_valid(out_valid),
      .po_in_ready(out_ready),
      .po_in_data(out_data),
      .po_in_sof(out_sof),
      .po_in_eol(out_eol),
      .po_discard_inc(out_discard_inc),
      .po_underrun_inc(out_underrun_inc),
      .vout_tdata(vout_tdata),
      .vout_tuser(vout_tuser),
      .vout_tlast(vout_tlast),
      .vout_tvalid(vout_tvalid),
      .vout_tready(vout_tready)
  );

endmodule
