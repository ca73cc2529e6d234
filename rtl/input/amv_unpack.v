// Frame stream unpacker
module amv_unpack (
    clk,
    rst_n,
    cfg_view_w,
    up_in_valid,
    up_in_ready,
    up_in_data,
    up_in_sof,
    up_in_eol,
    up_out_valid,
    up_out_ready,
    up_out_data
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"

  localparam integer UP_W = AMV_PIXEL_W + AMV_VIEW_X_W + AMV_VIEW_Y_W + 2;

  input wire clk;
  input wire rst_n;
  input wire [AMV_VIEW_X_W-1:0] cfg_view_w;

  // Frame stream; the two spare bits and end of line are not needed
  input wire up_in_valid;
  output wire up_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMV_VID_DATA_W-1:0] up_in_data;
  input wire up_in_eol;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire up_in_sof;

  // Pixels tagged with view and position
  output wire up_out_valid;
  input wire up_out_ready;
  output wire [UP_W-1:0] up_out_data;

  reg [AMV_VIEW_X_W-1:0] pix_x;
  reg [AMV_VIEW_Y_W-1:0] pix_y;
  reg pix_view;

  wire take;
  wire [AMV_VIEW_X_W-1:0] x_now;
  wire [AMV_VIEW_Y_W-1:0] y_now;
  wire view_now;
  wire view_end;
  wire [UP_W-1:0] record;

  assign take = up_in_valid & up_in_ready;

  // Start of frame restarts the count
  assign x_now = up_in_sof ? {AMV_VIEW_X_W{1'b0}} : pix_x;
  assign y_now = up_in_sof ? {AMV_VIEW_Y_W{1'b0}} : pix_y;
  assign view_now = up_in_sof ? 1'b0 : pix_view;
  assign view_end = (x_now == cfg_view_w - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_x <= {AMV_VIEW_X_W{1'b0}};
      pix_y <= {AMV_VIEW_Y_W{1'b0}};
      pix_view <= 1'b0;
    end else if (take) begin
      pix_x <= view_end ? {AMV_VIEW_X_W{1'b0}} : x_now + 1'b1;
      pix_view <= view_now ^ view_end;
      pix_y <= y_now + {{(AMV_VIEW_Y_W - 1) {1'b0}}, view_end & view_now};
    end
  end

  assign record = {up_in_sof, view_now, y_now, x_now, up_in_data[AMV_PIXEL_W-1:0]};

  amv_reg_slice #(
      .WIDTH(UP_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (up_in_valid),
      .in_ready (up_in_ready),
      .in_data  (record),
      .out_valid(up_out_valid),
      .out_ready(up_out_ready),
      .out_data (up_out_data)
  );

endmodule
