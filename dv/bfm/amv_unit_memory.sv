// Arbitrated DRAM port of the unit testbenches

`timescale 1ns / 1ps

module amv_unit_memory #(
    parameter int RD_CLIENTS = 7,
    parameter int WR_CLIENTS = 7,
    parameter string NAME = "dram"
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Read clients
    input  logic [    RD_CLIENTS-1:0] cl_arvalid,
    output logic [    RD_CLIENTS-1:0] cl_arready,
    input  logic [ RD_CLIENTS*40-1:0] cl_araddr,
    input  logic [  RD_CLIENTS*8-1:0] cl_arlen,
    output logic [    RD_CLIENTS-1:0] cl_rvalid,
    output logic [             255:0] cl_rdata,
    output logic [               1:0] cl_rresp,
    output logic                      cl_rlast,
    output logic                      rd_illegal_valid,
    output logic [               3:0] rd_illegal_client,
    output logic [               2:0] rd_illegal_check,
    // Write clients
    input  logic [    WR_CLIENTS-1:0] cl_awvalid,
    output logic [    WR_CLIENTS-1:0] cl_awready,
    input  logic [ WR_CLIENTS*40-1:0] cl_awaddr,
    input  logic [  WR_CLIENTS*8-1:0] cl_awlen,
    input  logic [    WR_CLIENTS-1:0] cl_wvalid,
    output logic [    WR_CLIENTS-1:0] cl_wready,
    input  logic [WR_CLIENTS*256-1:0] cl_wdata,
    input  logic [ WR_CLIENTS*32-1:0] cl_wstrb,
    output logic [    WR_CLIENTS-1:0] cl_bvalid,
    output logic [               1:0] cl_bresp,
    output logic                      wr_illegal_valid,
    output logic [               3:0] wr_illegal_client,
    output logic [               2:0] wr_illegal_check
);

  // Port between the arbiters and the DRAM
  logic         m_arvalid;
  logic         m_arready;
  logic [  3:0] m_arid;
  logic [ 39:0] m_araddr;
  logic [  7:0] m_arlen;
  logic         m_rvalid;
  logic         m_rready;
  logic [  3:0] m_rid;
  logic [255:0] m_rdata;
  logic [  1:0] m_rresp;
  logic         m_rlast;
  logic         m_awvalid;
  logic         m_awready;
  logic [  3:0] m_awid;
  logic [ 39:0] m_awaddr;
  logic [  7:0] m_awlen;
  logic         m_wvalid;
  logic         m_wready;
  logic [255:0] m_wdata;
  logic [ 31:0] m_wstrb;
  logic         m_wlast;
  logic         m_bvalid;
  logic         m_bready;
  logic [  3:0] m_bid;
  logic [  1:0] m_bresp;

  amv_axi_rd_arb #(
      .CLIENTS(RD_CLIENTS)
  ) u_rd_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .cl_arvalid    (cl_arvalid),
      .cl_arready    (cl_arready),
      .cl_araddr     (cl_araddr),
      .cl_arlen      (cl_arlen),
      .cl_rvalid     (cl_rvalid),
      .cl_rdata      (cl_rdata),
      .cl_rresp      (cl_rresp),
      .cl_rlast      (cl_rlast),
      .illegal_valid (rd_illegal_valid),
      .illegal_client(rd_illegal_client),
      .illegal_check (rd_illegal_check),
      .m_arvalid     (m_arvalid),
      .m_arready     (m_arready),
      .m_arid        (m_arid),
      .m_araddr      (m_araddr),
      .m_arlen       (m_arlen),
      .m_rvalid      (m_rvalid),
      .m_rready      (m_rready),
      .m_rid         (m_rid),
      .m_rdata       (m_rdata),
      .m_rresp       (m_rresp),
      .m_rlast       (m_rlast)
  );

  amv_axi_wr_arb #(
      .CLIENTS(WR_CLIENTS)
  ) u_wr_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .cl_awvalid    (cl_awvalid),
      .cl_awready    (cl_awready),
      .cl_awaddr     (cl_awaddr),
      .cl_awlen      (cl_awlen),
      .cl_wvalid     (cl_wvalid),
      .cl_wready     (cl_wready),
      .cl_wdata      (cl_wdata),
      .cl_wstrb      (cl_wstrb),
      .cl_bvalid     (cl_bvalid),
      .cl_bresp      (cl_bresp),
      .illegal_valid (wr_illegal_valid),
      .illegal_client(wr_illegal_client),
      .illegal_check (wr_illegal_check),
      .m_awvalid     (m_awvalid),
      .m_awready     (m_awready),
      .m_awid        (m_awid),
      .m_awaddr      (m_awaddr),
      .m_awlen       (m_awlen),
      .m_wvalid      (m_wvalid),
      .m_wready      (m_wready),
      .m_wdata       (m_wdata),
      .m_wstrb       (m_wstrb),
      .m_wlast       (m_wlast),
      .m_bvalid      (m_bvalid),
      .m_bready      (m_bready),
      .m_bid         (m_bid),
      .m_bresp       (m_bresp)
  );

  // The DRAM shares the unit reset and so stands in for the port guard
  amv_axi_dram #(
      .NAME(NAME)
  ) dram (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_awid),
      .awaddr (m_awaddr),
      .awlen  (m_awlen),
      .awsize (3'd5),
      .awburst(2'd1),
      .awcache(4'b0011),
      .awprot (3'd0),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .wdata  (m_wdata),
      .wstrb  (m_wstrb),
      .wlast  (m_wlast),
      .wvalid (m_wvalid),
      .wready (m_wready),
      .bid    (m_bid),
      .bresp  (m_bresp),
      .bvalid (m_bvalid),
      .bready (m_bready),
      .arid   (m_arid),
      .araddr (m_araddr),
      .arlen  (m_arlen),
      .arsize (3'd5),
      .arburst(2'd1),
      .arcache(4'b0011),
      .arprot (3'd0),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .rid    (m_rid),
      .rdata  (m_rdata),
      .rresp  (m_rresp),
      .rlast  (m_rlast),
      .rvalid (m_rvalid),
      .rready (m_rready)
  );

endmodule
