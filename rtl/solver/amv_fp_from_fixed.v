// Fixed-point to solver-format conversion
module amv_fp_from_fixed #(
    parameter integer IN_W  = 32,
    parameter integer FRAC  = 12,
    parameter integer TAG_W = 1
) (
    clk,
    rst_n,
    in_valid,
    in_value,
    in_tag,
    out_valid,
    out_word,
    out_overflow,
    out_tag
);

  `include "amv_fp.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [IN_W-1:0] in_value;
  input wire [TAG_W-1:0] in_tag;
  output wire out_valid;
  output wire [AMV_FP_W-1:0] out_word;
  output wire out_overflow;
  output wire [TAG_W-1:0] out_tag;

  amv_fp_pack #(
      .IN_W (IN_W),
      .FRAC (FRAC),
      .TAG_W(TAG_W)
  ) u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_value    (in_value),
      .in_overflow (1'b0),
      .in_tag      (in_tag),
      .out_valid   (out_valid),
      .out_word    (out_word),
      .out_overflow(out_overflow),
      .out_tag     (out_tag)
  );

endmodule
