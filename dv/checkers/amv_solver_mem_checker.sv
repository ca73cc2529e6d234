// Solver memory manager checker
module amv_solver_mem_checker #(
    parameter int ENGINES = 2,
    parameter int ADDR_W = 40,
    parameter int DATA_W = 256,
    parameter int STRB_W = 32,
    parameter int LEN_W = 8,
    parameter int PAGE_W = 28,
    parameter logic [39:0] LY_OFFSET = 40'h30_0000,
    parameter logic [39:0] LY_BLOCK = 40'h8D_C000,
    parameter int RECORD_BEATS = 14
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        aborting,
    input logic                        abort_ack,
    input logic                        warp_done,
    input logic [          PAGE_W-1:0] scratch_page,
    input logic [         ENGINES-1:0] factor_start_valid,
    input logic [         ENGINES-1:0] factor_start_ready,
    input logic [         ENGINES-1:0] factor_start_buffer,
    input logic [       2*ENGINES-1:0] ly_reading,
    input logic [         ENGINES-1:0] rec_out_valid,
    input logic [         ENGINES-1:0] rec_out_ready,
    input logic [  ENGINES*DATA_W-1:0] rec_out_data,
    input logic [         ENGINES-1:0] rec_out_last,
    input logic [         ENGINES-1:0] cl_arvalid,
    input logic [         ENGINES-1:0] cl_arready,
    input logic [  ENGINES*ADDR_W-1:0] cl_araddr,
    input logic [   ENGINES*LEN_W-1:0] cl_arlen,
    input logic [         ENGINES-1:0] cl_rvalid,
    input logic                        cl_rlast,
    input logic [       2*ENGINES-1:0] cl_awvalid,
    input logic [       2*ENGINES-1:0] cl_awready,
    input logic [2*ENGINES*ADDR_W-1:0] cl_awaddr,
    input logic [ 2*ENGINES*LEN_W-1:0] cl_awlen,
    input logic [       2*ENGINES-1:0] cl_wvalid,
    input logic [       2*ENGINES-1:0] cl_wready,
    input logic [2*ENGINES*DATA_W-1:0] cl_wdata,
    input logic [2*ENGINES*STRB_W-1:0] cl_wstrb,
    input logic [       2*ENGINES-1:0] cl_bvalid
);

  localparam int WRITERS = 2 * ENGINES;
  localparam int TRACK = 64;

  typedef logic [ADDR_W-1:0] addr_t;

  addr_t scratch;
  int    read_open  [ENGINES];
  int    write_open [WRITERS];
  int    out_beat   [ENGINES];
  addr_t ar_offset  [ENGINES] [TRACK];
  int    ar_head    [ENGINES];
  int    ar_tail    [ENGINES];
  addr_t aw_end     [ENGINES] [TRACK];
  int    aw_head    [ENGINES];
  int    aw_tail    [ENGINES];
  addr_t written_end[ENGINES] [    2];
  logic  reading    [ENGINES] [    2];

  assign scratch = {scratch_page, 12'h000};

  // Byte offset of an address inside an engine's pair of buffers
  function automatic addr_t pair_offset(int engine, addr_t addr);
    return addr - scratch - LY_OFFSET - LY_BLOCK * (2 * engine);
  endfunction

  function automatic int buffer_of(addr_t offset);
    return offset >= LY_BLOCK ? 1 : 0;
  endfunction

  function automatic addr_t burst_end(addr_t offset, logic [LEN_W-1:0] len);
    return offset - (buffer_of(offset) ? LY_BLOCK : '0) + 32 * (addr_t'(len) + 1);
  endfunction

  // Track written-through ends, open reads and buffers being read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < ENGINES; e++) begin
        read_open[e] <= 0;
        out_beat[e]  <= 0;
        ar_head[e]   <= 0;
        ar_tail[e]   <= 0;
        aw_head[e]   <= 0;
        aw_tail[e]   <= 0;
        for (int b = 0; b < 2; b++) begin
          written_end[e][b] <= '0;
          reading[e][b] <= 1'b0;
        end
      end
      for (int w = 0; w < WRITERS; w++) write_open[w] <= 0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        automatic int    opened = read_open[e];
        automatic addr_t offset;

        // Reads
        if (cl_arvalid[e] && cl_arready[e]) begin
          offset = pair_offset(e, cl_araddr[e*ADDR_W+:ADDR_W]);
          ar_offset[e][ar_tail[e]%TRACK] <= offset;
          ar_tail[e] <= ar_tail[e] + 1;
          opened++;
          reading[e][buffer_of(offset)] <= 1'b1;
        end
        if (cl_rvalid[e] && cl_rlast) begin
          offset = ar_offset[e][ar_head[e]%TRACK];
          ar_head[e] <= ar_head[e] + 1;
          opened--;
          if (offset == '0 || offset == LY_BLOCK) reading[e][buffer_of(offset)] <= 1'b0;
        end
        read_open[e] <= opened;
        if (aborting && opened == 0) begin
          reading[e][0] <= 1'b0;
          reading[e][1] <= 1'b0;
        end

        // Solver writes and their responses
        if (cl_awvalid[e] && cl_awready[e]) begin
          offset = pair_offset(e, cl_awaddr[e*ADDR_W+:ADDR_W]);
          aw_end[e][aw_tail[e]%TRACK] <= offset + 32 * (addr_t'(cl_awlen[e*LEN_W+:LEN_W]) + 1);
          aw_tail[e] <= aw_tail[e] + 1;
        end
        if (cl_bvalid[e]) begin
          offset = aw_end[e][aw_head[e]%TRACK];
          aw_head[e] <= aw_head[e] + 1;
          written_end[e][buffer_of(offset-1)] <= offset - (buffer_of(offset - 1) ? LY_BLOCK : '0);
        end
        if (factor_start_valid[e] && factor_start_ready[e]) begin
          written_end[e][factor_start_buffer[e]] <= '0;
        end

        // Record framing
        if (rec_out_valid[e] && rec_out_ready[e]) begin
          out_beat[e] <= (out_beat[e] + 1) % RECORD_BEATS;
        end
        if (aborting) out_beat[e] <= 0;
      end
      for (int w = 0; w < WRITERS; w++) begin
        write_open[w] <= write_open[w] + int'(cl_awvalid[w] && cl_awready[w]) - int'(cl_bvalid[w]);
      end
    end
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    addr_t ar_offset_now;
    addr_t aw_offset_now;
    logic  ar_buffer;
    logic  aw_buffer;

    assign ar_offset_now = pair_offset(e, cl_araddr[e*ADDR_W+:ADDR_W]);
    assign aw_offset_now = pair_offset(e, cl_awaddr[e*ADDR_W+:ADDR_W]);
    assign ar_buffer = 1'(buffer_of(ar_offset_now));
    assign aw_buffer = 1'(buffer_of(aw_offset_now));

    // Read only behind the written-through point of the buffer
    a_read_written :
    assert property (@(posedge clk) disable iff (!rst_n) cl_arvalid[e] |-> burst_end(
        ar_offset_now, cl_arlen[e*LEN_W+:LEN_W]
    ) <= written_end[e][ar_buffer])
    else
      $error(
          "%m: engine %0d read at offset 0x%h above the written-through point 0x%h",
          e,
          ar_offset_now,
          written_end[e][ar_buffer]
      );

    // Never write a buffer while it is being read
    a_no_write_while_read :
    assert property (@(posedge clk) disable iff (!rst_n) cl_awvalid[e] |-> !reading[e][aw_buffer])
    else $error("%m: engine %0d wrote buffer %0d while it was being read", e, aw_buffer);

    a_refuse_read_buffer :
    assert property (@(posedge clk) disable iff (!rst_n)
        factor_start_valid[e] && reading[e][factor_start_buffer[e]] |-> !factor_start_ready[e])
    else $error("%m: engine %0d started a factorization into a buffer being read", e);

    a_status_reading :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!reading[e][0] || ly_reading[2*e]) && (!reading[e][1] || ly_reading[2*e+1]))
    else $error("%m: engine %0d reading status low while a read is open", e);

    a_read_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        cl_arvalid[e] |-> amv_axi_rules::burst_legal(
        64'(cl_araddr[e*ADDR_W+:ADDR_W]), 8'(cl_arlen[e*LEN_W+:LEN_W])
    ))
    else $error("%m: engine %0d illegal read burst", e);

    a_record_last :
    assert property (@(posedge clk) disable iff (!rst_n || aborting)
        rec_out_valid[e] |-> rec_out_last[e] == (out_beat[e] == RECORD_BEATS - 1))
    else $error("%m: engine %0d record last flag on beat %0d", e, out_beat[e]);

    amv_valid_ready_checker #(
        .WIDTH(ADDR_W + LEN_W)
    ) u_ar (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(cl_arvalid[e]),
        .ready(cl_arready[e]),
        .data ({cl_araddr[e*ADDR_W+:ADDR_W], cl_arlen[e*LEN_W+:LEN_W]})
    );

    // Abort empties the record stream like a reset
    amv_valid_ready_checker #(
        .WIDTH(DATA_W + 1)
    ) u_out (
        .clk  (clk),
        .rst_n(rst_n && !aborting),
        .valid(rec_out_valid[e]),
        .ready(rec_out_ready[e]),
        .data ({rec_out_last[e], rec_out_data[e*DATA_W+:DATA_W]})
    );
  end

  for (genvar w = 0; w < WRITERS; w++) begin : g_writer
    a_write_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        cl_awvalid[w] |-> amv_axi_rules::burst_legal(
        64'(cl_awaddr[w*ADDR_W+:ADDR_W]), 8'(cl_awlen[w*LEN_W+:LEN_W])
    ))
    else $error("%m: writer %0d illegal write burst", w);

    amv_valid_ready_checker #(
        .WIDTH(ADDR_W + LEN_W)
    ) u_aw (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(cl_awvalid[w]),
        .ready(cl_awready[w]),
        .data ({cl_awaddr[w*ADDR_W+:ADDR_W], cl_awlen[w*LEN_W+:LEN_W]})
    );

    amv_valid_ready_checker #(
        .WIDTH(DATA_W + STRB_W)
    ) u_w (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(cl_wvalid[w]),
        .ready(cl_wready[w]),
        .data ({cl_wdata[w*DATA_W+:DATA_W], cl_wstrb[w*STRB_W+:STRB_W]})
    );
  end

  function automatic logic nothing_open();
    for (int e = 0; e < ENGINES; e++) if (read_open[e] != 0) return 1'b0;
    for (int w = 0; w < WRITERS; w++) if (write_open[w] != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Warp slot completion only after the last warp response
  a_done_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n)
      warp_done |-> write_open[ENGINES] == 0 && write_open[ENGINES+1] == 0 &&
                    cl_awvalid[WRITERS-1:ENGINES] == '0)
  else $error("%m: warp slot complete with warp writes outstanding");

  // Acknowledge an abort only with nothing outstanding
  a_abort_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_ack |-> cl_arvalid == '0 && cl_awvalid == '0 && cl_wvalid == '0 && nothing_open())
  else $error("%m: abort acknowledged with transactions outstanding");

endmodule
