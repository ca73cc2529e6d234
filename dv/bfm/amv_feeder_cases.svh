// Feeder test cases

// Included in the module of a feeder testbench after its case contents (grid_cols to exp_data),
// build_dir, errors and wrote_map, which follows each map write handshake at the clock edge.

// Shadow words of the register set
localparam int WORD_GRID_SIZE = (AMV_REG_GRID_SIZE - AMV_REG_SHADOW_FIRST) / 4;
localparam int WORD_GRID_RECIP = (AMV_REG_GRID_RECIP - AMV_REG_SHADOW_FIRST) / 4;
localparam int WORD_LAMBDA_T = (AMV_REG_LAMBDA_T - AMV_REG_SHADOW_FIRST) / 4;

task automatic read_hex32(input string path, input int count, output logic [31:0] words[$]);
  int file;
  logic [31:0] value;
  words.delete();
  file = $fopen(path, "r");
  if (file == 0) $fatal(1, "missing %s", path);
  for (int index = 0; index < count; index++) begin
    void'($fscanf(file, "%h", value));
    words.push_back(value);
  end
  $fclose(file);
endtask

task automatic read_hex35(input string path, input int count, output logic [34:0] words[$]);
  int file;
  logic [34:0] value;
  words.delete();
  file = $fopen(path, "r");
  if (file == 0) $fatal(1, "missing %s", path);
  for (int index = 0; index < count; index++) begin
    void'($fscanf(file, "%h", value));
    words.push_back(value);
  end
  $fclose(file);
endtask

// Load a case and build its register set and frame record
task automatic load_case(input string name);
  int file;
  int recip, scene_cut, prev_slot;
  longint scratch;
  logic [31:0] lambdas[5];
  int dram_lines, map_lines;
  string prefix;
  prefix = {build_dir, "/", name};
  file = $fopen({prefix, ".meta"}, "r");
  if (file == 0) $fatal(1, "missing %s.meta", name);
  void'($fscanf(file, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                grid_cols, grid_rows, recip, scene_cut, bin_set_of_case, prev_present,
                prev_slot, scratch, lambdas[0], lambdas[1], lambdas[2], lambdas[3],
                lambdas[4], dram_lines, map_lines, exp_cfg_count[0], exp_data_count[0],
                exp_cfg_count[1], exp_data_count[1]));
  $fclose(file);

  memory.dram.clear_memory();
  if (memory.dram.load_file_pairs({prefix, ".dram"}) != dram_lines) begin
    $error("%s.dram does not hold %0d beats", name, dram_lines);
    errors++;
  end
  for (int core = 0; core < 2; core++) begin
    read_hex32({prefix, ".cfg", core == 0 ? "0" : "1"}, exp_cfg_count[core], exp_cfg[core]);
    read_hex35({prefix, ".data", core == 0 ? "0" : "1"}, exp_data_count[core], exp_data[core]);
  end

  // Unused fields carry noise, which the feeder must ignore
  for (int word = 0; word < AMV_SET_W / 32; word++) feed_set[word*32+:32] = $urandom;
  feed_set[WORD_GRID_SIZE*32+:32] = {9'd0, grid_rows[6:0], 8'd0, grid_cols[7:0]};
  feed_set[WORD_GRID_RECIP*32+:32] = recip;
  for (int index = 0; index < 5; index++) feed_set[(WORD_LAMBDA_T+index)*32+:32] = lambdas[index];
  for (int bit_index = 0; bit_index < AMV_FRAME_W; bit_index++) feed_frame[bit_index] = $urandom_range(0, 1);
  feed_frame[AMV_FRAME_SCENE_CUT_BIT] = scene_cut[0];
  feed_frame[AMV_FRAME_BIN_SET_BIT] = bin_set_of_case[0];
  feed_prev_slot = prev_slot[1:0];
  feed_prev_valid = prev_present[0];
  feed_scratch_base = scratch[39:0];
endtask

// Write the maps of a case through the write port, one set or both
task automatic write_maps(input string name, input int only_set);
  int file;
  int set_index, view, vertex, saliency, edge_value;
  int lines;
  file = $fopen({build_dir, "/", name, ".map"}, "r");
  if (file == 0) $fatal(1, "missing %s.map", name);
  lines = 0;
  while ($fscanf(file, "%h %h %h %h %h", set_index, view, vertex, saliency, edge_value) == 5) begin
    if (only_set >= 0 && set_index != only_set) continue;
    @(negedge clk);
    map_wr_valid = 1'b1;
    map_wr_set = set_index[0];
    map_wr_view = view[0];
    map_wr_vertex = vertex[14:0];
    map_wr_saliency = saliency[15:0];
    map_wr_edge = edge_value[15:0];
    @(negedge clk iff wrote_map);
    map_wr_valid = 1'b0;
    if ($urandom_range(0, 3) == 0) @(negedge clk);
    lines++;
  end
  $fclose(file);
  $display("%s: %0d map samples written", name, lines);
endtask
