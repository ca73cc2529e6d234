// Window bank with read-modify-write
module amv_window_bank #(
    parameter integer DEPTH = 34560,
    parameter integer ADDR_W = 16,
    parameter integer LEVELS = 2,
    parameter integer GROUP_DEPTH = 2048
) (
    clk,
    rst_n,
    op_valid,
    op_clear,
    op_sweep,
    op_addr,
    op_weight,
    op_value,
    old_valid,
    old_sweep,
    old_weight,
    old_value
);

  `include "amv_if.vh"

  input wire clk;
  input wire rst_n;
  input wire op_valid;
  input wire op_clear;
  input wire op_sweep;
  input wire [ADDR_W-1:0] op_addr;
  input wire [AMV_WEIGHT_W-1:0] op_weight;
  input wire [AMV_VALUE_W-1:0] op_value;
  output reg old_valid;
  output reg old_sweep;
  output reg [AMV_WSUM_W-1:0] old_weight;
  output reg [AMV_VSUM_W-1:0] old_value;

  localparam integer WSUM_W = AMV_WSUM_W;
  localparam integer VSUM_W = AMV_VSUM_W;
  localparam integer WORD_W = WSUM_W + VSUM_W;

  // Stages 1 to LOOP follow an operation from its issue: the read data arrive in stage READ, the
  // sums are added in stage ADD and written in stage WRITE. A read issued up to LOOP cycles after
  // a write of its address cannot see that write in the RAM.
  localparam integer READ = 1 + 2 * LEVELS;
  localparam integer ADD = READ + 1;
  localparam integer WRITE = READ + 2;
  localparam integer LOOP = WRITE;
  localparam integer FAR = LOOP - 1;

  reg     [          LOOP:1] stage_valid;
  reg     [           ADD:1] stage_clear;
  reg     [           ADD:1] stage_sweep;
  reg     [      ADDR_W-1:0] stage_addr   [1:LOOP];
  reg     [AMV_WEIGHT_W-1:0] stage_weight [ 1:ADD];
  reg     [ AMV_VALUE_W-1:0] stage_value  [ 1:ADD];
  reg     [           ADD:1] stage_near;
  reg     [         FAR-1:0] stage_far;
  reg     [         FAR-1:0] stage_pick   [2:READ];
  reg     [         FAR-1:0] first_far;
  reg                        far_seen;
  reg     [          LOOP:1] issue_match;
  reg     [      WORD_W-1:0] add_base;
  reg     [      WORD_W-1:0] write_word;
  reg     [      WORD_W-1:0] history      [1:READ];
  reg     [      WORD_W-1:0] forward_word;
  integer                    stage;
  integer                    place;

  wire    [      WORD_W-1:0] ram_word;
  // The read valid of the RAM is read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  wire                       ram_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire    [      WORD_W-1:0] base_word;
  wire    [      WSUM_W-1:0] base_weight;
  wire    [      VSUM_W-1:0] base_value;

  amv_ram_tree #(
      .WIDTH      (WORD_W),
      .DEPTH      (DEPTH),
      .ADDR_W     (ADDR_W),
      .GROUP_DEPTH(GROUP_DEPTH),
      .LEVELS     (LEVELS)
  ) u_ram (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (stage_valid[WRITE]),
      .wr_addr (stage_addr[WRITE]),
      .wr_data (write_word),
      .rd_en   (op_valid),
      .rd_addr (op_addr),
      .rd_data (ram_word),
      .rd_valid(ram_valid)
  );

  // Compare the issued address with every operation in flight, one comparator a stage
  always @(*) begin
    for (stage = 1; stage <= LOOP; stage = stage + 1) begin
      issue_match[stage] = stage_valid[stage] & (stage_addr[stage] == op_addr);
    end
  end

  // Step the operations through the stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= {LOOP{1'b0}};
    end else begin
      stage_valid <= {stage_valid[LOOP-1:1], op_valid};
    end
  end

  always @(posedge clk) begin
    stage_clear <= {stage_clear[ADD-1:1], op_clear};
    stage_sweep <= {stage_sweep[ADD-1:1], op_sweep};
    stage_near <= {stage_near[ADD-1:1], issue_match[1]};
    stage_far <= issue_match[LOOP:2];
    stage_addr[1] <= op_addr;
    stage_weight[1] <= op_weight;
    stage_value[1] <= op_value;
    for (stage = 2; stage <= LOOP; stage = stage + 1) begin
      stage_addr[stage] <= stage_addr[stage-1];
    end
    for (stage = 2; stage <= ADD; stage = stage + 1) begin
      stage_weight[stage] <= stage_weight[stage-1];
      stage_value[stage]  <= stage_value[stage-1];
    end
  end

  // Keep only the youngest older write of the address, a stage after the compare
  always @(*) begin
    far_seen = 1'b0;
    for (place = 0; place < FAR; place = place + 1) begin
      first_far[place] = stage_far[place] & ~far_seen;
      far_seen = far_seen | stage_far[place];
    end
  end

  always @(posedge clk) begin
    stage_pick[2] <= first_far;
    for (stage = 3; stage <= READ; stage = stage + 1) begin
      stage_pick[stage] <= stage_pick[stage-1];
    end
  end

  // Keep every word written for as long as a read issued behind it can miss it
  always @(posedge clk) begin
    history[1] <= write_word;
    for (stage = 2; stage <= READ; stage = stage + 1) begin
      history[stage] <= history[stage-1];
    end
  end

  // Register the stored sums, or those of the youngest older write that the read missed. The
  // write just ahead is not done yet, so its sums are forwarded at the adder in the next stage.
  always @(*) begin
    forward_word = write_word & {WORD_W{stage_pick[READ][0]}};
    for (place = 1; place < FAR; place = place + 1) begin
      forward_word = forward_word | (history[place] & {WORD_W{stage_pick[READ][place]}});
    end
  end

  always @(posedge clk) begin
    add_base <= (|stage_pick[READ]) ? forward_word : ram_word;
  end

  // Add or clear
  assign base_word   = stage_near[ADD] ? write_word : add_base;
  assign base_weight = base_word[WSUM_W-1:0];
  assign base_value  = base_word[WORD_W-1:WSUM_W];

  always @(posedge clk) begin
    if (stage_clear[ADD]) begin
      write_word <= {WORD_W{1'b0}};
    end else begin
      write_word <= {
        base_value + {8'd0, stage_value[ADD]}, base_weight + {8'd0, stage_weight[ADD]}
      };
    end
  end

  // Old sums of a read-and-clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_valid <= 1'b0;
    end else begin
      old_valid <= stage_valid[ADD] & stage_clear[ADD];
    end
  end

  always @(posedge clk) begin
    old_sweep  <= stage_sweep[ADD];
    old_weight <= base_weight;
    old_value  <= base_value;
  end

endmodule
