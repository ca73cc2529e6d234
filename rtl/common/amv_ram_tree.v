// Staged two-port RAM
module amv_ram_tree #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 1024,
    parameter integer ADDR_W = 10,
    parameter integer GROUP_DEPTH = 1024,
    parameter integer LEVELS = 2
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    output wire              rd_valid
);

  function integer bits_for;
    input integer count;
    begin
      bits_for = 0;
      while ((1 << bits_for) < count) begin
        bits_for = bits_for + 1;
      end
    end
  endfunction

  function integer power;
    input integer base;
    input integer exponent;
    integer step;
    begin
      power = 1;
      for (step = 0; step < exponent; step = step + 1) begin
        power = power * base;
      end
    end
  endfunction

  function integer ceil_div;
    input integer count;
    input integer size;
    begin
      ceil_div = (count + size - 1) / size;
    end
  endfunction

  // Group size, rounded up to a power of two
  localparam integer GROUP_W = (bits_for(GROUP_DEPTH) < ADDR_W) ? bits_for(GROUP_DEPTH) : ADDR_W;
  localparam integer GROUP_WORDS = 1 << GROUP_W;
  localparam integer GROUPS = (LEVELS > 0) ? ceil_div(DEPTH, GROUP_WORDS) : 1;
  localparam integer INDEX_W = (ADDR_W > GROUP_W) ? ADDR_W - GROUP_W : 1;

  // Fewest branches a node that reach every group in LEVELS steps
  function integer branches;
    input integer groups;
    input integer levels;
    begin
      branches = 1;
      while ((levels > 0) && (power(
          branches, levels
      ) < groups)) begin
        branches = branches + 1;
      end
    end
  endfunction

  localparam integer BRANCHES = branches(GROUPS, LEVELS);

  // Register copies at a fan-out level, 1 to LEVELS; level 0 is the ports and the last level has
  // one copy a group
  function integer fan_count;
    input integer level;
    begin
      fan_count = ceil_div(GROUPS, power(BRANCHES, LEVELS - level));
    end
  endfunction

  function integer fan_offset;
    input integer level;
    integer step;
    begin
      fan_offset = 0;
      for (step = 0; step < level; step = step + 1) begin
        fan_offset = fan_offset + fan_count(step);
      end
    end
  endfunction

  // Nodes at a merge level, 0 (the groups) to LEVELS (one node)
  function integer merge_count;
    input integer level;
    begin
      merge_count = ceil_div(GROUPS, power(BRANCHES, level));
    end
  endfunction

  function integer merge_offset;
    input integer level;
    integer step;
    begin
      merge_offset = 0;
      for (step = 0; step < level; step = step + 1) begin
        merge_offset = merge_offset + merge_count(step);
      end
    end
  endfunction

  localparam integer FAN_TOTAL = fan_offset(LEVELS);
  localparam integer MERGE_TOTAL = merge_offset(LEVELS + 1);

  generate
    if (LEVELS == 0) begin : g_flat
      reg rd_valid_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_valid_q <= 1'b0;
        end else begin
          rd_valid_q <= rd_en;
        end
      end

      assign rd_valid = rd_valid_q;

      amv_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end else begin : g_tree
      wire [        FAN_TOTAL-1:0] fan_wr_en;
      wire [ FAN_TOTAL*ADDR_W-1:0] fan_wr_addr;
      wire [  FAN_TOTAL*WIDTH-1:0] fan_wr_data;
      wire [        FAN_TOTAL-1:0] fan_rd_en;
      wire [ FAN_TOTAL*ADDR_W-1:0] fan_rd_addr;
      wire [      MERGE_TOTAL-1:0] merge_valid;
      wire [MERGE_TOTAL*WIDTH-1:0] merge_data;

      genvar level;
      genvar copy;
      genvar group;
      genvar node;

      // Fan-out levels that carry the whole address
      for (level = 1; level < LEVELS; level = level + 1) begin : g_fan
        for (copy = 0; copy < fan_count(level); copy = copy + 1) begin : g_copy
          localparam integer HERE = fan_offset(level) + copy;
          localparam integer PARENT = fan_offset(level - 1) + copy / BRANCHES;

          wire              in_wr_en = fan_wr_en[PARENT];
          wire [ADDR_W-1:0] in_wr_addr = fan_wr_addr[PARENT*ADDR_W+:ADDR_W];
          wire [ WIDTH-1:0] in_wr_data = fan_wr_data[PARENT*WIDTH+:WIDTH];
          wire              in_rd_en = fan_rd_en[PARENT];
          wire [ADDR_W-1:0] in_rd_addr = fan_rd_addr[PARENT*ADDR_W+:ADDR_W];

          // Keep each copy its own register so that synthesis does not join equal copies
          (* keep *)
          reg               wr_en_q;
          (* keep *)
          reg  [ADDR_W-1:0] wr_addr_q;
          (* keep *)
          reg  [ WIDTH-1:0] wr_data_q;
          (* keep *)
          reg               rd_en_q;
          (* keep *)
          reg  [ADDR_W-1:0] rd_addr_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              wr_en_q <= 1'b0;
              rd_en_q <= 1'b0;
            end else begin
              wr_en_q <= in_wr_en;
              rd_en_q <= in_rd_en;
            end
          end

          always @(posedge clk) begin
            wr_addr_q <= in_wr_addr;
            wr_data_q <= in_wr_data;
            rd_addr_q <= in_rd_addr;
          end

          assign fan_wr_en[HERE]                  = wr_en_q;
          assign fan_wr_addr[HERE*ADDR_W+:ADDR_W] = wr_addr_q;
          assign fan_wr_data[HERE*WIDTH+:WIDTH]   = wr_data_q;
          assign fan_rd_en[HERE]                  = rd_en_q;
          assign fan_rd_addr[HERE*ADDR_W+:ADDR_W] = rd_addr_q;
        end
      end

      // Ports at level 0
      assign fan_wr_en[0]            = wr_en;
      assign fan_wr_addr[ADDR_W-1:0] = wr_addr;
      assign fan_wr_data[WIDTH-1:0]  = wr_data;
      assign fan_rd_en[0]            = rd_en;
      assign fan_rd_addr[ADDR_W-1:0] = rd_addr;

      // Last fan-out level and one RAM a group
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        localparam integer PARENT = fan_offset(LEVELS - 1) + group / BRANCHES;
        localparam integer WORDS = (group == GROUPS - 1) ? DEPTH - group * GROUP_WORDS : GROUP_WORDS;
        localparam [INDEX_W-1:0] INDEX = group;
        localparam integer WORD_BITS = bits_for(WORDS);
        localparam integer WORD_ADDR_W = (GROUPS == 1) ? ADDR_W : (WORD_BITS > 0) ? WORD_BITS : 1;

        wire                   wr_hit;
        wire                   rd_hit;
        wire [      WIDTH-1:0] group_data;

        // Keep each copy its own register so that synthesis does not join equal copies
        (* keep *)
        reg                    wr_en_q;
        (* keep *)
        reg  [WORD_ADDR_W-1:0] wr_addr_q;
        (* keep *)
        reg  [      WIDTH-1:0] wr_data_q;
        (* keep *)
        reg                    rd_en_q;
        (* keep *)
        reg  [WORD_ADDR_W-1:0] rd_addr_q;
        reg                    read_q;

        // Decode the group from the upper address bits
        if (GROUPS > 1) begin : g_decode
          assign wr_hit = fan_wr_addr[PARENT*ADDR_W+GROUP_W+:INDEX_W] == INDEX;
          assign rd_hit = fan_rd_addr[PARENT*ADDR_W+GROUP_W+:INDEX_W] == INDEX;
        end else begin : g_single
          assign wr_hit = 1'b1;
          assign rd_hit = 1'b1;
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            wr_en_q <= 1'b0;
            rd_en_q <= 1'b0;
            read_q  <= 1'b0;
          end else begin
            wr_en_q <= fan_wr_en[PARENT] & wr_hit;
            rd_en_q <= fan_rd_en[PARENT] & rd_hit;
            read_q  <= rd_en_q;
          end
        end

        always @(posedge clk) begin
          wr_addr_q <= fan_wr_addr[PARENT*ADDR_W+:WORD_ADDR_W];
          wr_data_q <= fan_wr_data[PARENT*WIDTH+:WIDTH];
          rd_addr_q <= fan_rd_addr[PARENT*ADDR_W+:WORD_ADDR_W];
        end

        amv_ram_1r1w #(
            .WIDTH (WIDTH),
            .DEPTH (WORDS),
            .ADDR_W(WORD_ADDR_W)
        ) u_ram (
            .clk    (clk),
            .wr_en  (wr_en_q),
            .wr_addr(wr_addr_q),
            .wr_data(wr_data_q),
            .rd_en  (rd_en_q),
            .rd_addr(rd_addr_q),
            .rd_data(group_data)
        );

        assign merge_valid[group]             = read_q;
        assign merge_data[group*WIDTH+:WIDTH] = group_data;
      end

      // Merge levels, an AND-OR of up to BRANCHES children each
      for (level = 1; level <= LEVELS; level = level + 1) begin : g_merge
        for (node = 0; node < merge_count(level); node = node + 1) begin : g_node
          localparam integer HERE = merge_offset(level) + node;
          localparam integer FIRST = merge_offset(level - 1) + node * BRANCHES;
          localparam integer CHILDREN = (merge_count(
              level - 1
          ) - node * BRANCHES < BRANCHES) ? merge_count(
              level - 1
          ) - node * BRANCHES : BRANCHES;

          reg     [WIDTH-1:0] merged;
          reg                 any;
          reg                 valid_q;
          reg     [WIDTH-1:0] data_q;
          integer             child;

          always @(*) begin
            merged = {WIDTH{1'b0}};
            any    = 1'b0;
            for (child = FIRST; child < FIRST + CHILDREN; child = child + 1) begin
              merged = merged | (merge_data[child*WIDTH+:WIDTH] & {WIDTH{merge_valid[child]}});
              any    = any | merge_valid[child];
            end
          end

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              valid_q <= 1'b0;
            end else begin
              valid_q <= any;
            end
          end

          // Hold the last word read at the root
          always @(posedge clk) begin
            if (any || (level < LEVELS)) begin
              data_q <= merged;
            end
          end

          assign merge_valid[HERE]             = valid_q;
          assign merge_data[HERE*WIDTH+:WIDTH] = data_q;
        end
      end

      assign rd_data  = merge_data[(MERGE_TOTAL-1)*WIDTH+:WIDTH];
      assign rd_valid = merge_valid[MERGE_TOTAL-1];
    end
  endgenerate

endmodule
