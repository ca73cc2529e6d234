// Solver memory manager
module amv_solver_mem (
    clk,
    rst_n,
    scratch_page,
    warp_slot,
    grid_rows,
    grid_cols,
    grid_vertices,
    solve_start,
    abort_req,
    abort_ack,
    warp_done,
    read_error,
    write_error,
    factor_start_valid,
    factor_start_ready,
    factor_start_buffer,
    back_start_valid,
    back_start_ready,
    back_start_buffer,
    ly_writing,
    ly_reading,
    rec_in_valid,
    rec_in_ready,
    rec_in_data,
    rec_out_valid,
    rec_out_ready,
    rec_out_data,
    rec_out_last,
    warp_valid,
    warp_ready,
    warp_data,
    cl_arvalid,
    cl_arready,
    cl_araddr,
    cl_arlen,
    cl_rvalid,
    cl_rdata,
    cl_rresp,
    cl_rlast,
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
  `include "amv_regs.vh"

  localparam integer ENGINES = 2;
  localparam integer BUFFERS = 2 * ENGINES;
  localparam integer WRITERS = 2 * ENGINES;
  localparam integer PAGE_W = AMV_AXI_ADDR_W - 12;
  localparam integer CHUNK_W = 15;
  localparam integer WORD_W = 32;
  localparam [2:0] PROBLEMS = AMV_PROBLEMS[2:0];

  input wire clk;
  input wire rst_n;

  // Frame context, held while a solve runs
  input wire [PAGE_W-1:0] scratch_page;
  input wire [AMV_WARP_SLOT_W-1:0] warp_slot;
  input wire [AMV_GRID_Y_W-1:0] grid_rows;
  input wire [AMV_GRID_X_W-1:0] grid_cols;
  input wire [AMV_VERTEX_W-1:0] grid_vertices;

  // Solve control
  input wire solve_start;
  input wire abort_req;
  output reg abort_ack;
  output reg warp_done;
  output wire [ENGINES-1:0] read_error;
  output wire [WRITERS-1:0] write_error;

  // Problem handshakes per engine
  input wire [ENGINES-1:0] factor_start_valid;
  output wire [ENGINES-1:0] factor_start_ready;
  input wire [ENGINES-1:0] factor_start_buffer;
  input wire [ENGINES-1:0] back_start_valid;
  output wire [ENGINES-1:0] back_start_ready;
  input wire [ENGINES-1:0] back_start_buffer;
  output wire [BUFFERS-1:0] ly_writing;
  output wire [BUFFERS-1:0] ly_reading;

  // Records from the engines
  input wire [ENGINES-1:0] rec_in_valid;
  output wire [ENGINES-1:0] rec_in_ready;
  input wire [ENGINES*AMV_AXI_DATA_W-1:0] rec_in_data;

  // Records toward backward substitution
  output wire [ENGINES-1:0] rec_out_valid;
  input wire [ENGINES-1:0] rec_out_ready;
  output wire [ENGINES*AMV_AXI_DATA_W-1:0] rec_out_data;
  output wire [ENGINES-1:0] rec_out_last;

  // Warp words from backward substitution
  input wire [ENGINES-1:0] warp_valid;
  output wire [ENGINES-1:0] warp_ready;
  input wire [ENGINES*WORD_W-1:0] warp_data;

  // Read clients: solver 0, solver 1
  output wire [ENGINES-1:0] cl_arvalid;
  input wire [ENGINES-1:0] cl_arready;
  output wire [ENGINES*AMV_AXI_ADDR_W-1:0] cl_araddr;
  output wire [ENGINES*AMV_AXI_LEN_W-1:0] cl_arlen;
  input wire [ENGINES-1:0] cl_rvalid;
  input wire [AMV_AXI_DATA_W-1:0] cl_rdata;
  input wire [AMV_AXI_RESP_W-1:0] cl_rresp;
  input wire cl_rlast;

  // Write clients: solver 0, solver 1, warp 0, warp 1
  output wire [WRITERS-1:0] cl_awvalid;
  input wire [WRITERS-1:0] cl_awready;
  output wire [WRITERS*AMV_AXI_ADDR_W-1:0] cl_awaddr;
  output wire [WRITERS*AMV_AXI_LEN_W-1:0] cl_awlen;
  output wire [WRITERS-1:0] cl_wvalid;
  input wire [WRITERS-1:0] cl_wready;
  output wire [WRITERS*AMV_AXI_DATA_W-1:0] cl_wdata;
  output wire [WRITERS*AMV_AXI_STRB_W-1:0] cl_wstrb;
  input wire [WRITERS-1:0] cl_bvalid;
  input wire [AMV_AXI_RESP_W-1:0] cl_bresp;

  reg running;
  reg aborting;
  reg [2:0] problems_done;

  wire [ENGINES-1:0] factor_fire;
  wire [ENGINES-1:0] back_fire;
  wire [ENGINES-1:0] write_idle;
  wire [ENGINES-1:0] read_idle;
  wire [ENGINES-1:0] warp_idle;
  wire [ENGINES-1:0] warp_problem_done;
  wire [ENGINES-1:0] write_buffer;
  wire [ENGINES-1:0] read_buffer;
  wire [ENGINES-1:0] reading;
  wire [BUFFERS-1:0] filled;
  wire [3:0] problems_sum;

  // Accept no problem before the first edge after reset, and act on an abort a
  // cycle after its request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running   <= 1'b0;
      aborting  <= 1'b0;
      abort_ack <= 1'b0;
    end else begin
      running   <= 1'b1;
      aborting  <= abort_req;
      abort_ack <= aborting & abort_req & (&write_idle) & (&read_idle) & (&warp_idle);
    end
  end

  genvar e;
  generate
    for (e = 0; e < ENGINES; e = e + 1) begin : g_engine
      localparam [0:0] ENGINE_BIT = e;
      wire [CHUNK_W-1:0] written0;
      wire [CHUNK_W-1:0] written1;
      reg [1:0] engine_filled;

      // Track which buffers hold a factorization not yet read
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          engine_filled <= 2'b00;
        end else if (aborting) begin
          engine_filled <= 2'b00;
        end else begin
          engine_filled <= (engine_filled | ({1'b0, factor_fire[e]} << factor_start_buffer[e]))
                         & ~({1'b0, back_fire[e]} << back_start_buffer[e]);
        end
      end

      assign filled[2*e+1:2*e] = engine_filled;

      // Refuse a factorization into a buffer that is still being read
      assign factor_start_ready[e] = running & ~aborting & write_idle[e] &
                                     ~(reading[e] & (read_buffer[e] == factor_start_buffer[e]));
      assign factor_fire[e] = factor_start_valid[e] & factor_start_ready[e];

      // Read a buffer only after a factorization has been started into it
      assign back_start_ready[e] = running & ~aborting & read_idle[e] & warp_idle[e] &
                                   filled[2*e+back_start_buffer[e]];
      assign back_fire[e] = back_start_valid[e] & back_start_ready[e];

      assign ly_writing[2*e] = ~write_idle[e] & ~write_buffer[e];
      assign ly_writing[2*e+1] = ~write_idle[e] & write_buffer[e];
      assign ly_reading[2*e] = reading[e] & ~read_buffer[e];
      assign ly_reading[2*e+1] = reading[e] & read_buffer[e];

      amv_solver_ly_write #(
          .ENGINE(e)
      ) u_write (
          .clk           (clk),
          .rst_n         (rst_n),
          .scratch_page  (scratch_page),
          .aborting      (aborting),
          .start         (factor_fire[e]),
          .start_buffer  (factor_start_buffer[e]),
          .start_vertices(grid_vertices),
          .idle          (write_idle[e]),
          .buffer        (write_buffer[e]),
          .written0      (written0),
          .written1      (written1),
          .resp_error    (write_error[e]),
          .rec_valid     (rec_in_valid[e]),
          .rec_ready     (rec_in_ready[e]),
          .rec_data      (rec_in_data[e*AMV_AXI_DATA_W+:AMV_AXI_DATA_W]),
          .cl_awvalid    (cl_awvalid[e]),
          .cl_awready    (cl_awready[e]),
          .cl_awaddr     (cl_awaddr[e*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W]),
          .cl_awlen      (cl_awlen[e*AMV_AXI_LEN_W+:AMV_AXI_LEN_W]),
          .cl_wvalid     (cl_wvalid[e]),
          .cl_wready     (cl_wready[e]),
          .cl_wdata      (cl_wdata[e*AMV_AXI_DATA_W+:AMV_AXI_DATA_W]),
          .cl_wstrb      (cl_wstrb[e*AMV_AXI_STRB_W+:AMV_AXI_STRB_W]),
          .cl_bvalid     (cl_bvalid[e]),
          .cl_bresp      (cl_bresp)
      );

      amv_solver_ly_read #(
          .ENGINE(e)
      ) u_read (
          .clk           (clk),
          .rst_n         (rst_n),
          .scratch_page  (scratch_page),
          .aborting      (aborting),
          .start         (back_fire[e]),
          .start_buffer  (back_start_buffer[e]),
          .start_vertices(grid_vertices),
          .written0      (written0),
          .written1      (written1),
          .idle          (read_idle[e]),
          .reading       (reading[e]),
          .buffer        (read_buffer[e]),
          .resp_error    (read_error[e]),
          .cl_arvalid    (cl_arvalid[e]),
          .cl_arready    (cl_arready[e]),
          .cl_araddr     (cl_araddr[e*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W]),
          .cl_arlen      (cl_arlen[e*AMV_AXI_LEN_W+:AMV_AXI_LEN_W]),
          .cl_rvalid     (cl_rvalid[e]),
          .cl_rdata      (cl_rdata),
          .cl_rresp      (cl_rresp),
          .cl_rlast      (cl_rlast),
          .out_valid     (rec_out_valid[e]),
          .out_ready     (rec_out_ready[e]),
          .out_data      (rec_out_data[e*AMV_AXI_DATA_W+:AMV_AXI_DATA_W]),
          .out_last      (rec_out_last[e])
      );

      amv_solver_warp_write u_warp (
          .clk          (clk),
          .rst_n        (rst_n),
          .scratch_page (scratch_page),
          .aborting     (aborting),
          .start        (back_fire[e]),
          .start_problem({ENGINE_BIT, back_start_buffer[e]}),
          .start_slot   (warp_slot),
          .start_rows   (grid_rows),
          .start_cols   (grid_cols),
          .idle         (warp_idle[e]),
          .done         (warp_problem_done[e]),
          .resp_error   (write_error[ENGINES+e]),
          .in_valid     (warp_valid[e]),
          .in_ready     (warp_ready[e]),
          .in_data      (warp_data[e*WORD_W+:WORD_W]),
          .cl_awvalid   (cl_awvalid[ENGINES+e]),
          .cl_awready   (cl_awready[ENGINES+e]),
          .cl_awaddr    (cl_awaddr[(ENGINES+e)*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W]),
          .cl_awlen     (cl_awlen[(ENGINES+e)*AMV_AXI_LEN_W+:AMV_AXI_LEN_W]),
          .cl_wvalid    (cl_wvalid[ENGINES+e]),
          .cl_wready    (cl_wready[ENGINES+e]),
          .cl_wdata     (cl_wdata[(ENGINES+e)*AMV_AXI_DATA_W+:AMV_AXI_DATA_W]),
          .cl_wstrb     (cl_wstrb[(ENGINES+e)*AMV_AXI_STRB_W+:AMV_AXI_STRB_W]),
          .cl_bvalid    (cl_bvalid[ENGINES+e]),
          .cl_bresp     (cl_bresp)
      );
    end
  endgenerate

  // Complete the warp slot once all four problems have their last response
  assign problems_sum = {1'b0, problems_done} + {3'b000, warp_problem_done[0]} +
                        {3'b000, warp_problem_done[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      problems_done <= 3'd0;
      warp_done <= 1'b0;
    end else if (aborting || solve_start) begin
      problems_done <= 3'd0;
      warp_done <= 1'b0;
    end else begin
      warp_done <= (problems_sum >= {1'b0, PROBLEMS});
      problems_done <= (problems_sum >= {1'b0, PROBLEMS}) ? problems_sum[2:0] - PROBLEMS :
                                                             problems_sum[2:0];
    end
  end

endmodule
