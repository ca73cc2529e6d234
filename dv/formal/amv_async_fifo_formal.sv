// Asynchronous FIFO proof harness
module amv_async_fifo_formal (
    input logic wr_clk,
    input logic rd_clk,
    input logic wr_rst_request,
    input logic rd_rst_request,
    input logic wr_valid,
    input logic rd_ready
);

  localparam int WIDTH = 4;
  localparam int ADDR_W = 2;
  localparam int IN_FLIGHT_MAX = 6;
  localparam logic [WIDTH-1:0] HALF = 1 << (WIDTH - 1);

  logic wr_ready;
  logic rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic [WIDTH-1:0] wr_data;

  // Resets assert at any time and release two edges of their own clock later, as through the
  // reset synchronizer
  logic [1:0] wr_rst_sync = 2'b00;
  logic [1:0] rd_rst_sync = 2'b00;
  logic wr_rst_n;
  logic rd_rst_n;
  assign wr_rst_n = wr_rst_sync[1];
  assign rd_rst_n = rd_rst_sync[1];

  always_ff @(posedge wr_clk or posedge wr_rst_request) begin
    if (wr_rst_request) wr_rst_sync <= 2'b00;
    else wr_rst_sync <= {wr_rst_sync[0], 1'b1};
  end

  always_ff @(posedge rd_clk or posedge rd_rst_request) begin
    if (rd_rst_request) rd_rst_sync <= 2'b00;
    else rd_rst_sync <= {rd_rst_sync[0], 1'b1};
  end

  amv_async_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data)
  );

  // Number every word written; the number never resets
  logic [WIDTH-1:0] sequence_next = '0;
  always_ff @(posedge wr_clk) begin
    if (wr_rst_n && wr_valid && wr_ready) sequence_next <= sequence_next + 1'b1;
  end
  assign wr_data = sequence_next;

  // Last word read, and the read handshake of the cycle before
  logic read_any = 1'b0;
  logic [WIDTH-1:0] last_read;
  logic past_wait = 1'b0;
  logic [WIDTH-1:0] past_data;
  logic [WIDTH-1:0] age;
  logic [WIDTH-1:0] step;
  logic [WIDTH-1:0] last_age;
  assign age = sequence_next - rd_data;
  assign step = rd_data - last_read;
  assign last_age = sequence_next - last_read;

  always_ff @(posedge rd_clk) begin
    past_wait <= rd_rst_n && rd_valid && !rd_ready;
    past_data <= rd_data;
    if (rd_rst_n && rd_valid && rd_ready) begin
      read_any <= 1'b1;
      last_read <= rd_data;
    end
  end

  // Properties
  always_ff @(posedge rd_clk) begin
    if (rd_rst_n && rd_valid && rd_ready) begin
      p_written : assert (age >= 1 && age <= IN_FLIGHT_MAX);
      if (read_any && last_age < HALF) p_in_order : assert (step >= 1 && step < HALF);
    end
    if (rd_rst_n && past_wait) begin
      p_held : assert (rd_valid && rd_data == past_data);
    end
    if (!rd_rst_n) p_rd_closed : assert (!rd_valid);
  end

  // Reachability: a second word read, and a word read after both sides were reset
  logic both_reset = 1'b0;
  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n && !wr_rst_n && read_any) both_reset <= 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    c_second : cover (rd_rst_n && rd_valid && rd_ready && read_any);
    c_after_reset : cover (rd_rst_n && rd_valid && rd_ready && both_reset);
  end

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) p_wr_closed : assert (!wr_ready);
  end

endmodule
