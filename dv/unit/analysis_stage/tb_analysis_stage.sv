// Analysis stage testbench
`timescale 1ns / 1ps

module tb_analysis_stage;

  `include "amv_axi.vh"
  `include "amv_regs.vh"

  localparam int SET_WORDS = 31;
  localparam int EITHER = 2;
  // Bin writes in flight drain through the memory model before the units are reset
  localparam int ABORT_DONE_CYCLES = 2000;
  localparam int ROW_WORDS = SET_WORDS + 6;
  localparam int MAX_VERTICES = 192 * 108;
  localparam int WATCHDOG_CYCLES = 12000000;
  localparam int FRAME_WORDS_MAX = 640 * 180;
  localparam logic [31:0] NO_CUT = 32'hFFFF_FFFF;
  localparam int FULL_WATCHDOG_CYCLES = 40000000;
  localparam int FRAME_PERIOD = 10000000;
  localparam int MAP_WRITE_W = 47;
  localparam int CLIENTS = AMV_WR_CLIENTS;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic ana_start;
  logic [AMV_SET_W-1:0] ana_set;
  logic [AMV_FRAME_W-1:0] ana_frame;
  logic [39:0] scratch;
  logic bin_start_allowed;
  logic ana_done;
  logic ana_truncated;
  logic ana_scene_cut;
  logic [31:0] ana_matches;

  // Read channel of the analysis client
  logic rd_arvalid;
  logic rd_arready;
  logic [39:0] rd_araddr;
  logic [7:0] rd_arlen;
  logic [3:0] m_rid;
  logic [255:0] m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast;
  logic m_rvalid;

  // Write clients and the arbiter's master side
  logic [CLIENTS-1:0] cl_awvalid;
  logic [CLIENTS-1:0] cl_awready;
  logic [CLIENTS*40-1:0] cl_awaddr;
  logic [CLIENTS*8-1:0] cl_awlen;
  logic [CLIENTS-1:0] cl_wvalid;
  logic [CLIENTS-1:0] cl_wready;
  logic [CLIENTS*256-1:0] cl_wdata;
  logic [CLIENTS*32-1:0] cl_wstrb;
  logic [CLIENTS-1:0] cl_bvalid;
  logic [1:0] cl_bresp;
  logic cl_illegal;
  logic cl_illegal_seen = 1'b0;

  // Note every illegal request that an arbiter reports
  always @(posedge clk) begin
    if (cl_illegal === 1'b1) cl_illegal_seen <= 1'b1;
  end
  logic m_awvalid;
  logic m_awready;
  logic [3:0] m_awid;
  logic [39:0] m_awaddr;
  logic [7:0] m_awlen;
  logic m_wvalid;
  logic m_wready;
  logic [255:0] m_wdata;
  logic [31:0] m_wstrb;
  logic m_wlast;
  logic m_bvalid;
  logic m_bready;
  logic [3:0] m_bid;
  logic [1:0] m_bresp;

  logic binl_aw_valid;
  logic [39:0] binl_aw_addr;
  logic [7:0] binl_aw_len;
  logic binl_w_valid;
  logic [255:0] binl_w_data;
  logic [31:0] binl_w_strb;
  logic binr_aw_valid;
  logic [39:0] binr_aw_addr;
  logic [7:0] binr_aw_len;
  logic binr_w_valid;
  logic [255:0] binr_w_data;
  logic [31:0] binr_w_strb;

  logic [31:0] table_words[1024];
  logic [255:0] expected[MAX_VERTICES];
  logic [MAP_WRITE_W-1:0] expected_maps[MAX_VERTICES];

  // Map store port and the writes it took, one queue a view
  logic map_wr_valid;
  logic map_wr_ready;
  logic map_wr_set;
  logic map_wr_view;
  logic [14:0] map_wr_vertex;
  logic [15:0] map_wr_saliency;
  logic [15:0] map_wr_edge;
  logic map_run;
  logic [MAP_WRITE_W-1:0] map_writes[2][$];
  logic map_set_seen[2][$];
  int map_hold_cycles;
  int map_stall_percent;
  int feat_stall_cycles;
  int sal_stall_cycles;

  // Links of the analysis path that the full-size run measures
  localparam int LINKS = 13;
  localparam string LINK_NAMES[LINKS] = '{
      "DRAM read beats",
      "frame fetch to unpack",
      "unpack to scaler",
      "scaler analysis pixels",
      "features input",
      "saliency input",
      "features to matcher",
      "left matches",
      "right matches",
      "left bin writes",
      "right bin writes",
      "map writes",
      "thumbnail samples"
  };
  localparam int ENDS = 6;
  localparam string END_NAMES[ENDS] = '{
      "frame fetch",
      "scaler",
      "scene cut",
      "left binner",
      "right binner",
      "saliency"
  };
  logic [LINKS-1:0] link_valid;
  logic [LINKS-1:0] link_ready;
  logic [ENDS-1:0] end_seen;
  int link_count[LINKS];
  int link_first[LINKS];
  int link_last[LINKS];
  int link_held[LINKS];
  int end_cycle[ENDS];
  int frame_start;
  bit full;
  bit inline_only;
  int watchdog_cycles;

  // Inline build: stream input, the stage with its frame-stream input, and a stand-in for the
  // render's share of the stream's ready
  logic inline_mode;
  logic [33:0] stream_words[$];
  logic [31:0] frame_words[FRAME_WORDS_MAX];
  logic [31:0] inline_table_words[1024];
  int stream_valid_percent;
  int render_ready_percent;
  logic vin_tvalid;
  logic vin_tready;
  logic [31:0] vin_tdata;
  logic vin_tuser;
  logic vin_tlast;
  logic vid_valid;
  logic vid_ready;
  logic [31:0] vid_data;
  logic vid_sof;
  logic vid_eol;
  logic vid_accept;
  logic render_ready;
  logic frame_allow;
  logic frame_start_pulse;
  logic frame_end_pulse;
  logic frame_truncated;
  logic frame_abort;
  logic sof_wait;
  logic inl_ana_start;
  logic frame_keep;
  logic inl_ana_done;
  logic inl_ana_truncated;
  logic inl_ana_scene_cut;
  logic [31:0] inl_ana_matches;
  logic inl_binl_aw_valid;
  logic [39:0] inl_binl_aw_addr;
  logic [7:0] inl_binl_aw_len;
  logic inl_binl_w_valid;
  logic [255:0] inl_binl_w_data;
  logic [31:0] inl_binl_w_strb;
  logic inl_binr_aw_valid;
  logic [39:0] inl_binr_aw_addr;
  logic [7:0] inl_binr_aw_len;
  logic inl_binr_w_valid;
  logic [255:0] inl_binr_w_data;
  logic [31:0] inl_binr_w_strb;
  logic inl_map_wr_valid;
  logic inl_map_wr_set;
  logic inl_map_wr_view;
  logic [14:0] inl_map_wr_vertex;
  logic [15:0] inl_map_wr_saliency;
  logic [15:0] inl_map_wr_edge;
  int aborts_seen;
  int abort_cycle;
  int vid_pixels;
  int inline_dones;
  int stream_held_cycles;
  int render_held_cycles;

  string build;
  int cycle;
  int mismatches;
  int done_count;
  int hold_cycles;

  always #0.833 clk = ~clk;

  amv_analysis_stage dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ana_start        (ana_start),
      .ana_set          (ana_set),
      .ana_frame        (ana_frame),
      .cfg_scratch      (scratch),
      .bin_start_allowed(bin_start_allowed),
      .ana_done         (ana_done),
      .ana_truncated    (ana_truncated),
      .ana_scene_cut    (ana_scene_cut),
      .ana_matches      (ana_matches),
      .rd_arvalid       (rd_arvalid),
      .rd_arready       (rd_arready),
      .rd_araddr        (rd_araddr),
      .rd_arlen         (rd_arlen),
      .rd_rvalid        (m_rvalid && m_rid == AMV_RID_ANALYSIS),
      .rd_rdata         (m_rdata),
      .rd_rresp         (m_rresp),
      .vid_valid        (1'b0),
      .vid_ready        (1'b0),
      .vid_accept       (),
      .vid_data         (32'd0),
      .vid_sof          (1'b0),
      .vid_eol          (1'b0),
      .vid_frame_end    (1'b0),
      .vid_truncated    (1'b0),
      .vid_frame_abort  (1'b0),
      .binl_aw_valid    (binl_aw_valid),
      .binl_aw_ready    (cl_awready[AMV_WID_BINNER_L]),
      .binl_aw_addr     (binl_aw_addr),
      .binl_aw_len      (binl_aw_len),
      .binl_w_valid     (binl_w_valid),
      .binl_w_ready     (cl_wready[AMV_WID_BINNER_L]),
      .binl_w_data      (binl_w_data),
      .binl_w_strb      (binl_w_strb),
      .binl_b_valid     (cl_bvalid[AMV_WID_BINNER_L] && !inline_mode),
      .binl_b_resp      (cl_bresp),
      .binr_aw_valid    (binr_aw_valid),
      .binr_aw_ready    (cl_awready[AMV_WID_BINNER_R]),
      .binr_aw_addr     (binr_aw_addr),
      .binr_aw_len      (binr_aw_len),
      .binr_w_valid     (binr_w_valid),
      .binr_w_ready     (cl_wready[AMV_WID_BINNER_R]),
      .binr_w_data      (binr_w_data),
      .binr_w_strb      (binr_w_strb),
      .binr_b_valid     (cl_bvalid[AMV_WID_BINNER_R] && !inline_mode),
      .binr_b_resp      (cl_bresp),
      .map_wr_valid     (map_wr_valid),
      .map_wr_ready     (map_wr_ready),
      .map_wr_set       (map_wr_set),
      .map_wr_view      (map_wr_view),
      .map_wr_vertex    (map_wr_vertex),
      .map_wr_saliency  (map_wr_saliency),
      .map_wr_edge      (map_wr_edge)
  );

  amv_stream_in u_stream_in (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_view_w    (ana_set[10:0]),
      .cfg_view_h    (ana_set[26:16]),
      .si_frame_allow(frame_allow),
      .si_frame_keep (frame_keep),
      .vin_tdata     (vin_tdata),
      .vin_tuser     (vin_tuser),
      .vin_tlast     (vin_tlast),
      .vin_tvalid    (vin_tvalid),
      .vin_tready    (vin_tready),
      .si_valid      (vid_valid),
      .si_ready      (vid_ready),
      .si_data       (vid_data),
      .si_sof        (vid_sof),
      .si_eol        (vid_eol),
      .si_frame_start(frame_start_pulse),
      .si_frame_end  (frame_end_pulse),
      .si_truncated  (frame_truncated),
      .si_frame_abort(frame_abort),
      .si_sof_wait   (sof_wait)
  );

  assign vid_ready = vid_accept & render_ready;

  amv_analysis_stage #(
      .INLINE(1)
  ) dut_inline (
      .clk              (clk),
      .rst_n            (rst_n),
      .ana_start        (inl_ana_start),
      .ana_set          (ana_set),
      .ana_frame        (ana_frame),
      .cfg_scratch      (scratch),
      .bin_start_allowed(bin_start_allowed),
      .ana_done         (inl_ana_done),
      .ana_truncated    (inl_ana_truncated),
      .ana_scene_cut    (inl_ana_scene_cut),
      .ana_matches      (inl_ana_matches),
      .rd_arvalid       (),
      .rd_arready       (1'b0),
      .rd_araddr        (),
      .rd_arlen         (),
      .rd_rvalid        (1'b0),
      .rd_rdata         (256'd0),
      .rd_rresp         (2'd0),
      .vid_valid        (vid_valid),
      .vid_ready        (vid_ready),
      .vid_accept       (vid_accept),
      .vid_data         (vid_data),
      .vid_sof          (vid_sof),
      .vid_eol          (vid_eol),
      .vid_frame_end    (frame_end_pulse),
      .vid_truncated    (frame_truncated),
      .vid_frame_abort  (frame_abort),
      .binl_aw_valid    (inl_binl_aw_valid),
      .binl_aw_ready    (cl_awready[AMV_WID_BINNER_L]),
      .binl_aw_addr     (inl_binl_aw_addr),
      .binl_aw_len      (inl_binl_aw_len),
      .binl_w_valid     (inl_binl_w_valid),
      .binl_w_ready     (cl_wready[AMV_WID_BINNER_L]),
      .binl_w_data      (inl_binl_w_data),
      .binl_w_strb      (inl_binl_w_strb),
      .binl_b_valid     (cl_bvalid[AMV_WID_BINNER_L] && inline_mode),
      .binl_b_resp      (cl_bresp),
      .binr_aw_valid    (inl_binr_aw_valid),
      .binr_aw_ready    (cl_awready[AMV_WID_BINNER_R]),
      .binr_aw_addr     (inl_binr_aw_addr),
      .binr_aw_len      (inl_binr_aw_len),
      .binr_w_valid     (inl_binr_w_valid),
      .binr_w_ready     (cl_wready[AMV_WID_BINNER_R]),
      .binr_w_data      (inl_binr_w_data),
      .binr_w_strb      (inl_binr_w_strb),
      .binr_b_valid     (cl_bvalid[AMV_WID_BINNER_R] && inline_mode),
      .binr_b_resp      (cl_bresp),
      .map_wr_valid     (inl_map_wr_valid),
      .map_wr_ready     (map_wr_ready),
      .map_wr_set       (inl_map_wr_set),
      .map_wr_view      (inl_map_wr_view),
      .map_wr_vertex    (inl_map_wr_vertex),
      .map_wr_saliency  (inl_map_wr_saliency),
      .map_wr_edge      (inl_map_wr_edge)
  );

  // Place the binners of the stage under test on their arbiter ports
  always_comb begin
    cl_awvalid = '0;
    cl_awaddr = '0;
    cl_awlen = '0;
    cl_wvalid = '0;
    cl_wdata = '0;
    cl_wstrb = '0;
    if (inline_mode) begin
      cl_awvalid[AMV_WID_BINNER_L] = inl_binl_aw_valid;
      cl_awaddr[AMV_WID_BINNER_L*40+:40] = inl_binl_aw_addr;
      cl_awlen[AMV_WID_BINNER_L*8+:8] = inl_binl_aw_len;
      cl_wvalid[AMV_WID_BINNER_L] = inl_binl_w_valid;
      cl_wdata[AMV_WID_BINNER_L*256+:256] = inl_binl_w_data;
      cl_wstrb[AMV_WID_BINNER_L*32+:32] = inl_binl_w_strb;
      cl_awvalid[AMV_WID_BINNER_R] = inl_binr_aw_valid;
      cl_awaddr[AMV_WID_BINNER_R*40+:40] = inl_binr_aw_addr;
      cl_awlen[AMV_WID_BINNER_R*8+:8] = inl_binr_aw_len;
      cl_wvalid[AMV_WID_BINNER_R] = inl_binr_w_valid;
      cl_wdata[AMV_WID_BINNER_R*256+:256] = inl_binr_w_data;
      cl_wstrb[AMV_WID_BINNER_R*32+:32] = inl_binr_w_strb;
    end else begin
      cl_awvalid[AMV_WID_BINNER_L] = binl_aw_valid;
      cl_awaddr[AMV_WID_BINNER_L*40+:40] = binl_aw_addr;
      cl_awlen[AMV_WID_BINNER_L*8+:8] = binl_aw_len;
      cl_wvalid[AMV_WID_BINNER_L] = binl_w_valid;
      cl_wdata[AMV_WID_BINNER_L*256+:256] = binl_w_data;
      cl_wstrb[AMV_WID_BINNER_L*32+:32] = binl_w_strb;
      cl_awvalid[AMV_WID_BINNER_R] = binr_aw_valid;
      cl_awaddr[AMV_WID_BINNER_R*40+:40] = binr_aw_addr;
      cl_awlen[AMV_WID_BINNER_R*8+:8] = binr_aw_len;
      cl_wvalid[AMV_WID_BINNER_R] = binr_w_valid;
      cl_wdata[AMV_WID_BINNER_R*256+:256] = binr_w_data;
      cl_wstrb[AMV_WID_BINNER_R*32+:32] = binr_w_strb;
    end
  end

  amv_axi_wr_arb u_wr_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .cl_awvalid(cl_awvalid),
      .cl_awready(cl_awready),
      .cl_awaddr (cl_awaddr),
      .cl_awlen  (cl_awlen),
      .cl_wvalid (cl_wvalid),
      .cl_wready (cl_wready),
      .cl_wdata  (cl_wdata),
      .cl_wstrb  (cl_wstrb),
      .cl_bvalid (cl_bvalid),
      .cl_bresp  (cl_bresp),
      .illegal_valid (cl_illegal),
      .illegal_client(),
      .illegal_check (),
      .m_awvalid (m_awvalid),
      .m_awready (m_awready),
      .m_awid    (m_awid),
      .m_awaddr  (m_awaddr),
      .m_awlen   (m_awlen),
      .m_wvalid  (m_wvalid),
      .m_wready  (m_wready),
      .m_wdata   (m_wdata),
      .m_wstrb   (m_wstrb),
      .m_wlast   (m_wlast),
      .m_bvalid  (m_bvalid),
      .m_bready  (m_bready),
      .m_bid     (m_bid),
      .m_bresp   (m_bresp)
  );

  // The analysis client is the only reader, so its ID goes straight to the DRAM
  amv_axi_dram #(
      .NAME("dram")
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
      .arid   (AMV_RID_ANALYSIS),
      .araddr (rd_araddr),
      .arlen  (rd_arlen),
      .arsize (3'd5),
      .arburst(2'd1),
      .arcache(4'b0011),
      .arprot (3'd0),
      .arvalid(rd_arvalid),
      .arready(rd_arready),
      .rid    (m_rid),
      .rdata  (m_rdata),
      .rresp  (m_rresp),
      .rlast  (m_rlast),
      .rvalid (m_rvalid),
      .rready (1'b1)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $fatal(1, "watchdog: %0d done pulses after %0d cycles", done_count, cycle);
    end
  end

  // Hold the binners' writes back for a while, as a solve of the set would
  always @(posedge clk) begin
    bin_start_allowed <= (hold_cycles == 0);
    if (hold_cycles > 0) begin
      hold_cycles <= hold_cycles - 1;
    end
    if (rst_n && ana_done) begin
      done_count++;
    end
  end

  // Take map writes as the store would: never in reset or the cycle after it, held off while a
  // solve reads the set, and with random stalls
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_run <= 1'b0;
      map_wr_ready <= 1'b0;
    end else begin
      map_run <= 1'b1;
      map_wr_ready <= map_run && map_hold_cycles == 0 && $urandom_range(99) >= map_stall_percent;
      if (map_hold_cycles > 0) begin
        map_hold_cycles <= map_hold_cycles - 1;
      end
      if (map_wr_valid && map_wr_ready) begin
        map_writes[map_wr_view].push_back({map_wr_vertex, map_wr_edge, map_wr_saliency});
        map_set_seen[map_wr_view].push_back(map_wr_set);
      end
      if (inl_map_wr_valid && map_wr_ready) begin
        map_writes[inl_map_wr_view].push_back({inl_map_wr_vertex, inl_map_wr_edge,
                                               inl_map_wr_saliency});
        map_set_seen[inl_map_wr_view].push_back(inl_map_wr_set);
      end
    end
  end

  // Stream source with random gaps, holding each pixel until taken, and the render's share of
  // the stream's ready
  always @(posedge clk) begin
    render_ready <= $urandom_range(1, 100) <= render_ready_percent;
    if (!rst_n) begin
      vin_tvalid <= 1'b0;
    end else if (!vin_tvalid || vin_tready) begin
      if (stream_words.size() != 0 && $urandom_range(1, 100) <= stream_valid_percent) begin
        vin_tvalid <= 1'b1;
        {vin_tlast, vin_tuser, vin_tdata} <= stream_words.pop_front();
      end else begin
        vin_tvalid <= 1'b0;
      end
    end
  end

  // Count abort pulses, inline done pulses and the cycles in which the stream waits on each
  // consumer
  always @(posedge clk) begin
    if (rst_n) begin
      aborts_seen += frame_abort;
      if (frame_abort) abort_cycle = cycle;
      vid_pixels += vid_valid && vid_ready;
      inline_dones += inl_ana_done;
      if (vid_valid && !vid_accept && dut_inline.gate_open) begin
        stream_held_cycles++;
      end
      if (vid_valid && vid_accept && !render_ready) begin
        render_held_cycles++;
      end
    end
  end

  // Count the cycles in which one branch of the analysis stream holds the other back
  always @(posedge clk) begin
    if (rst_n && dut.pix_valid && !dut.pix_ready) begin
      if (!dut.pix_feat_in_ready && !dut.pix_feat_taken) begin
        feat_stall_cycles++;
      end
      if (!dut.pix_sal_in_ready && !dut.pix_sal_taken) begin
        sal_stall_cycles++;
      end
    end
  end

  // Probe links and end pulses, last index first
  always_comb begin
    link_valid = {
      dut.thumb_valid,
      map_wr_valid,
      binr_w_valid,
      binl_w_valid,
      dut.right_valid,
      dut.left_valid,
      dut.feat_valid,
      dut.sal_pix_valid,
      dut.feat_pix_valid,
      dut.pix_valid,
      dut.up_valid,
      dut.fr_valid,
      m_rvalid && m_rid == AMV_RID_ANALYSIS
    };
    link_ready = {
      dut.thumb_ready,
      map_wr_ready,
      cl_wready[AMV_WID_BINNER_R],
      cl_wready[AMV_WID_BINNER_L],
      dut.right_ready,
      dut.left_ready,
      dut.feat_ready,
      dut.sal_pix_ready,
      dut.feat_pix_ready,
      dut.pix_ready,
      dut.up_ready,
      dut.fr_ready,
      1'b1
    };
    end_seen = {
      dut.sal_done, dut.binr_done, dut.binl_done, dut.cut_done, dut.scaler_done, dut.fetch_done
    };
  end

  // Count transfers and held cycles of each link since the frame started
  always @(posedge clk) begin
    if (rst_n) begin
      for (int link = 0; link < LINKS; link++) begin
        if (link_valid[link] && link_ready[link]) begin
          if (link_count[link] == 0) begin
            link_first[link] = cycle - frame_start;
          end
          link_last[link] = cycle - frame_start;
          link_count[link]++;
        end
        if (link_valid[link] && !link_ready[link]) begin
          link_held[link]++;
        end
      end
      for (int index = 0; index < ENDS; index++) begin
        if (end_seen[index]) begin
          end_cycle[index] = cycle - frame_start;
        end
      end
    end
  end

  task automatic clear_links();
    for (int link = 0; link < LINKS; link++) begin
      link_count[link] = 0;
      link_first[link] = 0;
      link_last[link]  = 0;
      link_held[link]  = 0;
    end
    for (int index = 0; index < ENDS; index++) begin
      end_cycle[index] = -1;
    end
  endtask

  // Print when each unit ended and how fast each link ran
  task automatic report_links();
    $display("full: %-24s %10s", "unit", "end cycle");
    for (int index = 0; index < ENDS; index++) begin
      $display("full: %-24s %10d", END_NAMES[index], end_cycle[index]);
    end
    $display("full: %-24s %9s %9s %9s %9s %11s", "link", "transfers", "first", "last", "held",
             "cycles each");
    for (int link = 0; link < LINKS; link++) begin
      real spacing;
      spacing = (link_count[link] > 1) ?
          real'(link_last[link] - link_first[link]) / real'(link_count[link] - 1) : 0.0;
      $display("full: %-24s %9d %9d %9d %9d %11.2f", LINK_NAMES[link], link_count[link],
               link_first[link], link_last[link], link_held[link], spacing);
    end
  endtask

  // DRAM with read and write latency but no backpressure, as seen by a lone client
  task automatic memory_measure();
    dram.aw_ready_percent  = 100;
    dram.w_ready_percent   = 100;
    dram.ar_ready_percent  = 100;
    dram.r_valid_percent   = 100;
    dram.read_latency_min  = 80;
    dram.read_latency_max  = 160;
    dram.write_latency_min = 20;
    dram.write_latency_max = 100;
  endtask

  function automatic int row_word(input int frame, input int index);
    return table_words[3+frame*ROW_WORDS+index];
  endfunction

  // Start a frame and reset every unit part-way, leaving the reset asserted; no done pulse may
  // follow
  task automatic abort_frame(input int frame, input int cycles);
    int done_before;
    for (int word = 0; word < SET_WORDS; word++) begin
      ana_set[32*word+:32] = row_word(frame, word);
    end
    ana_frame = '0;
    ana_frame[AMV_FRAME_DESC_LSB+AMV_DESC_IN_ADDR_LSB+:40] = row_word(frame, SET_WORDS);
    ana_frame[AMV_FRAME_DESC_LSB+AMV_DESC_IN_STRIDE_LSB+:32] = row_word(frame, SET_WORDS + 1);
    ana_frame[AMV_FRAME_BIN_SET_BIT] = row_word(frame, SET_WORDS + 2);
    void'(dram.load_file32($sformatf("%s/frame%0d.hex", build, frame), row_word(frame, SET_WORDS)));
    repeat (2) @(negedge clk);
    done_before = done_count;
    for (int view = 0; view < 2; view++) begin
      map_writes[view].delete();
      map_set_seen[view].delete();
    end
    @(negedge clk);
    ana_start = 1'b1;
    @(negedge clk);
    ana_start = 1'b0;
    repeat (cycles) @(negedge clk);
    $display("frame %0d: reset after %0d cycles", frame, cycles);
    rst_n = 1'b0;
    repeat (4) begin
      @(negedge clk);
      if (rd_arvalid !== 1'b0 || binl_aw_valid !== 1'b0 || binr_aw_valid !== 1'b0 ||
          binl_w_valid !== 1'b0 || binr_w_valid !== 1'b0 || map_wr_valid !== 1'b0 ||
          ana_done !== 1'b0) begin
        mismatches++;
        $error("request or done during reset");
      end
    end
    $display("frame %0d: %0d and %0d map writes taken before the reset", frame,
             map_writes[0].size(), map_writes[1].size());
    if (done_count != done_before) begin
      mismatches++;
      $error("done pulse from the frame cut by the reset");
    end
  endtask

  // Start one frame and check its flags, match count, both bin blocks and the map writes of both
  // views. After an abort the reset ends and the start comes in the same cycle.
  task automatic run_frame(input int frame, input bit after_reset);
    int start_cycle;
    int bin_hold;
    int vertices;
    int bin_set;
    for (int word = 0; word < SET_WORDS; word++) begin
      ana_set[32*word+:32] = row_word(frame, word);
    end
    ana_frame = '0;
    ana_frame[AMV_FRAME_DESC_LSB+AMV_DESC_IN_ADDR_LSB+:40] = row_word(frame, SET_WORDS);
    ana_frame[AMV_FRAME_DESC_LSB+AMV_DESC_IN_STRIDE_LSB+:32] = row_word(frame, SET_WORDS + 1);
    bin_set = row_word(frame, SET_WORDS + 2);
    ana_frame[AMV_FRAME_BIN_SET_BIT] = bin_set[0];
    vertices = row_word(frame, SET_WORDS + 5);
    void'(dram.load_file32($sformatf("%s/frame%0d.hex", build, frame), row_word(frame, SET_WORDS)));
    for (int view = 0; view < 2; view++) begin
      map_writes[view].delete();
      map_set_seen[view].delete();
    end
    feat_stall_cycles = 0;
    sal_stall_cycles = 0;
    bin_hold = hold_cycles;
    if (after_reset) begin
      rst_n = 1'b1;
    end else begin
      @(negedge clk);
    end
    clear_links();
    frame_start = cycle;
    ana_start   = 1'b1;
    @(negedge clk);
    ana_start   = 1'b0;
    start_cycle = cycle;
    if (after_reset && (rd_arvalid !== 1'b0 || map_wr_valid !== 1'b0 || ana_done !== 1'b0)) begin
      mismatches++;
      $error("request or done in the first cycle after reset");
    end
    $display(
        "frame %0d: started, bin set %0d, binner writes held for %0d cycles, map writes for %0d",
        frame, bin_set, hold_cycles, map_hold_cycles);
    wait (ana_done);
    @(negedge clk);
    if (full) begin
      report_links();
      $display("full: %0d cycles from ana_start to ana_done, frame period %0d",
               cycle - start_cycle, FRAME_PERIOD);
      if (cycle - start_cycle > FRAME_PERIOD) begin
        mismatches++;
        $error("full: the analysis path misses the frame period by %0d cycles",
               cycle - start_cycle - FRAME_PERIOD);
      end
    end
    $display("frame %0d: done after %0d cycles, %0d matches, scene cut %0d, truncated %0d", frame,
             cycle - start_cycle, ana_matches, ana_scene_cut, ana_truncated);
    $display("frame %0d: analysis stream held %0d cycles by features, %0d by saliency", frame,
             feat_stall_cycles, sal_stall_cycles);
    if (bin_hold > 0 && feat_stall_cycles == 0) begin
      mismatches++;
      $error("frame %0d: held bin writes never backed the features up to the stream", frame);
    end
    if (ana_matches !== row_word(frame, SET_WORDS + 3)) begin
      mismatches++;
      $error("frame %0d: %0d matches, expected %0d", frame, ana_matches, row_word(frame,
                                                                                  SET_WORDS + 3));
    end
    if (ana_scene_cut !== row_word(frame, SET_WORDS + 4) || ana_truncated !== 1'b0) begin
      mismatches++;
      $error("frame %0d: scene cut %0d truncated %0d, expected %0d and 0", frame, ana_scene_cut,
             ana_truncated, row_word(frame, SET_WORDS + 4));
    end
    compare_results("", frame, bin_set, vertices);
  endtask

  function automatic logic [31:0] inline_word(input int frame, input int index);
    return inline_table_words[3+frame*ROW_WORDS+index];
  endfunction

  // Queue one frame of the inline sequence at the stream source: every pixel, or the first
  // cut_at pixels when an early start of frame cuts it short
  task automatic queue_frame(input int frame, input logic [31:0] cut_at);
    int width;
    int height;
    int length;
    width  = inline_word(frame, 0) & 32'h7FF;
    height = (inline_word(frame, 0) >> 16) & 32'h7FF;
    length = (cut_at == NO_CUT) ? 2 * width * height : cut_at;
    $readmemh($sformatf("%s/inline_frame%0d.hex", build, frame), frame_words);
    for (int index = 0; index < length; index++) begin
      stream_words.push_back({index % (2 * width) == 2 * width - 1, index == 0, frame_words[index]});
    end
  endtask

  // Take one start of frame as the scheduler does: start the analysis and let the start of frame
  // in, or let it in to be dropped at the input
  task automatic let_in(input int frame, input bit keep);
    int bin_set;
    wait (sof_wait);
    @(negedge clk);
    for (int word = 0; word < SET_WORDS; word++) begin
      ana_set[32*word+:32] = inline_word(frame, word);
    end
    bin_set = inline_word(frame, SET_WORDS + 2);
    ana_frame = '0;
    ana_frame[AMV_FRAME_BIN_SET_BIT] = bin_set[0];
    for (int view = 0; view < 2; view++) begin
      map_writes[view].delete();
      map_set_seen[view].delete();
    end
    dram.clear_memory();
    repeat (3) @(negedge clk);
    if (keep) begin
      inl_ana_start = 1'b1;
      @(negedge clk);
      inl_ana_start = 1'b0;
    end
    frame_keep  = keep;
    frame_allow = 1'b1;
    wait (frame_start_pulse);
    @(negedge clk);
    frame_allow = 1'b0;
  endtask

  // Run one inline frame from its start of frame to its done pulse and check it
  task automatic inline_frame(input int frame);
    int start_cycle;
    int aborts_before;
    int held_before;
    bit cut_short;
    cut_short = inline_word(frame, SET_WORDS) != NO_CUT;
    aborts_before = aborts_seen;
    held_before = stream_held_cycles;
    let_in(frame, 1'b1);
    start_cycle = cycle;
    $display("inline_frame %0d: started, bin set %0d, %s", frame, inline_word(frame, SET_WORDS + 2),
             cut_short ? "cut short by an early start of frame" : "whole");
    wait (inl_ana_done);
    @(negedge clk);
    $display("inline_frame %0d: done after %0d cycles, %0d matches, scene cut %0d, truncated %0d",
             frame, cycle - start_cycle, inl_ana_matches, inl_ana_scene_cut, inl_ana_truncated);
    $display("inline_frame %0d: stream held %0d cycles by the analysis", frame,
             stream_held_cycles - held_before);
    if (aborts_seen - aborts_before != int'(cut_short)) begin
      mismatches++;
      $error("inline_frame %0d: %0d abort pulses, expected %0d", frame, aborts_seen - aborts_before,
             cut_short);
    end

    // A frame cut short is aborted: truncated, no scene cut, and done soon after the abort
    if (cut_short) begin
      $display("inline_frame %0d: done %0d cycles after the abort pulse", frame, cycle - abort_cycle);
      if (inl_ana_truncated !== 1'b1 || inl_ana_scene_cut !== 1'b0 ||
          cycle - abort_cycle > ABORT_DONE_CYCLES) begin
        mismatches++;
        $error("inline_frame %0d: truncated %0d, scene cut %0d, done %0d cycles after the abort",
               frame, inl_ana_truncated, inl_ana_scene_cut, cycle - abort_cycle);
      end
      return;
    end
    if (inline_word(frame, SET_WORDS + 4) == EITHER) begin
      $display("inline_frame %0d: scene cut %0d, either answer possible", frame, inl_ana_scene_cut);
    end
    if (inl_ana_matches !== inline_word(frame, SET_WORDS + 3) ||
        (inline_word(frame, SET_WORDS + 4) != EITHER &&
         inl_ana_scene_cut !== inline_word(frame, SET_WORDS + 4)) ||
        inl_ana_truncated !== 1'b0) begin
      mismatches++;
      $error("inline_frame %0d: %0d matches, scene cut %0d, truncated %0d, expected %0d, %0d and 0",
             frame, inl_ana_matches, inl_ana_scene_cut, inl_ana_truncated,
             inline_word(frame, SET_WORDS + 3), inline_word(frame, SET_WORDS + 4));
    end
    compare_results("inline_", frame, inline_word(frame, SET_WORDS + 2),
                    inline_word(frame, SET_WORDS + 5));
  endtask

  // Inline sequence: a frame dropped at the input, a whole frame, a frame cut short by an early
  // start of frame, and a whole frame in the same sets
  task automatic run_inline();
    int dones_before;
    int vid_before;
    $readmemh({build, "/inline_table.hex"}, inline_table_words);
    inline_mode = 1'b1;
    stream_valid_percent = 90;
    render_ready_percent = 90;
    queue_frame(0, NO_CUT);
    for (int frame = 0; frame < inline_table_words[0]; frame++) begin
      queue_frame(frame, inline_word(frame, SET_WORDS));
    end
    $display("inline: %0d pixels queued at the stream input", stream_words.size());
    dones_before = inline_dones;
    vid_before = vid_pixels;
    let_in(0, 1'b0);
    wait (sof_wait);
    repeat (200) @(negedge clk);
    $display("inline: dropped frame passed, %0d pixels in the frame stream, %0d map writes, %0d done pulses",
             vid_pixels - vid_before, map_writes[0].size() + map_writes[1].size(),
             inline_dones - dones_before);
    if (vid_pixels != vid_before || map_writes[0].size() + map_writes[1].size() != 0 ||
        inline_dones != dones_before) begin
      mismatches++;
      $error("inline: the dropped frame reached the analysis");
    end
    for (int frame = 0; frame < inline_table_words[0]; frame++) begin
      inline_frame(frame);
    end
    repeat (2) @(negedge clk);
    if (stream_words.size() != 0) begin
      mismatches++;
      $error("inline: %0d pixels never taken", stream_words.size());
    end
    $display("inline: %0d frames, stream held %0d cycles by the render stand-in", inline_dones -
             dones_before, render_held_cycles);
    if (inline_dones - dones_before != inline_table_words[0]) begin
      mismatches++;
      $error("inline: %0d done pulses for %0d frames", inline_dones - dones_before,
             inline_table_words[0]);
    end
  endtask

  // Compare both bin blocks and the map writes of both views with the model
  task automatic compare_results(input string prefix, input int frame, input int bin_set,
                                 input int vertices);
    logic [39:0] base;
    for (int view = 0; view < 2; view++) begin
      int wrong = 0;
      $readmemh($sformatf("%s/%sbins%0d_%0d.hex", build, prefix, frame, view), expected);
      base = scratch + table_words[2] * (2 * bin_set + view);
      for (int vertex = 0; vertex < vertices; vertex++) begin
        logic [255:0] got;
        got = dram.read_word(base + 32 * vertex);
        if (!dram.written(base + 32 * vertex) || got !== expected[vertex]) begin
          wrong++;
          if (wrong <= 5) begin
            $error("%sframe %0d view %0d vertex %0d: got %064h, expected %064h", prefix, frame, view, vertex,
                   got, expected[vertex]);
          end
        end
      end
      $display("%sframe %0d view %0d: %0d bin words compared, %0d wrong", prefix, frame, view, vertices,
               wrong);
      mismatches += wrong;
    end
    for (int view = 0; view < 2; view++) begin
      int wrong = 0;
      $readmemh($sformatf("%s/%smaps%0d_%0d.hex", build, prefix, frame, view), expected_maps);
      if (map_writes[view].size() != vertices) begin
        wrong++;
        $error("%sframe %0d view %0d: %0d map writes before done, expected %0d", prefix, frame, view,
               map_writes[view].size(), vertices);
      end
      for (int index = 0; index < map_writes[view].size() && index < vertices; index++) begin
        if (map_writes[view][index] !== expected_maps[index] ||
            map_set_seen[view][index] !== bin_set[0]) begin
          wrong++;
          if (wrong <= 5) begin
            $error("%sframe %0d view %0d map write %0d: set %0d, %012h, expected set %0d, %012h",
                   prefix, frame, view, index, map_set_seen[view][index], map_writes[view][index], bin_set,
                   expected_maps[index]);
          end
        end
      end
      $display("%sframe %0d view %0d: %0d map writes compared, %0d wrong", prefix, frame, view,
               map_writes[view].size(), wrong);
      mismatches += wrong;
    end
  endtask

  initial begin
    ana_start = 1'b0;
    ana_set = '0;
    ana_frame = '0;
    map_hold_cycles = 0;
    map_stall_percent = 0;
    inline_mode = 1'b0;
    inl_ana_start = 1'b0;
    frame_keep = 1'b1;
    vid_pixels = 0;
    frame_allow = 1'b0;
    stream_valid_percent = 0;
    render_ready_percent = 100;
    aborts_seen = 0;
    inline_dones = 0;
    stream_held_cycles = 0;
    render_held_cycles = 0;

    // Fall behind the design's processes, so that its asynchronous resets act on the random
    // start state
    #0 rst_n = 1'b0;
    full = $test$plusargs("full");
    inline_only = $test$plusargs("inline_only");
    watchdog_cycles = full ? FULL_WATCHDOG_CYCLES : WATCHDOG_CYCLES;
    if (!$value$plusargs("build=%s", build)) begin
      $fatal(1, "missing +build=<dir>");
    end
    if (full) begin
      memory_measure();
    end
    $readmemh({build, "/table.hex"}, table_words);
    scratch = table_words[1];
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    for (int frame = 0; full && frame < table_words[0]; frame++) begin
      hold_cycles = 0;
      run_frame(frame, 1'b0);
    end

    // Hold the binner writes in the last frame but one, and reset the last part-way and run it
    // again
    for (int frame = 0; !full && !inline_only && frame < table_words[0]; frame++) begin
      hold_cycles = (frame == table_words[0] - 2) ? 600000 : 0;
      map_stall_percent = (frame == 0) ? 0 : 40;
      if (frame == table_words[0] - 1) begin
        abort_frame(frame, 150000);
        map_hold_cycles = 300000;
      end
      run_frame(frame, frame == table_words[0] - 1);
    end

    if (!full) begin
      hold_cycles = 0;
      map_hold_cycles = 0;
      map_stall_percent = 20;
      run_inline();
    end

    repeat (4) @(posedge clk);
    if (done_count != (inline_only ? 0 : table_words[0])) begin
      mismatches++;
      $error("%0d done pulses for %0d frames", done_count, table_words[0]);
    end
    if (dram.error_count != 0) begin
      mismatches++;
      $error("the DRAM model reported %0d protocol errors", dram.error_count);
    end
    if (cl_illegal_seen) begin
      mismatches++;
      $error("the write arbiter reported an illegal request");
    end
    $display("analysis_stage: %0d frames, %0d mismatches", table_words[0], mismatches);
    if (mismatches != 0) begin
      $fatal(1, "TEST FAILED: %0d mismatches", mismatches);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Assertions held off up to the first clock edge, as the last process so that the
  // processes above keep their random seeds
  `include "dv/amv_first_edge_hold.svh"
  `AMV_FIRST_EDGE_HOLD(clk, clk,)

endmodule
