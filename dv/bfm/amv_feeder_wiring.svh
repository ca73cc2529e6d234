// Feeder test wiring

// Included in the module of a feeder testbench after its declarations of clk and rst_n.

// Feeder control
logic                           feed_start;
logic [          AMV_SET_W-1:0] feed_set;
logic [        AMV_FRAME_W-1:0] feed_frame;
logic [                    1:0] feed_prev_slot;
logic                           feed_prev_valid;
logic [                   39:0] feed_scratch_base;
logic                           feed_abort;
logic                           feed_abort_ack;
logic                           feed_done;
logic                           feed_busy;

// Read arbiter clients
logic [     AMV_RD_CLIENTS-1:0] cl_arvalid;
logic [     AMV_RD_CLIENTS-1:0] cl_arready;
logic [  AMV_RD_CLIENTS*40-1:0] cl_araddr;
logic [   AMV_RD_CLIENTS*8-1:0] cl_arlen;
logic [     AMV_RD_CLIENTS-1:0] cl_rvalid;
logic [                  255:0] cl_rdata;
logic [                    1:0] cl_rresp;
logic                           cl_rlast;
logic cl_illegal;
logic cl_illegal_seen = 1'b0;

// Note every illegal request that an arbiter reports
always @(posedge clk) begin
  if (cl_illegal === 1'b1) cl_illegal_seen <= 1'b1;
end
logic                           bin_arvalid;
logic [                   39:0] bin_araddr;
logic [                    7:0] bin_arlen;
logic                           warp_arvalid;
logic [                   39:0] warp_araddr;
logic [                    7:0] warp_arlen;

// Map store
logic [                    1:0] map_set_busy;
logic                           map_wr_valid;
logic                           map_wr_ready;
logic                           map_wr_set;
logic                           map_wr_view;
logic [                   14:0] map_wr_vertex;
logic [                   15:0] map_wr_saliency;
logic [                   15:0] map_wr_edge;
logic [                    1:0] map_rd_en;
logic                           map_rd_set;
logic [                   29:0] map_rd_vertex;
logic [                    1:0] map_rd_valid;
logic [                   63:0] map_rd_data;

// Cores
logic [                    1:0] asm_start;
logic [                    6:0] asm_grid_rows;
logic [                    1:0] asm_done;
logic [                    1:0] cfg_valid;
logic [                    1:0] cfg_ready;
logic [                   63:0] cfg_data;
logic [                    1:0] data_valid;
logic [                    1:0] data_ready;
logic [                   69:0] data_data;

amv_asm_feeder dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .feed_start       (feed_start),
    .feed_set         (feed_set),
    .feed_frame       (feed_frame),
    .feed_prev_slot   (feed_prev_slot),
    .feed_prev_valid  (feed_prev_valid),
    .feed_scratch_base(feed_scratch_base),
    .feed_abort       (feed_abort),
    .feed_abort_ack   (feed_abort_ack),
    .feed_done        (feed_done),
    .feed_busy        (feed_busy),
    .bin_arvalid      (bin_arvalid),
    .bin_arready      (cl_arready[AMV_RID_FEED_BINS]),
    .bin_araddr       (bin_araddr),
    .bin_arlen        (bin_arlen),
    .bin_rvalid       (cl_rvalid[AMV_RID_FEED_BINS]),
    .bin_rdata        (cl_rdata),
    .bin_rlast        (cl_rlast),
    .warp_arvalid     (warp_arvalid),
    .warp_arready     (cl_arready[AMV_RID_FEED_WARP]),
    .warp_araddr      (warp_araddr),
    .warp_arlen       (warp_arlen),
    .warp_rvalid      (cl_rvalid[AMV_RID_FEED_WARP]),
    .warp_rdata       (cl_rdata),
    .warp_rlast       (cl_rlast),
    .map_rd_en        (map_rd_en),
    .map_rd_set       (map_rd_set),
    .map_rd_vertex    (map_rd_vertex),
    .map_rd_valid     (map_rd_valid),
    .map_rd_data      (map_rd_data),
    .asm_start        (asm_start),
    .asm_grid_rows    (asm_grid_rows),
    .asm_done         (asm_done),
    .cfg_valid        (cfg_valid),
    .cfg_ready        (cfg_ready),
    .cfg_data         (cfg_data),
    .data_valid       (data_valid),
    .data_ready       (data_ready),
    .data_data        (data_data)
);

amv_map_store u_maps (
    .clk            (clk),
    .rst_n          (rst_n),
    .map_set_busy   (map_set_busy),
    .map_wr_valid   (map_wr_valid),
    .map_wr_ready   (map_wr_ready),
    .map_wr_set     (map_wr_set),
    .map_wr_view    (map_wr_view),
    .map_wr_vertex  (map_wr_vertex),
    .map_wr_saliency(map_wr_saliency),
    .map_wr_edge    (map_wr_edge),
    .map_rd_en      (map_rd_en),
    .map_rd_set     (map_rd_set),
    .map_rd_vertex  (map_rd_vertex),
    .map_rd_valid   (map_rd_valid),
    .map_rd_data    (map_rd_data)
);

always_comb begin
  cl_arvalid = '0;
  cl_araddr = '0;
  cl_arlen = '0;
  cl_arvalid[AMV_RID_FEED_BINS] = bin_arvalid;
  cl_araddr[AMV_RID_FEED_BINS*40+:40] = bin_araddr;
  cl_arlen[AMV_RID_FEED_BINS*8+:8] = bin_arlen;
  cl_arvalid[AMV_RID_FEED_WARP] = warp_arvalid;
  cl_araddr[AMV_RID_FEED_WARP*40+:40] = warp_araddr;
  cl_arlen[AMV_RID_FEED_WARP*8+:8] = warp_arlen;
end

amv_unit_memory memory (
    .clk              (clk),
    .rst_n            (rst_n),
    .cl_arvalid       (cl_arvalid),
    .cl_arready       (cl_arready),
    .cl_araddr        (cl_araddr),
    .cl_arlen         (cl_arlen),
    .cl_rvalid        (cl_rvalid),
    .cl_rdata         (cl_rdata),
    .cl_rresp         (cl_rresp),
    .cl_rlast         (cl_rlast),
    .rd_illegal_valid (cl_illegal),
    .rd_illegal_client(),
    .rd_illegal_check (),
    .cl_awvalid       ('0),
    .cl_awready       (),
    .cl_awaddr        ('0),
    .cl_awlen         ('0),
    .cl_wvalid        ('0),
    .cl_wready        (),
    .cl_wdata         ('0),
    .cl_wstrb         ('0),
    .cl_bvalid        (),
    .cl_bresp         (),
    .wr_illegal_valid (),
    .wr_illegal_client(),
    .wr_illegal_check ()
);
