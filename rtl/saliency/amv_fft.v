// Pipelined 1D FFT core
module amv_fft (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               fft_clear,
    input  wire        [ 1:0] fft_length,
    input  wire               fft_inverse,
    input  wire               fft_halve,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire               in_keep,
    input  wire signed [21:0] in_re,
    input  wire signed [21:0] in_im,
    output reg                out_valid,
    input  wire               out_ready,
    output reg signed  [21:0] out_re,
    output reg signed  [21:0] out_im
);

  localparam integer DATA_W = 22;
  localparam integer STAGES = 9;
  localparam [1:0] LENGTH_512 = 2'd0;
  localparam [1:0] LENGTH_256 = 2'd1;
  localparam [1:0] LENGTH_32 = 2'd2;
  localparam [1:0] LENGTH_16 = 2'd3;

  wire                     step;
  reg         [STAGES-1:0] stage_active;
  wire        [  STAGES:0] chain_live;
  wire        [  STAGES:0] chain_keep;
  wire signed [DATA_W-1:0] chain_re     [0:STAGES];
  wire signed [DATA_W-1:0] chain_im     [0:STAGES];

  // Give every stage its own copy of the halving mode, one cycle behind the
  // input, because one register could not drive all nine butterflies in time.
  // The mode must therefore settle a cycle before the first point of a run.
  (* keep *)reg         [STAGES-1:0] stage_halve;

  always @(posedge clk) begin
    stage_halve <= {STAGES{fft_halve}};
  end

  // Move the whole pipeline with each accepted point
  assign in_ready = !fft_clear && (!out_valid || out_ready);
  assign step = in_valid && in_ready;

  // Select the active stages for the length
  always @(*) begin
    case (fft_length)
      LENGTH_512: stage_active = 9'b111111111;
      LENGTH_256: stage_active = 9'b111111110;
      LENGTH_32: stage_active = 9'b111110000;
      LENGTH_16: stage_active = 9'b111100000;
      default: stage_active = 9'b111111111;
    endcase
  end

  // Swap the parts for an inverse transform
  assign chain_live[0] = 1'b1;
  assign chain_keep[0] = in_keep;
  assign chain_re[0]   = fft_inverse ? in_im : in_re;
  assign chain_im[0]   = fft_inverse ? in_re : in_im;

  genvar s;
  generate
    for (s = 0; s < STAGES; s = s + 1) begin : g_stage
      amv_fft_stage #(
          .STAGE(s)
      ) u_stage (
          .clk     (clk),
          .rst_n   (rst_n),
          .clear   (fft_clear),
          .step    (step),
          .active  (stage_active[s]),
          .halve   (stage_halve[s]),
          .in_live (chain_live[s]),
          .in_keep (chain_keep[s]),
          .in_re   (chain_re[s]),
          .in_im   (chain_im[s]),
          .out_live(chain_live[s+1]),
          .out_keep(chain_keep[s+1]),
          .out_re  (chain_re[s+1]),
          .out_im  (chain_im[s+1])
      );
    end
  endgenerate

  // Output register, swapped back for an inverse transform
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (fft_clear) begin
      out_valid <= 1'b0;
    end else if (step) begin
      out_valid <= chain_live[STAGES] && chain_keep[STAGES];
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (step) begin
      out_re <= fft_inverse ? chain_im[STAGES] : chain_re[STAGES];
      out_im <= fft_inverse ? chain_re[STAGES] : chain_im[STAGES];
    end
  end

endmodule
