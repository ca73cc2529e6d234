// Solver L/y buffer writer
module amv_solver_ly_write (
    clk,
    rst_n,
    scratch_page,
    aborting,
    start,
    start_buffer,
    start_vertices,
    idle,
    buffer,
    written0,
    written1,
    resp_error,
    rec_valid,
    rec_ready,
    rec_data,
    cl_awvalid,
    cl_awready,
    cl_awaddr,
    cl_awlen,
    cl_wvalid,
    cl_wready,
    cl_wdata,
    cl_wstrb,
    cl_bvalid,
    cl_bresp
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
  localparam integer BURST_W = 5;
  localparam integer FIFO_DEPTH = 32;
  localparam integer FIFO_ADDR_W = 5;
  localparam integer OUTSTANDING_W = 6;
  localparam [OUTSTANDING_W-1:0] OUTSTANDING_MAX = 6'd32;
  localparam [BURST_W-1:0] FULL_BURST = 5'd16;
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
  output reg idle;
  output reg buffer;
  output wire [CHUNK_W-1:0] written0;
  output wire [CHUNK_W-1:0] written1;
  output reg resp_error;

  // Records from the engine
  input wire rec_valid;
  output wire rec_ready;
  input wire [AMV_AXI_DATA_W-1:0] rec_data;

  // Write client
  output reg cl_awvalid;
  input wire cl_awready;
  output reg [AMV_AXI_ADDR_W-1:0] cl_awaddr;
  output reg [AMV_AXI_LEN_W-1:0] cl_awlen;
  output wire cl_wvalid;
  input wire cl_wready;
  output wire [AMV_AXI_DATA_W-1:0] cl_wdata;
  output wire [AMV_AXI_STRB_W-1:0] cl_wstrb;
  input wire cl_bvalid;
  input wire [AMV_AXI_RESP_W-1:0] cl_bresp;

  reg [BEAT_COUNT_W-1:0] in_left;
  reg [BEAT_COUNT_W-1:0] request_left;
  reg [FIFO_ADDR_W:0] free_beats;
  reg [FIFO_ADDR_W:0] owed;
  reg [OUTSTANDING_W-1:0] outstanding;
  reg [CHUNK_W-1:0] written_count[0:1];
  reg [CHUNK_ADDR_W-1:0] next_chunk;

  wire idle_now;
  wire [BEAT_COUNT_W-1:0] start_beats;
  wire [PAGE_W-1:0] start_page;
  wire [BURST_W-1:0] burst_beats;
  wire push;
  wire raise;
  wire aw_fire;
  wire w_fire;
  wire discard;
  wire pop;
  wire fifo_in_ready;
  wire fifo_out_valid;
  wire [FIFO_ADDR_W:0] fifo_level;

  // Record beats of a problem, 14 per column
  assign start_beats = {start_vertices, 4'b0000} - {3'b000, start_vertices, 1'b0};
  assign start_page = scratch_page + (start_buffer ? BUFFER1_PAGE : BUFFER0_PAGE);

  // Take engine beats, dropping them during an abort
  assign rec_ready = aborting | ((in_left != {BEAT_COUNT_W{1'b0}}) & fifo_in_ready);
  assign push = rec_valid & rec_ready & ~aborting;

  amv_sync_fifo #(
      .WIDTH (AMV_AXI_DATA_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (rec_data),
      .out_valid(fifo_out_valid),
      .out_ready(pop),
      .out_data (cl_wdata),
      .level    (fifo_level)
  );

  // Bursts cover aligned 512-byte chunks of the buffer, so none crosses 4 KB. A
  // burst is requested once all of its beats sit in the FIFO.
  assign burst_beats = (request_left[BEAT_COUNT_W-1:4] != {(BEAT_COUNT_W - 4) {1'b0}}) ?
                       FULL_BURST : {1'b0, request_left[3:0]};
  assign raise = ~cl_awvalid & ~aborting & (request_left != {BEAT_COUNT_W{1'b0}}) &
                 (free_beats >= {1'b0, burst_beats}) & (outstanding != OUTSTANDING_MAX);
  assign aw_fire = cl_awvalid & cl_awready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_awvalid <= 1'b0;
    end else if (raise) begin
      cl_awvalid <= 1'b1;
    end else if (cl_awready) begin
      cl_awvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      next_chunk <= {start_page, 3'b000};
    end else if (raise) begin
      next_chunk <= next_chunk + 1'b1;
    end
    if (raise) begin
      cl_awaddr <= {next_chunk, {CHUNK_SHIFT{1'b0}}};
      cl_awlen  <= {{(AMV_AXI_LEN_W - BURST_W + 1) {1'b0}}, burst_beats[BURST_W-2:0] - 1'b1};
    end
  end

  // Send beats of granted bursts, and during an abort drop beats that no burst covers
  assign cl_wvalid = fifo_out_valid & (owed != {(FIFO_ADDR_W + 1) {1'b0}});
  assign cl_wstrb = {AMV_AXI_STRB_W{1'b1}};
  assign w_fire = cl_wvalid & cl_wready;
  assign discard = aborting & fifo_out_valid & (owed == {(FIFO_ADDR_W + 1) {1'b0}}) & ~cl_awvalid;
  assign pop = w_fire | discard;

  // Count beats, bursts and responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer <= 1'b0;
      in_left <= {BEAT_COUNT_W{1'b0}};
      request_left <= {BEAT_COUNT_W{1'b0}};
      free_beats <= {(FIFO_ADDR_W + 1) {1'b0}};
      owed <= {(FIFO_ADDR_W + 1) {1'b0}};
      outstanding <= {OUTSTANDING_W{1'b0}};
      written_count[0] <= {CHUNK_W{1'b0}};
      written_count[1] <= {CHUNK_W{1'b0}};
      resp_error <= 1'b0;
    end else begin
      if (aborting) begin
        in_left <= {BEAT_COUNT_W{1'b0}};
        request_left <= {BEAT_COUNT_W{1'b0}};
      end else if (start) begin
        buffer <= start_buffer;
        in_left <= start_beats;
        request_left <= start_beats;
      end else begin
        if (push) begin
          in_left <= in_left - 1'b1;
        end
        if (raise) begin
          request_left <= request_left - {{(BEAT_COUNT_W - BURST_W) {1'b0}}, burst_beats};
        end
      end

      free_beats <= free_beats + {{FIFO_ADDR_W{1'b0}}, push}
                  - (raise ? {1'b0, burst_beats} : {(FIFO_ADDR_W + 1) {1'b0}})
                  - {{FIFO_ADDR_W{1'b0}}, discard};
      owed <= owed + (aw_fire ? {1'b0, cl_awlen[BURST_W-2:0]} + 1'b1 : {(FIFO_ADDR_W + 1) {1'b0}})
            - {{FIFO_ADDR_W{1'b0}}, w_fire};
      outstanding <= outstanding + {{(OUTSTANDING_W - 1) {1'b0}}, aw_fire}
                   - {{(OUTSTANDING_W - 1) {1'b0}}, cl_bvalid};

      // Advance the written-through point on each response, in order
      if (start && !aborting) begin
        written_count[start_buffer] <= {CHUNK_W{1'b0}};
      end else if (cl_bvalid) begin
        written_count[buffer] <= written_count[buffer] + 1'b1;
      end
      resp_error <= cl_bvalid & (cl_bresp != AMV_AXI_RESP_OKAY);
    end
  end

  assign written0 = written_count[0];
  assign written1 = written_count[1];
  assign idle_now = (in_left == {BEAT_COUNT_W{1'b0}}) & (request_left == {BEAT_COUNT_W{1'b0}}) &
                ~cl_awvalid & (owed == {(FIFO_ADDR_W + 1) {1'b0}}) &
                (outstanding == {OUTSTANDING_W{1'b0}}) & (fifo_level == {(FIFO_ADDR_W + 1) {1'b0}});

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
