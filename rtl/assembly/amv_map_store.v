// Saliency and edge map store
module amv_map_store #(
    parameter integer WORDS = 10368
) (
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
    map_rd_valid,
    map_rd_data
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"

  localparam integer SETS = AMV_BIN_SETS;
  localparam integer VIEWS = 2;
  localparam integer BANKS = SETS * VIEWS;
  localparam integer SAMPLE_W = 2 * AMV_MAP_W;
  localparam integer WORD_W = 2 * SAMPLE_W;
  localparam integer WORD_ADDR_W = AMV_VERTEX_W - 1;
  localparam integer LATENCY = AMV_MAP_READ_LATENCY;
  localparam integer TAG_W = 2 + WORD_ADDR_W;
  localparam integer REQUEST_W = 2 + AMV_VERTEX_W + SAMPLE_W;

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
  output wire [VIEWS-1:0] map_rd_valid;
  output wire [VIEWS*SAMPLE_W-1:0] map_rd_data;

  integer stage;

  // Write requests behind a register slice
  wire slice_ready;
  wire request_valid;
  wire request_ready;
  wire [REQUEST_W-1:0] request_data;
  wire request_set;
  wire request_view;
  wire [AMV_VERTEX_W-1:0] request_vertex;
  wire [SAMPLE_W-1:0] request_sample;
  wire [TAG_W-1:0] request_tag;
  wire request_hazard;
  wire [BANKS-1:0] solve_read;
  wire request_bank_read;
  wire merge_issue;

  // Merge loop, one stage a cycle from the bank read to the data return
  reg [LATENCY-1:0] merge_valid;
  reg [TAG_W-1:0] merge_tag[0:LATENCY-1];
  reg [LATENCY-1:0] merge_high;
  reg [SAMPLE_W-1:0] merge_sample[0:LATENCY-1];
  wire [TAG_W-1:0] return_tag;
  wire [1:0] return_bank;
  wire [WORD_W-1:0] return_word;

  // Write stage
  reg store_valid;
  reg [1:0] store_bank;
  reg [WORD_ADDR_W-1:0] store_addr;
  reg [WORD_W-1:0] store_word;

  // Feeder reads, one delay line a view
  reg [LATENCY-1:0] read_valid[0:VIEWS-1];
  reg [LATENCY-1:0] read_set[0:VIEWS-1];
  reg [LATENCY-1:0] read_high[0:VIEWS-1];

  // Bank ports
  wire [BANKS-1:0] bank_rd_en;
  wire [BANKS*WORD_W-1:0] bank_rd_data;
  wire [BANKS-1:0] bank_rd_valid;

  // Take a sample only for a set that no solve reads
  amv_reg_slice #(
      .WIDTH(REQUEST_W)
  ) u_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (map_wr_valid & ~map_set_busy[map_wr_set]),
      .in_ready (slice_ready),
      .in_data  ({map_wr_set, map_wr_view, map_wr_vertex, map_wr_edge, map_wr_saliency}),
      .out_valid(request_valid),
      .out_ready(request_ready),
      .out_data (request_data)
  );

  assign map_wr_ready = slice_ready & ~map_set_busy[map_wr_set];

  assign request_set = request_data[REQUEST_W-1];
  assign request_view = request_data[REQUEST_W-2];
  assign request_vertex = request_data[SAMPLE_W+:AMV_VERTEX_W];
  assign request_sample = request_data[SAMPLE_W-1:0];
  assign request_tag = {request_set, request_view, request_vertex[AMV_VERTEX_W-1:1]};

  // Hold a sample while its word is still in the merge loop. A bank read sees
  // only writes issued before it, so the loop and the write stage are checked.
  function hazard_of;
    input [TAG_W-1:0] tag;
    input [LATENCY-1:0] valid;
    input store;
    input [TAG_W-1:0] store_tag;
    integer index;
    begin
      hazard_of = store & (store_tag == tag);
      for (index = 0; index < LATENCY; index = index + 1) begin
        hazard_of = hazard_of | (valid[index] & (merge_tag[index] == tag));
      end
    end
  endfunction

  assign request_hazard = hazard_of(
      request_tag, merge_valid, store_valid, {store_bank, store_addr}
  );
  // Give the bank read port to a solve read of the same bank
  assign request_bank_read = solve_read[request_tag[TAG_W-1:TAG_W-2]];
  assign request_ready = ~request_hazard & ~request_bank_read;
  assign merge_issue = request_valid & request_ready;

  // Carry each merge to its data return
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid <= {LATENCY{1'b0}};
    end else begin
      merge_valid <= {merge_valid[LATENCY-2:0], merge_issue};
    end
  end

  always @(posedge clk) begin
    merge_tag[0] <= request_tag;
    merge_high[0] <= request_vertex[0];
    merge_sample[0] <= request_sample;
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      merge_tag[stage] <= merge_tag[stage-1];
      merge_high[stage] <= merge_high[stage-1];
      merge_sample[stage] <= merge_sample[stage-1];
    end
  end

  // Put the sample into its half of the returned word
  assign return_tag  = merge_tag[LATENCY-1];
  assign return_bank = return_tag[TAG_W-1:TAG_W-2];
  assign return_word = bank_rd_data[return_bank*WORD_W+:WORD_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_valid <= 1'b0;
    end else begin
      store_valid <= merge_valid[LATENCY-1];
    end
  end

  always @(posedge clk) begin
    store_bank <= return_bank;
    store_addr <= return_tag[WORD_ADDR_W-1:0];
    if (merge_high[LATENCY-1]) begin
      store_word <= {merge_sample[LATENCY-1], return_word[SAMPLE_W-1:0]};
    end else begin
      store_word <= {return_word[WORD_W-1:SAMPLE_W], merge_sample[LATENCY-1]};
    end
  end

  // One bank per set and view, bank index {set, view}, with its read port
  // shared by the solve and the merge loop
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [1:0] BANK_INDEX = bank;
      localparam integer VIEW = bank % VIEWS;

      wire merge_read;
      wire [WORD_ADDR_W-1:0] read_addr;

      assign solve_read[bank] = map_rd_en[VIEW] & (map_rd_set == BANK_INDEX[1]);
      assign merge_read = merge_issue & (request_tag[TAG_W-1:TAG_W-2] == BANK_INDEX);
      assign bank_rd_en[bank] = solve_read[bank] | merge_read;
      assign read_addr = solve_read[bank] ? map_rd_vertex[VIEW*AMV_VERTEX_W+1+:WORD_ADDR_W] :
          request_tag[WORD_ADDR_W-1:0];

      amv_ram_tree #(
          .WIDTH      (WORD_W),
          .DEPTH      (WORDS),
          .ADDR_W     (WORD_ADDR_W),
          .GROUP_DEPTH(AMV_MAP_GROUP_DEPTH),
          .LEVELS     (AMV_MAP_LEVELS)
      ) u_tree (
          .clk     (clk),
          .rst_n   (rst_n),
          .wr_en   (store_valid & (store_bank == BANK_INDEX)),
          .wr_addr (store_addr),
          .wr_data (store_word),
          .rd_en   (bank_rd_en[bank]),
          .rd_addr (read_addr),
          .rd_data (bank_rd_data[bank*WORD_W+:WORD_W]),
          .rd_valid(bank_rd_valid[bank])
      );
    end
  endgenerate

  // The checker compares the bank returns with the delay lines
  wire unused_bank_valid;
  assign unused_bank_valid = ^bank_rd_valid;

  // Return each feeder read with the half of its vertex
  genvar view;
  generate
    for (view = 0; view < VIEWS; view = view + 1) begin : g_read
      wire [WORD_W-1:0] word;
      wire return_set;
      wire return_high;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_valid[view] <= {LATENCY{1'b0}};
        end else begin
          read_valid[view] <= {read_valid[view][LATENCY-2:0], map_rd_en[view]};
        end
      end

      always @(posedge clk) begin
        read_set[view]  <= {read_set[view][LATENCY-2:0], map_rd_set};
        read_high[view] <= {read_high[view][LATENCY-2:0], map_rd_vertex[view*AMV_VERTEX_W]};
      end

      assign return_set = read_set[view][LATENCY-1];
      assign return_high = read_high[view][LATENCY-1];
      assign word = return_set ? bank_rd_data[(VIEWS+view)*WORD_W+:WORD_W] :
                                 bank_rd_data[view*WORD_W+:WORD_W];
      assign map_rd_valid[view] = read_valid[view][LATENCY-1];
      assign map_rd_data[view*SAMPLE_W+:SAMPLE_W] = return_high ? word[WORD_W-1:SAMPLE_W] :
                                                                  word[SAMPLE_W-1:0];
    end
  endgenerate

endmodule
