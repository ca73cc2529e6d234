// Saliency and edge map store
module amv_map_store (
    clk,
    rst_n,
    map_set_busy,
    map_wr_valid,
    map_wr_ready,
    map_wr_set,
    map_wr_view,
    map_wr_vertex,
    map_wr_saliency,
    map_wr_edge,
    map_rd_en,
    map_rd_set,
    map_rd_vertex,
    map_rd_data
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"

  localparam integer SETS = AMV_BIN_SETS;
  localparam integer VIEWS = 2;
  localparam integer SAMPLE_W = 2 * AMV_MAP_W;

  input wire clk;
  input wire rst_n;
  input wire [SETS-1:0] map_set_busy;
  input wire map_wr_valid;
  output wire map_wr_ready;
  input wire map_wr_set;
  input wire map_wr_view;
  input wire [AMV_VERTEX_W-1:0] map_wr_vertex;
  input wire [AMV_MAP_W-1:0] map_wr_saliency;
  input wire [AMV_MAP_W-1:0] map_wr_edge;
  input wire [VIEWS-1:0] map_rd_en;
  input wire map_rd_set;
  input wire [VIEWS*AMV_VERTEX_W-1:0] map_rd_vertex;
  output wire [VIEWS*SAMPLE_W-1:0] map_rd_data;

  reg                run;
  reg                rd_set_s1;
  wire               write;
  wire [SAMPLE_W-1:0] bank_data[0:SETS*VIEWS-1];

  // Accept nothing in reset or while the set is read by a solve
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else begin
      run <= 1'b1;
    end
  end

  assign map_wr_ready = run & ~map_set_busy[map_wr_set];
  assign write = map_wr_valid & map_wr_ready;

  // One bank per set and view
  genvar set_index;
  genvar view_index;
  generate
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin : g_set
      for (view_index = 0; view_index < VIEWS; view_index = view_index + 1) begin : g_view
        amv_ram_1r1w #(
            .WIDTH (SAMPLE_W),
            .DEPTH (AMV_VERTEX_MAX),
            .ADDR_W(AMV_VERTEX_W)
        ) u_bank (
            .clk    (clk),
            .wr_en  (write & (map_wr_set == set_index) & (map_wr_view == view_index)),
            .wr_addr(map_wr_vertex),
            .wr_data({map_wr_edge, map_wr_saliency}),
            .rd_en  (map_rd_en[view_index] & (map_rd_set == set_index)),
            .rd_addr(map_rd_vertex[view_index*AMV_VERTEX_W+:AMV_VERTEX_W]),
            .rd_data(bank_data[set_index*VIEWS+view_index])
        );
      end
    end
  endgenerate

  // Select the set that was read
  always @(posedge clk) begin
    if (|map_rd_en) begin
      rd_set_s1 <= map_rd_set;
    end
  end

  assign map_rd_data = rd_set_s1 ? {bank_data[3], bank_data[2]} : {bank_data[1], bank_data[0]};

endmodule
