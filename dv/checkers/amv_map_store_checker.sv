// Map store checker
module amv_map_store_checker #(
    parameter int LATENCY = 5
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] map_set_busy,
    input logic        map_wr_valid,
    input logic        map_wr_ready,
    input logic        map_wr_set,
    input logic        map_wr_view,
    input logic [14:0] map_wr_vertex,
    input logic [15:0] map_wr_saliency,
    input logic [15:0] map_wr_edge,
    input logic [ 1:0] map_rd_en,
    input logic        map_rd_set,
    input logic [29:0] map_rd_vertex,
    input logic [ 1:0] map_rd_valid,
    input logic [63:0] map_rd_data,
    input logic        store_valid,
    input logic        store_set,
    input logic [ 3:0] bank_rd_en,
    input logic [ 3:0] bank_rd_valid
);

  logic write;
  logic [31:0] written[logic [16:0]];
  logic [32:0] expected[2][$];
  int unsigned in_flight[2];
  int unsigned since_reset;

  assign write = map_wr_valid && map_wr_ready;

  // Never write a set that a solve reads
  a_write_free : assert property (@(posedge clk) disable iff (!rst_n)
      write |-> !map_set_busy[map_wr_set])
  else $error("%m: map set %0d written while its solve reads it", map_wr_set);

  // A solve reads a set only after its last taken sample is stored
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight[0] <= 0;
      in_flight[1] <= 0;
      since_reset <= 0;
    end else begin
      for (int set = 0; set < 2; set++) begin
        in_flight[set] <= in_flight[set] + (write && map_wr_set == set) - (store_valid && store_set == set);
      end
      if (since_reset < LATENCY) begin
        since_reset <= since_reset + 1;
      end
    end
  end

  a_read_stored : assert property (@(posedge clk) disable iff (!rst_n)
      map_rd_en != 2'b00 |-> in_flight[map_rd_set] == 0)
  else $error("%m: map set %0d read with %0d samples still in flight", map_rd_set, in_flight[map_rd_set]);

  a_no_overlap : assert property (@(posedge clk) disable iff (!rst_n)
      !(write && map_rd_en != 2'b00 && map_wr_set == map_rd_set))
  else $error("%m: map set read and written in one cycle");

  // Reads come only from the set of the running solve
  a_read_busy : assert property (@(posedge clk) disable iff (!rst_n)
      map_rd_en != 2'b00 |-> map_set_busy[map_rd_set])
  else $error("%m: map set %0d read outside its solve", map_rd_set);

  // The writer holds a sample until it is taken
  a_write_hold : assert property (@(posedge clk) disable iff (!rst_n)
      map_wr_valid && !map_wr_ready |=> map_wr_valid &&
      $stable({map_wr_set, map_wr_view, map_wr_vertex, map_wr_saliency, map_wr_edge}))
  else $error("%m: map write dropped before ready");

  a_reset_quiet : assert property (@(posedge clk) !rst_n |-> !map_wr_ready)
  else $error("%m: map write taken in reset");

  // Every read returns after the fixed latency, in the banks and at the port
  for (genvar view = 0; view < 2; view++) begin : g_view
    a_read_latency : assert property (@(posedge clk) disable iff (!rst_n)
        since_reset >= LATENCY |-> map_rd_valid[view] == $past(map_rd_en[view], LATENCY))
    else $error("%m: map read of view %0d returned off its latency", view);
  end

  a_bank_latency : assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= LATENCY |-> bank_rd_valid == $past(bank_rd_en, LATENCY))
  else $error("%m: map bank return %b against reads %b", bank_rd_valid, $past(bank_rd_en, LATENCY));

  // Compare every returned sample pair with the last one written to its vertex
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected[0].delete();
      expected[1].delete();
    end else begin
      for (int view = 0; view < 2; view++) begin
        if (map_rd_valid[view]) begin
          if (expected[view].size() == 0) begin
            $error("%m: map return of view %0d without a read", view);
          end else begin
            logic [32:0] head;
            head = expected[view].pop_front();
            if (head[32] && map_rd_data[view*32+:32] !== head[31:0]) begin
              $error("%m: view %0d read %h, written %h", view, map_rd_data[view*32+:32], head[31:0]);
            end
          end
        end
        if (map_rd_en[view]) begin
          logic [16:0] key;
          key = {map_rd_set, 1'(view), map_rd_vertex[view*15+:15]};
          expected[view].push_back(written.exists(key) ? {1'b1, written[key]} : 33'd0);
        end
      end
      if (write) begin
        written[{map_wr_set, map_wr_view, map_wr_vertex}] = {map_wr_edge, map_wr_saliency};
      end
    end
  end

endmodule
