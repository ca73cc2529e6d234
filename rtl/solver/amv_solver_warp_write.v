// Solver warp writer
module amv_solver_warp_write (
    clk,
    rst_n,
    scratch_page,
    aborting,
    start,
    start_problem,
    start_slot,
    start_rows,
    start_cols,
    idle,
    done,
    resp_error,
    in_valid,
    in_ready,
    in_data,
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

  localparam integer PAGE_SHIFT = 12;
  localparam integer PAGE_W = AMV_AXI_ADDR_W - PAGE_SHIFT;
  localparam integer BEAT_SHIFT = 5;
  localparam integer BEAT_ADDR_W = AMV_AXI_ADDR_W - BEAT_SHIFT;
  localparam integer OFFSET_W = 26;
  localparam integer COLUMN_BYTES_W = 17;
  localparam integer WORD_W = 32;
  localparam integer WORD_STRB_W = 4;
  localparam integer SEND_W = AMV_AXI_DATA_W + AMV_AXI_STRB_W;
  localparam integer SEND_DEPTH = 4;
  localparam integer SEND_ADDR_W = 2;
  localparam integer OUTSTANDING_W = 6;
  localparam [OUTSTANDING_W-1:0] OUTSTANDING_MAX = 6'd32;
  localparam [OFFSET_W-1:0] WARP_BASE = AMV_SCR_WARP[OFFSET_W-1:0];
  localparam [OFFSET_W-1:0] SLOT_STEP = AMV_SCR_WARP_SLOT[OFFSET_W-1:0];
  localparam [OFFSET_W-1:0] PROBLEM_STEP = AMV_SCR_WARP_PROBLEM[OFFSET_W-1:0];
  localparam [3:0] COLUMN_BEATS = AMV_LY_RECORD_BEATS[3:0];

  input wire clk;
  input wire rst_n;
  input wire [PAGE_W-1:0] scratch_page;
  input wire aborting;

  // Problem start and state
  input wire start;
  input wire [AMV_PROBLEM_W-1:0] start_problem;
  input wire [AMV_WARP_SLOT_W-1:0] start_slot;
  input wire [AMV_GRID_Y_W-1:0] start_rows;
  input wire [AMV_GRID_X_W-1:0] start_cols;
  output reg idle;
  output reg done;
  output reg resp_error;

  // Warp words, last vertex first
  input wire in_valid;
  output wire in_ready;
  input wire [WORD_W-1:0] in_data;

  // Write client
  output reg cl_awvalid;
  input wire cl_awready;
  output reg [AMV_AXI_ADDR_W-1:0] cl_awaddr;
  output wire [AMV_AXI_LEN_W-1:0] cl_awlen;
  output wire cl_wvalid;
  input wire cl_wready;
  output wire [AMV_AXI_DATA_W-1:0] cl_wdata;
  output wire [AMV_AXI_STRB_W-1:0] cl_wstrb;
  input wire cl_bvalid;
  input wire [AMV_AXI_RESP_W-1:0] cl_bresp;

  reg [3:0] setup;
  reg running;
  reg last_taken;
  reg [AMV_GRID_Y_W-1:0] rows_minus1;
  reg [AMV_GRID_Y_W-1:0] row;
  reg [AMV_GRID_X_W-1:0] col;
  reg [3:0] column_step;
  reg [COLUMN_BYTES_W-1:0] column_bytes;
  reg [OFFSET_W-1:0] region;
  reg [OFFSET_W-1:0] offset;
  reg [BEAT_ADDR_W-1:0] beat_addr;
  reg step_pending;
  reg step_column;

  // Beat being gathered, and the beat waiting for its address to be taken
  reg [AMV_AXI_DATA_W-1:0] gather_data;
  reg [AMV_AXI_STRB_W-1:0] gather_strb;
  reg gather_full;
  reg [BEAT_ADDR_W-1:0] gather_addr;
  reg [AMV_AXI_DATA_W-1:0] held_data;
  reg [AMV_AXI_STRB_W-1:0] held_strb;
  reg [OUTSTANDING_W-1:0] outstanding;

  wire idle_now;
  wire take;
  wire [2:0] lane;
  wire column_end;
  wire raise;
  wire aw_fire;
  wire send_valid;
  wire [SEND_ADDR_W:0] send_level;

  // Region of the slot and problem inside the scratch area
  function [OFFSET_W-1:0] region_offset;
    input [AMV_WARP_SLOT_W-1:0] slot;
    input [AMV_PROBLEM_W-1:0] problem;
    reg [OFFSET_W-1:0] slot_part;
    reg [OFFSET_W-1:0] problem_part;
    begin
      case (slot)
        2'd1: slot_part = WARP_BASE + SLOT_STEP;
        2'd2: slot_part = WARP_BASE + SLOT_STEP + SLOT_STEP;
        default: slot_part = WARP_BASE;
      endcase
      case (problem)
        2'd1: problem_part = PROBLEM_STEP;
        2'd2: problem_part = PROBLEM_STEP + PROBLEM_STEP;
        2'd3: problem_part = PROBLEM_STEP + PROBLEM_STEP + PROBLEM_STEP;
        default: problem_part = {OFFSET_W{1'b0}};
      endcase
      region_offset = slot_part + problem_part;
    end
  endfunction

  // Find the top beat of the last column: 448 (cols - 1) + 32 ((rows - 1) / 8)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup <= 4'd0;
    end else if (aborting) begin
      setup <= 4'd0;
    end else begin
      setup <= {setup[2:0], start};
    end
  end

  always @(posedge clk) begin
    if (start) begin
      region <= region_offset(start_slot, start_problem);
      column_bytes <= {start_cols - 1'b1, 9'd0} - {3'b000, start_cols - 1'b1, 6'd0};
      column_step <= COLUMN_BEATS - (start_rows[AMV_GRID_Y_W-1:3] - {3'b000, start_rows[2:0] == 3'd0});
    end
    if (setup[0]) begin
      offset <= {{(OFFSET_W - COLUMN_BYTES_W) {1'b0}}, column_bytes} +
                {{(OFFSET_W - 9) {1'b0}}, COLUMN_BEATS - column_step, 5'd0};
    end
    if (setup[1]) begin
      offset <= offset + region;
    end
    if (setup[2]) begin
      beat_addr <= {
        scratch_page + {{(PAGE_W - OFFSET_W + PAGE_SHIFT) {1'b0}}, offset[OFFSET_W-1:PAGE_SHIFT]},
        offset[PAGE_SHIFT-1:BEAT_SHIFT]
      };
    end else if (step_pending) begin
      beat_addr <= beat_addr - (step_column ? {{(BEAT_ADDR_W - 4) {1'b0}}, column_step} :
                                              {{(BEAT_ADDR_W - 1) {1'b0}}, 1'b1});
    end
  end

  // Step the address a cycle after a beat completes. The next beat cannot
  // complete sooner, because no word is taken while the gathered beat waits.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pending <= 1'b0;
      step_column  <= 1'b0;
    end else begin
      step_pending <= take & (lane == 3'd0);
      step_column  <= column_end;
    end
  end

  // Gather words into beats, row r of column c at word 112 c + r
  assign in_ready = aborting | (running & (setup == 4'd0) & ~last_taken & ~gather_full);
  assign take = in_valid & in_ready & ~aborting;
  assign lane = row[2:0];
  assign column_end = (row == {AMV_GRID_Y_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      last_taken <= 1'b0;
      rows_minus1 <= {AMV_GRID_Y_W{1'b0}};
      row <= {AMV_GRID_Y_W{1'b0}};
      col <= {AMV_GRID_X_W{1'b0}};
      gather_strb <= {AMV_AXI_STRB_W{1'b0}};
      gather_full <= 1'b0;
    end else if (aborting) begin
      running <= 1'b0;
      last_taken <= 1'b0;
      gather_strb <= {AMV_AXI_STRB_W{1'b0}};
      gather_full <= 1'b0;
    end else begin
      if (start) begin
        running <= 1'b1;
        last_taken <= 1'b0;
        rows_minus1 <= start_rows - 1'b1;
        row <= start_rows - 1'b1;
        col <= start_cols - 1'b1;
      end else if (done) begin
        running <= 1'b0;
        last_taken <= 1'b0;
      end
      if (take) begin
        gather_strb[lane*WORD_STRB_W+:WORD_STRB_W] <= {WORD_STRB_W{1'b1}};
        if (lane == 3'd0) begin
          gather_full <= 1'b1;
        end
        if (column_end) begin
          row <= rows_minus1;
          col <= col - 1'b1;
          if (col == {AMV_GRID_X_W{1'b0}}) begin
            last_taken <= 1'b1;
          end
        end else begin
          row <= row - 1'b1;
        end
      end
      if (raise) begin
        gather_strb <= {AMV_AXI_STRB_W{1'b0}};
        gather_full <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      gather_data[lane*WORD_W+:WORD_W] <= in_data;
      if (lane == 3'd0) begin
        gather_addr <= beat_addr;
      end
    end
  end

  // Request one single-beat burst per gathered beat. Warp traffic is small, and
  // single beats avoid reversing a whole column before it can be written.
  assign raise = gather_full & ~cl_awvalid & ~aborting & (send_level < SEND_DEPTH[SEND_ADDR_W:0]) &
                 (outstanding != OUTSTANDING_MAX);
  assign aw_fire = cl_awvalid & cl_awready;
  assign cl_awlen = {AMV_AXI_LEN_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_awvalid <= 1'b0;
      outstanding <= {OUTSTANDING_W{1'b0}};
      done <= 1'b0;
      resp_error <= 1'b0;
    end else begin
      if (raise) begin
        cl_awvalid <= 1'b1;
      end else if (cl_awready) begin
        cl_awvalid <= 1'b0;
      end
      outstanding <= outstanding + {{(OUTSTANDING_W - 1) {1'b0}}, aw_fire}
                   - {{(OUTSTANDING_W - 1) {1'b0}}, cl_bvalid};
      done <= ~aborting & ~done & last_taken & ~gather_full & ~cl_awvalid & ~send_valid &
              (outstanding == {OUTSTANDING_W{1'b0}}) & ~cl_bvalid;
      resp_error <= cl_bvalid & (cl_bresp != AMV_AXI_RESP_OKAY);
    end
  end

  always @(posedge clk) begin
    if (raise) begin
      cl_awaddr <= {gather_addr, {BEAT_SHIFT{1'b0}}};
      held_data <= gather_data;
      held_strb <= gather_strb;
    end
  end

  // Queue the beat once its address is taken
  amv_sync_fifo #(
      .WIDTH (SEND_W),
      .DEPTH (SEND_DEPTH),
      .ADDR_W(SEND_ADDR_W)
  ) u_send (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (),
      .in_data  ({held_strb, held_data}),
      .out_valid(send_valid),
      .out_ready(cl_wready),
      .out_data ({cl_wstrb, cl_wdata}),
      .level    (send_level)
  );

  assign cl_wvalid = send_valid;
  assign idle_now = ~running & (setup == 4'd0) & ~gather_full & ~cl_awvalid & ~send_valid &
                (outstanding == {OUTSTANDING_W{1'b0}});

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
