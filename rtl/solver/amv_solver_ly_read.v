// Solver L/y reverse prefetch
module amv_solver_ly_read (
    clk,
    rst_n,
    scratch_page,
    aborting,
    start,
    start_buffer,
    start_vertices,
    written0,
    written1,
    idle,
    reading,
    buffer,
    resp_error,
    cl_arvalid,
    cl_arready,
    cl_araddr,
    cl_arlen,
    cl_rvalid,
    cl_rdata,
    cl_rresp,
    cl_rlast,
    out_valid,
    out_ready,
    out_data,
    out_last
);

  `include "amv_sizes.vh"
  `include "amv_axi.vh"

  parameter integer ENGINE = 0;

  localparam integer PAGE_SHIFT = 12;
  localparam integer PAGE_W = AMV_AXI_ADDR_W - PAGE_SHIFT;
  localparam integer CHUNK_SHIFT = 9;
  localparam integer CHUNK_ADDR_W = AMV_AXI_ADDR_W - CHUNK_SHIFT;
  localparam integer CHUNK_W = 15;
  localparam integer BEAT_COUNT_W = 19;
  localparam integer RING_ADDR_W = 8;
  localparam integer RING_BEATS = 256;
  localparam [CHUNK_W:0] RING_CHUNKS = 16;
  localparam integer INFLIGHT_W = 5;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_ADDR_W = 2;
  localparam integer RECORD_BEAT_W = 4;
  localparam [RECORD_BEAT_W-1:0] LAST_RECORD_BEAT = AMV_LY_RECORD_BEATS[RECORD_BEAT_W-1:0] - 1'b1;
  localparam [BEAT_COUNT_W-1:0] RECORD_BEATS = AMV_LY_RECORD_BEATS[BEAT_COUNT_W-1:0];
  localparam [AMV_AXI_ADDR_W-1:0] BUFFER0_OFFSET = AMV_SCR_LY + AMV_SCR_LY_BLOCK * (2 * ENGINE);
  localparam [AMV_AXI_ADDR_W-1:0] BUFFER1_OFFSET = BUFFER0_OFFSET + AMV_SCR_LY_BLOCK;
  localparam [PAGE_W-1:0] BUFFER0_PAGE = BUFFER0_OFFSET[AMV_AXI_ADDR_W-1:PAGE_SHIFT];
  localparam [PAGE_W-1:0] BUFFER1_PAGE = BUFFER1_OFFSET[AMV_AXI_ADDR_W-1:PAGE_SHIFT];

  input wire clk;
  input wire rst_n;
  input wire [PAGE_W-1:0] scratch_page;
  input wire aborting;

  // Problem start and state
  input wire start;
  input wire start_buffer;
  input wire [AMV_VERTEX_W-1:0] start_vertices;
  input wire [CHUNK_W-1:0] written0;
  input wire [CHUNK_W-1:0] written1;
  output reg idle;
  output reg reading;
  output reg buffer;
  output reg resp_error;

  // Read client
  output reg cl_arvalid;
  input wire cl_arready;
  output reg [AMV_AXI_ADDR_W-1:0] cl_araddr;
  output reg [AMV_AXI_LEN_W-1:0] cl_arlen;
  input wire cl_rvalid;
  input wire [AMV_AXI_DATA_W-1:0] cl_rdata;
  input wire [AMV_AXI_RESP_W-1:0] cl_rresp;
  input wire cl_rlast;

  // Records toward backward substitution, last column first
  output wire out_valid;
  input wire out_ready;
  output wire [AMV_AXI_DATA_W-1:0] out_data;
  output wire out_last;

  // Setup steps after a start
  reg [2:0] setup;
  reg [AMV_VERTEX_W-1:0] records_left;
  reg [BEAT_COUNT_W-1:0] total_beats;
  reg [PAGE_W-1:0] buffer_page;

  // Requests
  reg requesting;
  reg first_request;
  reg [CHUNK_W-1:0] request_chunk;
  reg [CHUNK_W:0] request_alias;
  reg [3:0] tail_len;
  reg [CHUNK_ADDR_W-1:0] request_addr;
  reg [INFLIGHT_W-1:0] inflight;

  // Returns
  reg [CHUNK_W-1:0] return_chunk;
  reg [CHUNK_W:0] return_done;
  reg [3:0] return_beat;

  // Delivery
  reg [BEAT_COUNT_W-1:0] record_start;
  reg [BEAT_COUNT_W-1:0] read_beat;
  reg [RECORD_BEAT_W-1:0] record_beat;
  reg [BEAT_COUNT_W-1:0] consumed_floor;
  reg [CHUNK_W:0] freed_chunk;
  reg read_valid_s1;
  reg read_last_s1;

  wire idle_now;
  wire [CHUNK_W-1:0] written_sel;
  wire raise;
  wire ar_fire;
  wire [INFLIGHT_W-1:0] inflight_next;
  wire read_issue;
  wire record_end;
  wire [AMV_AXI_DATA_W-1:0] ring_data;
  wire [RING_ADDR_W-1:0] ring_wr_addr;
  wire fifo_out_valid;
  wire [OUT_ADDR_W:0] fifo_level;
  wire fifo_pop;

  // Set up the beat count, top chunk and its address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup <= 3'b000;
    end else if (aborting) begin
      setup <= 3'b000;
    end else begin
      setup <= {setup[1:0], start};
    end
  end

  always @(posedge clk) begin
    if (start) begin
      total_beats <= {start_vertices, 4'b0000} - {3'b000, start_vertices, 1'b0};
      buffer_page <= scratch_page + (start_buffer ? BUFFER1_PAGE : BUFFER0_PAGE);
    end
    if (setup[0]) begin
      request_chunk <= total_beats[BEAT_COUNT_W-1:4] - {{(CHUNK_W - 1) {1'b0}}, ~|total_beats[3:0]};
      request_alias <= {1'b0, total_beats[BEAT_COUNT_W-1:4]} + RING_CHUNKS
                     - {{CHUNK_W{1'b0}}, ~|total_beats[3:0]};
      tail_len <= total_beats[3:0] - 1'b1;
    end
    if (setup[1]) begin
      request_addr <= {buffer_page, 3'b000} + {{(CHUNK_ADDR_W - CHUNK_W) {1'b0}}, request_chunk};
    end else if (raise) begin
      request_addr <= request_addr - 1'b1;
    end
    if (raise) begin
      request_chunk <= request_chunk - 1'b1;
      request_alias <= request_alias - 1'b1;
      cl_araddr <= {request_addr, {CHUNK_SHIFT{1'b0}}};
      cl_arlen <= {4'b0000, first_request ? tail_len : 4'b1111};
    end
  end

  // Request chunks from the top down, each only when the written-through point is
  // above it and the chunk that shares its ring slots has been delivered
  assign written_sel = buffer ? written1 : written0;
  assign raise = requesting & (setup == 3'b000) & ~cl_arvalid & ~aborting & (request_chunk < written_sel) &
                 (request_alias >= freed_chunk);
  assign ar_fire = cl_arvalid & cl_arready;
  assign inflight_next = inflight + {{(INFLIGHT_W - 1) {1'b0}}, ar_fire}
                       - {{(INFLIGHT_W - 1) {1'b0}}, cl_rvalid & cl_rlast};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_arvalid <= 1'b0;
      requesting <= 1'b0;
      first_request <= 1'b0;
      inflight <= {INFLIGHT_W{1'b0}};
      reading <= 1'b0;
      buffer <= 1'b0;
      resp_error <= 1'b0;
    end else begin
      if (raise) begin
        cl_arvalid <= 1'b1;
      end else if (cl_arready) begin
        cl_arvalid <= 1'b0;
      end
      if (aborting) begin
        requesting <= 1'b0;
        reading <= reading & (inflight_next != {INFLIGHT_W{1'b0}});
      end else if (start) begin
        requesting <= 1'b1;
        first_request <= 1'b1;
        reading <= 1'b1;
        buffer <= start_buffer;
      end else begin
        if (raise) begin
          first_request <= 1'b0;
          if (request_chunk == {CHUNK_W{1'b0}}) begin
            requesting <= 1'b0;
          end
        end
        if (cl_rvalid && cl_rlast && (return_chunk == {CHUNK_W{1'b0}})) begin
          reading <= 1'b0;
        end
      end
      inflight   <= inflight_next;
      resp_error <= cl_rvalid & (cl_rresp != AMV_AXI_RESP_OKAY);
    end
  end

  // Place returned beats in the ring by their beat number
  always @(posedge clk) begin
    if (setup[1]) begin
      return_chunk <= request_chunk;
      return_done  <= {1'b0, request_chunk} + 1'b1;
      return_beat  <= 4'd0;
    end else if (cl_rvalid) begin
      return_beat <= cl_rlast ? 4'd0 : return_beat + 1'b1;
      if (cl_rlast) begin
        return_chunk <= return_chunk - 1'b1;
        return_done  <= {1'b0, return_chunk};
      end
    end
  end

  assign ring_wr_addr = {return_chunk[3:0], return_beat};

  amv_ram_1r1w #(
      .WIDTH (AMV_AXI_DATA_W),
      .DEPTH (RING_BEATS),
      .ADDR_W(RING_ADDR_W)
  ) u_ring (
      .clk    (clk),
      .wr_en  (cl_rvalid),
      .wr_addr(ring_wr_addr),
      .wr_data(cl_rdata),
      .rd_en  (read_issue),
      .rd_addr(read_beat[RING_ADDR_W-1:0]),
      .rd_data(ring_data)
  );

  // Deliver records last first, each record's beats in order, once its chunk is in
  assign read_issue = (records_left != {AMV_VERTEX_W{1'b0}}) & (setup == 3'b000) & ~aborting &
                      ({1'b0, read_beat[BEAT_COUNT_W-1:4]} >= return_done) &
                      (({1'b0, fifo_level} + {{(OUT_ADDR_W + 1) {1'b0}}, read_valid_s1}) < OUT_DEPTH[OUT_ADDR_W+1:0]);
  assign record_end = (record_beat == LAST_RECORD_BEAT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_left  <= {AMV_VERTEX_W{1'b0}};
      record_beat   <= {RECORD_BEAT_W{1'b0}};
      read_valid_s1 <= 1'b0;
    end else begin
      if (aborting) begin
        records_left <= {AMV_VERTEX_W{1'b0}};
      end else if (start) begin
        records_left <= start_vertices;
        record_beat  <= {RECORD_BEAT_W{1'b0}};
      end else if (read_issue) begin
        record_beat <= record_end ? {RECORD_BEAT_W{1'b0}} : record_beat + 1'b1;
        if (record_end) begin
          records_left <= records_left - 1'b1;
        end
      end
      read_valid_s1 <= read_issue;
    end
  end

  always @(posedge clk) begin
    if (setup[0]) begin
      record_start <= total_beats - RECORD_BEATS;
      read_beat <= total_beats - RECORD_BEATS;
      consumed_floor <= total_beats;
    end else if (read_issue) begin
      if (record_end) begin
        record_start <= record_start - RECORD_BEATS;
        read_beat <= record_start - RECORD_BEATS;
        consumed_floor <= record_start;
      end else begin
        read_beat <= read_beat + 1'b1;
      end
    end
    freed_chunk <= {1'b0, consumed_floor[BEAT_COUNT_W-1:4]} + {{CHUNK_W{1'b0}}, |consumed_floor[3:0]};
    read_last_s1 <= record_end;
  end

  amv_sync_fifo #(
      .WIDTH (AMV_AXI_DATA_W + 1),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid_s1),
      .in_ready (),
      .in_data  ({read_last_s1, ring_data}),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data ({out_last, out_data}),
      .level    (fifo_level)
  );

  // Empty the output FIFO during an abort instead of offering its records
  assign out_valid = fifo_out_valid & ~aborting;
  assign fifo_pop = fifo_out_valid & (out_ready | aborting);

  assign idle_now = ~reading & ~requesting & (setup == 3'b000) & ~cl_arvalid &
                (inflight == {INFLIGHT_W{1'b0}}) & (records_left == {AMV_VERTEX_W{1'b0}}) &
                ~read_valid_s1 & (fifo_level == {(OUT_ADDR_W + 1) {1'b0}});

  // Register the idle state, low from the start onward, to keep the start
  // handshake off the long compare chain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b0;
    end else begin
      idle <= idle_now & ~start;
    end
  end

endmodule
