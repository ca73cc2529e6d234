// Partial-carry-save adder
module amv_pcs_add #(
    parameter integer SEG_W = 12,
    parameter integer SEGS = 9
) (
    input  wire [SEG_W*SEGS-1:0] a_sum,
    input  wire [    2*SEGS-1:0] a_carry,
    input  wire [SEG_W*SEGS-1:0] b_sum,
    input  wire [    2*SEGS-1:0] b_carry,
    output wire [SEG_W*SEGS-1:0] sum,
    output wire [    2*SEGS-1:0] carry
);

  // Each segment adds its two sums and the two carries saved into it, and
  // saves its own carry (at most two) for the segment above. The carry out of
  // the top segment is dropped, which is the two's complement wrap.
  genvar segment;
  generate
    for (segment = 0; segment < SEGS; segment = segment + 1) begin : g_segment
      wire [SEG_W+1:0] total;

      assign total = {2'b00, a_sum[segment*SEG_W+:SEG_W]}
                   + {2'b00, b_sum[segment*SEG_W+:SEG_W]}
                   + {{SEG_W{1'b0}}, a_carry[2*segment+:2]}
                   + {{SEG_W{1'b0}}, b_carry[2*segment+:2]};
      assign sum[segment*SEG_W+:SEG_W] = total[SEG_W-1:0];

      if (segment + 1 < SEGS) begin : g_save
        assign carry[2*(segment+1)+:2] = total[SEG_W+1:SEG_W];
      end else begin : g_wrap
        wire unused_carry_out;
        assign unused_carry_out = ^total[SEG_W+1:SEG_W];
      end
    end
  endgenerate

  assign carry[1:0] = 2'b00;

endmodule
