// Feeder read client with two streams
module amv_asm_feed_fetch #(
    parameter integer DEPTH  = 32,
    parameter integer ADDR_W = 5
) (
    clk,
    rst_n,
    fetch_start,
    fetch_base,
    fetch_passes,
    fetch_pass_stride,
    fetch_segments,
    fetch_seg_beats,
    fetch_seg_stride,
    fetch_stop,
    fetch_idle,
    fetch_empty,
    cl_arvalid,
    cl_arready,
    cl_araddr,
    cl_arlen,
    cl_rvalid,
    cl_rdata,
    cl_rlast,
    out_valid,
    out_ready,
    out_data
);

  `include "amv_axi.vh"

  localparam integer STREAMS = 2;
  localparam integer PASS_W = 2;
  localparam integer PASS_STRIDE_W = 26;
  localparam integer SEGMENTS_W = 8;
  localparam integer SEG_STRIDE_W = 13;
  localparam integer BEAT_W = 15;

  input wire clk;
  input wire rst_n;
  input wire fetch_start;
  input wire [STREAMS*AMV_AXI_ADDR_W-1:0] fetch_base;
  input wire [PASS_W-1:0] fetch_passes;
  input wire [PASS_STRIDE_W-1:0] fetch_pass_stride;
  input wire [SEGMENTS_W-1:0] fetch_segments;
  input wire [BEAT_W-1:0] fetch_seg_beats;
  input wire [SEG_STRIDE_W-1:0] fetch_seg_stride;
  input wire fetch_stop;
  output wire fetch_idle;
  output wire fetch_empty;
  output wire cl_arvalid;
  input wire cl_arready;
  output wire [AMV_AXI_ADDR_W-1:0] cl_araddr;
  output wire [AMV_AXI_LEN_W-1:0] cl_arlen;
  input wire cl_rvalid;
  input wire [AMV_AXI_DATA_W-1:0] cl_rdata;
  input wire cl_rlast;
  output wire [STREAMS-1:0] out_valid;
  input wire [STREAMS-1:0] out_ready;
  output wire [STREAMS*AMV_AXI_DATA_W-1:0] out_data;

  localparam integer BEAT_SHIFT = 5;
  localparam integer PAGE_BEATS = 128;
  localparam integer PAGE_BEAT_W = 8;
  localparam integer LEN_W = 5;
  localparam integer ROUTE_DEPTH = 8;
  localparam integer ROUTE_ADDR_W = 3;
  localparam integer LEVEL_W = ADDR_W + 1;
  localparam integer ROOM_W = ADDR_W + 2;

  reg     [       STREAMS-1:0] active;
  reg     [       STREAMS-1:0] cool;
  reg     [        PASS_W-1:0] pass_left       [0:STREAMS-1];
  reg     [    SEGMENTS_W-1:0] seg_left        [0:STREAMS-1];
  reg     [        BEAT_W-1:0] beat_left       [0:STREAMS-1];
  reg     [AMV_AXI_ADDR_W-1:0] addr            [0:STREAMS-1];
  reg     [AMV_AXI_ADDR_W-1:0] seg_addr        [0:STREAMS-1];
  reg     [AMV_AXI_ADDR_W-1:0] pass_addr       [0:STREAMS-1];
  reg     [         LEN_W-1:0] len_q           [0:STREAMS-1];
  reg     [       LEVEL_W-1:0] reserved        [0:STREAMS-1];

  reg     [ PASS_STRIDE_W-1:0] pass_stride_cfg;
  reg     [    SEGMENTS_W-1:0] segments_cfg;
  reg     [        BEAT_W-1:0] seg_beats_cfg;
  reg     [  SEG_STRIDE_W-1:0] seg_stride_cfg;

  reg                          req_valid;
  reg     [AMV_AXI_ADDR_W-1:0] req_addr;
  reg     [         LEN_W-1:0] req_len;
  reg                          last_grant;

  wire    [       STREAMS-1:0] candidate;
  wire    [       STREAMS-1:0] grant;
  wire                         load;
  wire                         route_in_ready;
  wire                         route_valid;
  wire                         route_stream;
  wire    [    ROUTE_ADDR_W:0] route_level;
  wire    [       LEVEL_W-1:0] buffer_level    [0:STREAMS-1];
  wire    [       STREAMS-1:0] beat_in;

  integer                      s;

  // Burst length and room per stream
  genvar g;
  generate
    for (g = 0; g < STREAMS; g = g + 1) begin : g_stream
      wire [PAGE_BEAT_W-1:0] page_left = PAGE_BEATS[PAGE_BEAT_W-1:0] -
                                         {1'b0, addr[g][11:BEAT_SHIFT]};
      wire [ROOM_W-1:0] used = {1'b0, buffer_level[g]} + {1'b0, reserved[g]} +
                               {{(ROOM_W - LEN_W) {1'b0}}, len_q[g]};
      assign candidate[g] = active[g] & ~cool[g] & (used <= DEPTH[ROOM_W-1:0]);

      // Keep the next burst length in a register, off the grant path
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          len_q[g] <= {LEN_W{1'b0}};
        end else if (beat_left[g] <= AMV_AXI_BURST_MAX[BEAT_W-1:0] &&
                   beat_left[g] <= {{(BEAT_W - PAGE_BEAT_W) {1'b0}}, page_left}) begin
          len_q[g] <= beat_left[g][LEN_W-1:0];
        end else if (page_left < AMV_AXI_BURST_MAX[PAGE_BEAT_W-1:0]) begin
          len_q[g] <= page_left[LEN_W-1:0];
        end else begin
          len_q[g] <= AMV_AXI_BURST_MAX[LEN_W-1:0];
        end
      end

      amv_sync_fifo #(
          .WIDTH (AMV_AXI_DATA_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_buffer (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (beat_in[g]),
          .in_ready (),
          .in_data  (cl_rdata),
          .out_valid(out_valid[g]),
          .out_ready(out_ready[g]),
          .out_data (out_data[g*AMV_AXI_DATA_W+:AMV_AXI_DATA_W]),
          .level    (buffer_level[g])
      );

      assign beat_in[g] = cl_rvalid & route_valid & (route_stream == g);
    end
  endgenerate

  // Alternate between the streams when both can go
  assign grant[0] = candidate[0] & (~candidate[1] | last_grant);
  assign grant[1] = candidate[1] & (~candidate[0] | ~last_grant);
  assign load = (|grant) & ~fetch_stop & route_in_ready & (~req_valid | cl_arready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid  <= 1'b0;
      last_grant <= 1'b0;
    end else begin
      if (load) begin
        req_valid  <= 1'b1;
        last_grant <= grant[1];
      end else if (cl_arready) begin
        req_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      req_addr <= grant[1] ? addr[1] : addr[0];
      req_len  <= grant[1] ? len_q[1] : len_q[0];
    end
  end

  assign cl_arvalid = req_valid;
  assign cl_araddr  = req_addr;
  assign cl_arlen   = {{(AMV_AXI_LEN_W - LEN_W) {1'b0}}, req_len - 1'b1};

  // Stream of each burst in flight; the client's bursts return in order
  amv_sync_fifo #(
      .WIDTH (1),
      .DEPTH (ROUTE_DEPTH),
      .ADDR_W(ROUTE_ADDR_W)
  ) u_route (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load),
      .in_ready (route_in_ready),
      .in_data  (grant[1]),
      .out_valid(route_valid),
      .out_ready(cl_rvalid & cl_rlast),
      .out_data (route_stream),
      .level    (route_level)
  );

  assign fetch_idle = ~req_valid & (route_level == {(ROUTE_ADDR_W + 1) {1'b0}});
  assign fetch_empty = (buffer_level[0] == {LEVEL_W{1'b0}}) & (buffer_level[1] == {LEVEL_W{1'b0}});

  // Take the region shape at the start
  always @(posedge clk) begin
    if (fetch_start) begin
      pass_stride_cfg <= fetch_pass_stride;
      segments_cfg    <= fetch_segments;
      seg_beats_cfg   <= fetch_seg_beats;
      seg_stride_cfg  <= fetch_seg_stride;
    end
  end

  // Walk passes, segments and bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= {STREAMS{1'b0}};
      cool   <= {STREAMS{1'b0}};
      for (s = 0; s < STREAMS; s = s + 1) begin
        pass_left[s] <= 2'd0;
        seg_left[s]  <= 8'd0;
        beat_left[s] <= {BEAT_W{1'b0}};
        reserved[s]  <= {LEVEL_W{1'b0}};
      end
    end else begin
      for (s = 0; s < STREAMS; s = s + 1) begin
        cool[s] <= (load & grant[s]) | fetch_start;
        reserved[s] <= reserved[s] + ((load & grant[s]) ? {{(LEVEL_W - LEN_W) {1'b0}}, len_q[s]} :
                                                          {LEVEL_W{1'b0}})
                                   - {{(LEVEL_W - 1) {1'b0}}, beat_in[s]};
        if (fetch_stop) begin
          active[s] <= 1'b0;
        end else if (fetch_start) begin
          active[s]    <= (fetch_passes != 2'd0);
          pass_left[s] <= fetch_passes;
          seg_left[s]  <= fetch_segments;
          beat_left[s] <= fetch_seg_beats;
        end else if (load && grant[s]) begin
          if (beat_left[s] != {{(BEAT_W - LEN_W) {1'b0}}, len_q[s]}) begin
            beat_left[s] <= beat_left[s] - {{(BEAT_W - LEN_W) {1'b0}}, len_q[s]};
          end else if (seg_left[s] != 8'd1) begin
            seg_left[s]  <= seg_left[s] - 8'd1;
            beat_left[s] <= seg_beats_cfg;
          end else if (pass_left[s] != 2'd1) begin
            pass_left[s] <= pass_left[s] - 2'd1;
            seg_left[s]  <= segments_cfg;
            beat_left[s] <= seg_beats_cfg;
          end else begin
            active[s] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < STREAMS; s = s + 1) begin
      if (fetch_start) begin
        addr[s]      <= fetch_base[s*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W];
        seg_addr[s]  <= fetch_base[s*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W];
        pass_addr[s] <= fetch_base[s*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W];
      end else if (load && grant[s]) begin
        if (beat_left[s] != {{(BEAT_W - LEN_W) {1'b0}}, len_q[s]}) begin
          addr[s] <= addr[s] + {{(AMV_AXI_ADDR_W - LEN_W - BEAT_SHIFT) {1'b0}}, len_q[s],
                                {BEAT_SHIFT{1'b0}}};
        end else if (seg_left[s] != 8'd1) begin
          addr[s]     <= seg_addr[s] + {27'd0, seg_stride_cfg};
          seg_addr[s] <= seg_addr[s] + {27'd0, seg_stride_cfg};
        end else begin
          addr[s]      <= pass_addr[s] + {14'd0, pass_stride_cfg};
          seg_addr[s]  <= pass_addr[s] + {14'd0, pass_stride_cfg};
          pass_addr[s] <= pass_addr[s] + {14'd0, pass_stride_cfg};
        end
      end
    end
  end

endmodule
