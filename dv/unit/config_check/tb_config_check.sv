// Configuration check testbench
module tb_config_check;

  `include "amv_regs.vh"

  localparam int SHADOW_WORDS = AMV_SET_W / 32;
  localparam logic [15:0] SHADOW_BASE = 16'h0100;
  localparam int SETTLE_CYCLES = 8;
  localparam int RANDOM_CASES = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [31:0] words[SHADOW_WORDS];
  logic [AMV_SET_W-1:0] set;
  logic [AMV_CFG_CODE_W-1:0] code_m2m;
  logic [AMV_CFG_CODE_W-1:0] code_inline;

  int errors = 0;
  int checks = 0;
  int seen_m2m[10];
  int seen_inline[10];

  always_comb begin
    for (int word = 0; word < SHADOW_WORDS; word++) set[32*word+:32] = words[word];
  end

  amv_config_check #(
      .INLINE(0)
  ) dut_m2m (
      .clk  (clk),
      .rst_n(rst_n),
      .set  (set),
      .code (code_m2m)
  );

  amv_config_check #(
      .INLINE(1)
  ) dut_inline (
      .clk  (clk),
      .rst_n(rst_n),
      .set  (set),
      .code (code_inline)
  );

  // Stop a hung run
  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "config_check: watchdog expired");
  end

  function automatic int word_of(input logic [15:0] addr);
    return (addr - SHADOW_BASE) / 4;
  endfunction

  function automatic int gcd(input int a, input int b);
    while (b != 0) begin
      int rest = a % b;
      a = b;
      b = rest;
    end
    return a;
  endfunction

  // Largest SIGMA2_DISP of one pass, by N and row step (interface specification, Supported range
  // of the inline build)
  function automatic int antialias_limit(input int views, input int row_step);
    case (views)
      1: return 38;
      2: return 64;
      3: return row_step == 0 ? 95 : 133;
      4: return 177;
      5: return (row_step == 2 || row_step == 3) ? 228 : 177;
      6: return (row_step == 0 || row_step == 3) ? 228 : 285;
      7, 8: return 348;
      default: return row_step == 0 ? 348 : 417;
    endcase
  endfunction

  // Token rule of the inline build: the last row granted with a line clears the token row of the
  // source row still being rendered (interface specification, Supported range of the inline build)
  function automatic bit token_refused(input longint step_y, input longint delay, input longint margin);
    longint grain = 4096;
    for (int bit_index = 11; bit_index >= 0; bit_index--) begin
      if (step_y[bit_index]) grain = longint'(1) << bit_index;
    end
    return 4096 * (margin + 1) - grain > (delay - 2) * step_y;
  endfunction

  // Throttle rule of the inline build: a held source row must start at least a line period's
  // retire ahead of its first reader
  function automatic bit throttle_refused(input longint step_y, input longint delay,
                                          input longint margin);
    bit holds = (delay - 1) * step_y >= (48 - margin) * 4096;
    return holds && step_y > (47 - 2 * margin) * 4096;
  endfunction

  // Panel step limits of either build: the box keeps 3 sigma of an unwarped splat
  function automatic bit step_refused(input longint step_x, input longint step_y);
    return ((623 * step_x * step_x) >> 24) > 27926 || ((623 * step_y * step_y) >> 24) > 25600;
  endfunction

  // Code of the configuration error table, lowest first
  function automatic int expected_code(input bit inline_build);
    int in_size = words[word_of(AMV_REG_IN_SIZE)];
    int grid = words[word_of(AMV_REG_GRID_SIZE)];
    logic [31:0] lattice = words[word_of(AMV_REG_LATTICE)];
    logic [31:0] out_delay = words[word_of(AMV_REG_OUT_DELAY)];
    logic [31:0] panel = words[word_of(AMV_REG_PANEL_SIZE)];
    int view_w = in_size & 'h7FF;
    int view_h = (in_size >> 16) & 'h7FF;
    int cols = grid & 'hFF;
    int rows = (grid >> 16) & 'h7F;
    int a = lattice[3:0];
    int b = lattice[7:4];
    int n = lattice[15:12];
    int step_x = words[word_of(AMV_REG_PANEL_STEP)][15:0];
    int step_y = words[word_of(AMV_REG_PANEL_STEP)][31:16];
    int delay = out_delay[5:0];
    int margin = out_delay[21:16];
    int panel_h = panel[27:16];
    int delay_rows = delay * step_y;
    int count = words[word_of(AMV_REG_VIEW_CFG)][3:0];
    int row_step = 0;

    if (view_w < 64 || view_w > 1920 || view_h < 32 || view_h > 1080) return 1;
    if (cols < 2 || cols > 192 || rows < 2 || rows > 108) return 2;
    if (n == 0 || n > 9 || gcd(a, n) != 1) return 3;
    if (inline_build && words[word_of(AMV_REG_IN_FORMAT)][AMV_FMT_TOP_BOTTOM_BIT]) return 4;
    if (margin > 23) return 5;
    if (step_y * (view_h - 1) / 4096 + margin >= panel_h + 48) return 5;
    if (inline_build && (delay_rows < 20 * 4096 || delay_rows > 32 * 4096)) return 5;
    if (inline_build && step_y * (delay - 5) >= (48 - margin) * 4096) return 5;
    if (inline_build && token_refused(step_y, delay, margin)) return 5;
    if (inline_build && throttle_refused(step_y, delay, margin)) return 5;
    if (panel[11:0] > 3840 || panel[27:16] > 2160) return 6;
    if (count == 0 || count > 9) return 7;
    if (inline_build) begin
      while ((a * row_step + b) % n != 0) row_step++;
      if (words[word_of(AMV_REG_SIGMA2_DISP)][15:0] > antialias_limit(n, row_step)) return 8;
    end
    if (step_refused(step_x, step_y)) return 9;
    return 0;
  endfunction

  // A valid inline set, 320x180 views into a 640x360 panel with nine views
  task automatic base_set();
    foreach (words[word]) words[word] = $urandom();
    words[word_of(AMV_REG_IN_SIZE)] = 180 << 16 | 320;
    words[word_of(AMV_REG_IN_FORMAT)] = 32'h4;
    words[word_of(AMV_REG_GRID_SIZE)] = 18 << 16 | 32;
    words[word_of(AMV_REG_VIEW_CFG)] = 32'h1000_0009;
    words[word_of(AMV_REG_PANEL_SIZE)] = 360 << 16 | 640;
    words[word_of(AMV_REG_PANEL_STEP)] = 32'h2000_2000;
    words[word_of(AMV_REG_LATTICE)] = 9 << 12 | 2 << 4 | 1;
    words[word_of(AMV_REG_SIGMA2_DISP)] = 32'h0040;
    words[word_of(AMV_REG_OUT_DELAY)] = 8 << 16 | 10;
  endtask

  task automatic set_field(input logic [15:0] addr, input int lsb, input int width,
                           input int value);
    logic [31:0] mask = ((32'h1 << width) - 1) << lsb;
    words[word_of(addr)] = (words[word_of(addr)] & ~mask) | ((32'(value) << lsb) & mask);
  endtask

  // Hold the set until both checks have taken it, then compare both codes
  task automatic check(input string what);
    int want_m2m = expected_code(1'b0);
    int want_inline = expected_code(1'b1);
    repeat (SETTLE_CYCLES) @(posedge clk);
    checks++;
    seen_m2m[want_m2m]++;
    seen_inline[want_inline]++;
    if (code_m2m !== 8'(want_m2m) || code_inline !== 8'(want_inline)) begin
      errors++;
      if (errors <= 20) begin
        $error("config_check: %s: codes %0d and %0d, expected %0d and %0d", what, code_m2m,
               code_inline, want_m2m, want_inline);
      end
    end
  endtask

  // Check a directed case against its intended codes as well
  task automatic check_codes(input string what, input int want_m2m, input int want_inline);
    if (expected_code(1'b0) != want_m2m || expected_code(1'b1) != want_inline) begin
      errors++;
      $error("config_check: %s: reference gives %0d and %0d, intended %0d and %0d", what,
             expected_code(1'b0), expected_code(1'b1), want_m2m, want_inline);
    end
    check(what);
  endtask

  task automatic margin_set(input int view_h, input int panel_h, input int step_y, input int delay,
                            input int margin);
    base_set();
    set_field(AMV_REG_IN_SIZE, 16, 11, view_h);
    set_field(AMV_REG_PANEL_SIZE, 16, 12, panel_h);
    set_field(AMV_REG_PANEL_STEP, 16, 16, step_y);
    set_field(AMV_REG_OUT_DELAY, 0, 6, delay);
    set_field(AMV_REG_OUT_DELAY, 16, 6, margin);
  endtask

  // Accept the last nominal row plus the margin at PH + 47 and refuse it at PH + 48
  task automatic bottom_edge(input int view_h, input int step_y, input int delay, input int margin);
    int last = step_y * (view_h - 1) / 4096 + margin;
    margin_set(view_h, last - 47, step_y, delay, margin);
    check_codes($sformatf("%0d lines at step %0d, margin %0d, panel height %0d", view_h, step_y,
                          margin, last - 47), 0, 0);
    margin_set(view_h, last - 48, step_y, delay, margin);
    check_codes($sformatf("%0d lines at step %0d, margin %0d, panel height %0d", view_h, step_y,
                          margin, last - 48), 5, 5);
  endtask

  // Check the line buffer rule alone, with the last source row well inside the panel
  task automatic buffer_case(input int step_y, input int delay, input int margin, input int want);
    margin_set(1080, 2160, step_y, delay, margin);
    set_field(AMV_REG_IN_SIZE, 0, 11, 1920);
    check_codes($sformatf("line buffer at step %0d, delay %0d, margin %0d", step_y, delay, margin),
                0, want);
  endtask

  // Accept the largest margin at a delay and refuse one more in the inline build
  task automatic margin_edge(input int step_y, input int delay, input int largest);
    margin_set(180, 720, step_y, delay, largest);
    check_codes($sformatf("step %0d, delay %0d, margin %0d", step_y, delay, largest), 0, 0);
    margin_set(180, 720, step_y, delay, largest + 1);
    check_codes($sformatf("step %0d, delay %0d, margin %0d", step_y, delay, largest + 1),
                largest >= 23 ? 5 : 0, 5);
  endtask

  // A set of the given view and panel height, step and OUT_DELAY, all else as the base set
  task automatic stream_set(input int view_w, input int view_h, input int panel_h, input int step,
                            input int delay, input int margin);
    margin_set(view_h, panel_h, step[31:16], delay, margin);
    set_field(AMV_REG_IN_SIZE, 0, 11, view_w);
    set_field(AMV_REG_PANEL_STEP, 0, 16, step[15:0]);
  endtask

  // Draw a delay and margin near the edges of the token and throttle rules
  task automatic random_rule_case();
    static int steps[] = '{8192, 4096, 6144, 12288, 16384, 5461, 8193, 4660, 3072, 10240};
    int step_y = $urandom_range(3) == 0 ? $urandom_range(1024, 26256) : steps[$urandom_range(9)];
    int delay = (20 * 4096 + step_y - 1) / step_y + $urandom_range(12 * 4096 / step_y + 1);
    int edges[4];
    int margin;
    int grain = step_y & -step_y;
    if (grain > 4096 || step_y % 4096 == 0) grain = 4096;
    edges[0] = ((delay - 2) * step_y + grain) / 4096 - 1;
    edges[1] = 48 - (delay - 1) * step_y / 4096;
    edges[2] = (47 * 4096 - step_y) / 8192;
    edges[3] = 48 - (delay - 5) * step_y / 4096;
    margin = edges[$urandom_range(3)] + $urandom_range(2) - 1;
    if (margin < 0 || margin > 24) margin = $urandom_range(24);
    if (delay > 63) delay = 63;
    margin_set(180, 720, step_y, delay, margin);
    check($sformatf("token and throttle rules: step %0d, delay %0d, margin %0d", step_y, delay,
                    margin));
  endtask

  // Draw a set around both margin rules
  task automatic random_margin_case();
    static int steps[] = '{2048, 2731, 3072, 4096, 5120, 6144, 8192, 9216, 16384};
    int step_y = $urandom_range(3) == 0 ? $urandom_range(16'hFFFF) : steps[$urandom_range(8)];
    int view_h = $urandom_range(1) == 0 ? 1080 : $urandom_range(1080, 32);
    int margin = $urandom_range(24);
    int panel_h = step_y * (view_h - 1) / 4096 + margin - 48 + $urandom_range(2);
    int delay = $urandom_range(63);
    if (panel_h < 0 || panel_h > 4095) panel_h = $urandom_range(4095);
    if ($urandom_range(1) == 0) begin
      delay = (48 - margin) * 4096 / (step_y == 0 ? 1 : step_y) + 4 + $urandom_range(2);
      if (delay > 63) delay = $urandom_range(63);
    end
    margin_set(view_h, panel_h, step_y, delay, margin);
    check($sformatf("margin rules: %0d lines, panel height %0d, step %0d, delay %0d, margin %0d",
                    view_h, panel_h, step_y, delay, margin));
  endtask

  // Pick a field value near one of its limits, or anywhere in the field
  function automatic int edge_value(input int limits[$], input int width);
    if ($urandom_range(3) == 0) return $urandom_range((1 << width) - 1);
    return limits[$urandom_range(limits.size() - 1)] + $urandom_range(2) - 1;
  endfunction

  task automatic random_case();
    base_set();
    for (int field = 0; field < 13; field++) begin
      if ($urandom_range(4) != 0) continue;
      case (field)
        0: set_field(AMV_REG_IN_SIZE, 0, 11, edge_value('{64, 1920}, 11));
        1: set_field(AMV_REG_IN_SIZE, 16, 11, edge_value('{32, 1080}, 11));
        2: set_field(AMV_REG_GRID_SIZE, 0, 8, edge_value('{2, 192}, 8));
        3: set_field(AMV_REG_GRID_SIZE, 16, 7, edge_value('{2, 108}, 7));
        4: set_field(AMV_REG_LATTICE, 0, 16, $urandom_range(16'hFFFF));
        5: set_field(AMV_REG_IN_FORMAT, 0, 1, $urandom_range(1));
        6: set_field(AMV_REG_OUT_DELAY, 0, 6, edge_value('{10, 16, 20, 32}, 6));
        7: set_field(AMV_REG_OUT_DELAY, 16, 6, edge_value('{23, 32}, 6));
        8: set_field(AMV_REG_PANEL_STEP, 16, 16, edge_value('{4096, 8192, 16384, 26256}, 16));
        9: set_field(AMV_REG_PANEL_SIZE, 0, 12, edge_value('{3840}, 12));
        10: set_field(AMV_REG_PANEL_SIZE, 16, 12, edge_value('{2160}, 12));
        11: set_field(AMV_REG_VIEW_CFG, 0, 4, $urandom_range(15));
        default: set_field(AMV_REG_PANEL_STEP, 0, 16, edge_value('{8192, 27423, 32768}, 16));
      endcase
    end
    if ($urandom_range(1) == 0) begin
      set_field(AMV_REG_SIGMA2_DISP, 0, 16, edge_value('{38, 64, 95, 133, 177, 228, 285, 348, 417},
                                                         16));
    end
    check("random set");
  endtask

  initial begin
    static int grid_values[] = '{0, 1, 2, 3, 191, 192, 193, 255};
    static int step_values[] = '{4096, 8192, 8191, 8193, 12288, 5461};
    // Delays of at most 5 lines, each at the smallest step that brings it to 20 rows
    static int short_delays[4][2] = '{'{5, 16384}, '{4, 20480}, '{3, 27307}, '{2, 40960}};
    // Largest margins at steps 2.0 (delays 10 to 16), 1.0 (20 to 32) and 3.0 (7 to 10)
    static int margins_step2[] = '{16, 18, 20, 22, 22, 22, 22};
    static int margins_step1[] = '{18, 19, 20, 21, 22, 23, 23, 23, 23, 23, 22, 21, 20};
    static int margins_step3[] = '{15, 18, 21, 22};

    base_set();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    $display("config_check: limits of each range field");
    base_set();
    check("valid set");
    for (int value = 62; value <= 66; value++) begin
      base_set();
      set_field(AMV_REG_IN_SIZE, 0, 11, value);
      check($sformatf("view width %0d", value));
      base_set();
      set_field(AMV_REG_IN_SIZE, 0, 11, value + 1856);
      check($sformatf("view width %0d", value + 1856));
      base_set();
      set_field(AMV_REG_IN_SIZE, 16, 11, value - 32);
      check($sformatf("view height %0d", value - 32));
      base_set();
      set_field(AMV_REG_IN_SIZE, 16, 11, value + 1016);
      check($sformatf("view height %0d", value + 1016));
    end
    foreach (grid_values[i]) begin
      automatic int value = grid_values[i];
      base_set();
      set_field(AMV_REG_GRID_SIZE, 0, 8, value);
      check($sformatf("grid columns %0d", value));
      base_set();
      set_field(AMV_REG_GRID_SIZE, 16, 7, value > 127 ? value - 84 : value);
      check($sformatf("grid rows %0d", value > 127 ? value - 84 : value));
    end
    for (int value = 3838; value <= 3842; value++) begin
      base_set();
      set_field(AMV_REG_PANEL_SIZE, 0, 12, value);
      check($sformatf("panel width %0d", value));
      base_set();
      set_field(AMV_REG_PANEL_SIZE, 16, 12, value - 1680);
      check($sformatf("panel height %0d", value - 1680));
    end
    for (int value = 0; value < 16; value++) begin
      base_set();
      set_field(AMV_REG_VIEW_CFG, 0, 4, value);
      check($sformatf("view count %0d", value));
    end
    base_set();
    set_field(AMV_REG_IN_FORMAT, 0, 1, 1);
    check("top/bottom input");

    $display("config_check: delay and margin");
    for (int margin = 0; margin < 64; margin++) begin
      base_set();
      set_field(AMV_REG_OUT_DELAY, 16, 6, margin);
      check($sformatf("margin %0d", margin));
    end
    for (int delay = 0; delay < 64; delay++) begin
      foreach (step_values[i]) begin
        automatic int step = step_values[i];
        base_set();
        set_field(AMV_REG_OUT_DELAY, 0, 6, delay);
        set_field(AMV_REG_PANEL_STEP, 16, 16, step);
        check($sformatf("delay %0d at step %0d", delay, step));
      end
    end

    $display("config_check: margin rules of the last source row and the line buffer");
    bottom_edge(180, 8192, 10, 8);
    bottom_edge(180, 8192, 16, 22);
    bottom_edge(1080, 4096, 25, 23);
    bottom_edge(1080, 2048, 40, 0);
    bottom_edge(1080, 8192, 10, 0);
    buffer_case(4096, 32, 20, 0);
    buffer_case(4096, 32, 21, 5);
    buffer_case(8192, 16, 22, 0);
    buffer_case(2048, 63, 18, 0);
    buffer_case(2048, 63, 19, 5);
    foreach (short_delays[i]) begin
      for (int margin = 0; margin <= 23; margin++) begin
        margin_set(180, 2160, short_delays[i][1], short_delays[i][0], margin);
        check($sformatf("delay %0d at step %0d, margin %0d", short_delays[i][0],
                        short_delays[i][1], margin));
      end
    end
    for (int index = 0; index < RANDOM_CASES / 2; index++) random_margin_case();

    $display("config_check: token and throttle rules of the inline delay and margin");
    foreach (margins_step2[i]) margin_edge(8192, i + 10, margins_step2[i]);
    foreach (margins_step1[i]) margin_edge(4096, i + 20, margins_step1[i]);
    foreach (margins_step3[i]) margin_edge(12288, i + 7, margins_step3[i]);
    margin_edge(6144, 14, 17);
    margin_edge(6144, 15, 19);
    margin_edge(6144, 16, 20);
    margin_edge(6144, 17, 22);
    margin_edge(6144, 21, 22);
    stream_set(256, 32, 38, 32'h2000_1000, 10, 23);
    check_codes("256x32 at step 2.0 down, delay 10, margin 23", 0, 5);
    stream_set(256, 32, 38, 32'h2000_1000, 11, 19);
    check_codes("256x32 at step 2.0 down, delay 11, margin 19", 0, 5);
    stream_set(256, 32, 38, 32'h2000_1000, 11, 18);
    check_codes("256x32 at step 2.0 down, delay 11, margin 18", 0, 0);
    stream_set(64, 32, 24, 32'h2000_1000, 10, 8);
    check_codes("64x32 at step 2.0 down, delay 10, margin 8", 0, 0);
    stream_set(64, 40, 40, 32'h2000_1B13, 10, 1);
    check_codes("64x40 at step 2.0 down, delay 10, margin 1", 0, 0);
    for (int index = 0; index < RANDOM_CASES / 2; index++) random_rule_case();

    $display("config_check: panel step limits");
    stream_set(64, 32, 24, 32'h2000_6B1F, 10, 8);
    check_codes("step 0x6B1F across", 0, 0);
    stream_set(64, 32, 24, 32'h2000_6B20, 10, 8);
    check_codes("step 0x6B20 across", 9, 9);
    stream_set(64, 32, 24, 32'h2000_A000, 10, 8);
    check_codes("step 10.0 across", 9, 9);
    stream_set(64, 32, 24, 32'h2000_FFFF, 10, 8);
    check_codes("step 0xFFFF across", 9, 9);
    stream_set(320, 180, 1200, 32'h6690_2000, 4, 8);
    check_codes("step 0x6690 down", 0, 0);
    stream_set(320, 180, 1200, 32'h6691_2000, 4, 8);
    check_codes("step 0x6691 down", 9, 9);
    stream_set(320, 180, 1200, 32'h6691_2000, 4, 24);
    check_codes("step 0x6691 down with margin 24", 5, 5);
    for (int step = 16'h6B00; step <= 16'h6B40; step++) begin
      stream_set(64, 32, 24, 32'h2000_0000 | step, 10, 8);
      check($sformatf("step %h across", step));
    end
    for (int step = 16'h6680; step <= 16'h66A0; step++) begin
      stream_set(320, 180, 1200, step << 16 | 32'h2000, 4, 8);
      check($sformatf("step %h down", step));
    end

    $display("config_check: every lattice and the anti-aliasing limit of each");
    for (int fields = 0; fields < 'h1000; fields++) begin
      automatic int lattice = fields[7:0] | fields[11:8] << 12;
      base_set();
      set_field(AMV_REG_LATTICE, 0, 16, lattice | $urandom_range(15) << 8);
      check($sformatf("lattice %h", lattice));
      if (lattice[15:12] >= 1 && lattice[15:12] <= 9 && gcd(lattice[3:0], lattice[15:12]) == 1) begin
        automatic int row_step = 0;
        while ((lattice[3:0] * row_step + lattice[7:4]) % lattice[15:12] != 0) row_step++;
        for (int offset = -1; offset <= 1; offset++) begin
          automatic int sigma2 = antialias_limit(lattice[15:12], row_step) + offset;
          set_field(AMV_REG_SIGMA2_DISP, 0, 16, sigma2);
          check($sformatf("lattice %h, SIGMA2_DISP %0d", lattice, sigma2));
        end
      end
    end
    base_set();
    set_field(AMV_REG_SIGMA2_DISP, 0, 16, 16'hFFFF);
    check("SIGMA2_DISP 0xFFFF with nine views");

    $display("config_check: %0d random sets", RANDOM_CASES);
    for (int index = 0; index < RANDOM_CASES; index++) random_case();

    $display("config_check: a core reset with a refused set");
    base_set();
    set_field(AMV_REG_OUT_DELAY, 16, 6, 24);
    check("margin 24 before the reset");
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    check("margin 24 after the reset");

    foreach (seen_inline[code]) begin
      $display("config_check: code %0d expected in %0d memory-to-memory and %0d inline sets", code,
               seen_m2m[code], seen_inline[code]);
    end
    foreach (seen_inline[code]) begin
      if (seen_inline[code] == 0 || (code != 4 && code != 8 && seen_m2m[code] == 0)) begin
        errors++;
        $error("config_check: no set with expected code %0d", code);
      end
    end
    $display("config_check: %0d checks, %0d mismatches", checks, errors);
    if (errors != 0) $fatal(1, "config_check: FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
