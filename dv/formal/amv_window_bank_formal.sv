// Window bank proof harness
module amv_window_bank_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       op_valid,
    input logic       op_clear,
    input logic       op_sweep,
    input logic [1:0] op_addr,
    input logic [3:0] weight,
    input logic [3:0] value
);

  localparam int DEPTH = 4;
  localparam int ADDR_W = 2;
  localparam int LATENCY = 3;

  logic old_valid;
  logic old_sweep;
  logic [23:0] old_weight;
  logic [33:0] old_value;

  amv_window_bank #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .op_valid  (op_valid),
      .op_clear  (op_clear),
      .op_sweep  (op_sweep),
      .op_addr   (op_addr),
      .op_weight ({12'd0, weight}),
      .op_value  ({22'd0, value}),
      .old_valid (old_valid),
      .old_sweep (old_sweep),
      .old_weight(old_weight),
      .old_value (old_value)
  );

  // Start in reset, then clear every address before adding, as the window does. The first
  // clear of an address returns the power-up contents, which are not checked.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  logic [DEPTH-1:0] cleared;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cleared <= '0;
    else if (op_valid && op_clear) cleared[op_addr] <= 1'b1;
  end

  always_comb begin
    if (op_valid && !op_clear) assume (cleared[op_addr]);
  end

  // Reference sums, applied in arrival order
  logic [23:0] ref_weight [DEPTH];
  logic [33:0] ref_value [DEPTH];
  logic [LATENCY-1:0] expect_valid;
  logic [LATENCY-1:0] expect_known;
  logic [LATENCY-1:0] expect_sweep;
  logic [23:0] expect_weight [LATENCY];
  logic [33:0] expect_value [LATENCY];

  always_ff @(posedge clk) begin
    if (op_valid) begin
      if (op_clear) begin
        ref_weight[op_addr] <= '0;
        ref_value[op_addr] <= '0;
      end else begin
        ref_weight[op_addr] <= ref_weight[op_addr] + weight;
        ref_value[op_addr] <= ref_value[op_addr] + value;
      end
    end
    expect_weight[0] <= ref_weight[op_addr];
    expect_value[0] <= ref_value[op_addr];
    for (int stage = 1; stage < LATENCY; stage++) begin
      expect_weight[stage] <= expect_weight[stage-1];
      expect_value[stage] <= expect_value[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= '0;
      expect_known <= '0;
      expect_sweep <= '0;
    end else begin
      expect_sweep <= {expect_sweep[LATENCY-2:0], op_valid && op_clear && op_sweep};
      expect_valid <= {expect_valid[LATENCY-2:0], op_valid && op_clear};
      expect_known <= {expect_known[LATENCY-2:0], op_valid && op_clear && cleared[op_addr]};
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_clear_output : assert (old_valid == expect_valid[LATENCY-1]);
      p_sweep_flag : assert (!old_valid || old_sweep == expect_sweep[LATENCY-1]);
      p_old_sums : assert (!expect_known[LATENCY-1] || (old_weight == expect_weight[LATENCY-1] &&
                                          old_value == expect_value[LATENCY-1]));
    end
  end

endmodule
