// FFT stage delay line
module amv_fft_delay #(
    parameter integer WIDTH  = 45,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             advance,
    input  wire [WIDTH-1:0] din,
    output wire [WIDTH-1:0] dout
);

  generate
    if (DEPTH <= 4) begin : g_regs
      reg [WIDTH-1:0] line[0:DEPTH-1];
      integer i;
      wire unused_control;

      assign unused_control = rst_n ^ clear;

      // Shift on every advance
      always @(posedge clk) begin
        if (advance) begin
          line[0] <= din;
          for (i = 1; i < DEPTH; i = i + 1) begin
            line[i] <= line[i-1];
          end
        end
      end

      assign dout = line[DEPTH-1];
    end else begin : g_ram
      reg  [ADDR_W-1:0] write_ptr;
      wire [ADDR_W-1:0] read_ptr;

      // Advance the ring pointer
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_ptr <= {ADDR_W{1'b0}};
        end else if (clear) begin
          write_ptr <= {ADDR_W{1'b0}};
        end else if (advance) begin
          write_ptr <= write_ptr + 1'b1;
        end
      end

      // Read the slot of the next advance one step early, because the read data is registered.
      assign read_ptr = write_ptr + 1'b1;

      amv_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_line (
          .clk    (clk),
          .wr_en  (advance),
          .wr_addr(write_ptr),
          .wr_data(din),
          .rd_en  (advance),
          .rd_addr(read_ptr),
          .rd_data(dout)
      );
    end
  endgenerate

endmodule
