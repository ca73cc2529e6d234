// Single-port RAM
module amv_ram_1rw #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 16,
    parameter integer ADDR_W = 4
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output wire [ WIDTH-1:0] rd_data
);

  // Single-port macros: 0 fakeram7_64x28, 1 fakeram7_128x64, 2 fakeram7_256x32,
  // 3 fakeram7_256x256, 4 fakeram7_2048x39
  localparam integer MACRO_KINDS = 5;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 64;
        1: macro_depth = 128;
        2: macro_depth = 256;
        3: macro_depth = 256;
        default: macro_depth = 2048;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 28;
        1: macro_width = 64;
        2: macro_width = 32;
        3: macro_width = 256;
        default: macro_width = 39;
      endcase
    end
  endfunction

  // Liberty area in units of 0.01 um2
  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        0: macro_area = 7525;
        1: macro_area = 34399;
        2: macro_area = 34399;
        3: macro_area = 275188;
        default: macro_area = 335386;
      endcase
    end
  endfunction

  function integer tiling_area;
    input integer kind;
    input integer width;
    input integer depth;
    begin
      tiling_area = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
          ((width + macro_width(kind) - 1) / macro_width(kind)) * macro_area(kind);
    end
  endfunction

  // Pick the smallest tiling, the later macro on a tie
  function integer best_kind;
    input integer width;
    input integer depth;
    integer kind;
    begin
      best_kind = 0;
      for (kind = 1; kind < MACRO_KINDS; kind = kind + 1) begin
        if (tiling_area(kind, width, depth) <= tiling_area(best_kind, width, depth)) begin
          best_kind = kind;
        end
      end
    end
  endfunction

  function integer bits_for;
    input integer count;
    begin
      bits_for = 1;
      while ((1 << bits_for) < count) begin
        bits_for = bits_for + 1;
      end
    end
  endfunction

`ifdef SYNTHESIS
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer USE_MACROS = (WIDTH * DEPTH > FLOP_BITS_MAX) ? 1 : 0;
`else
  localparam integer USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS != 0) begin : g_macro
      localparam integer KIND = best_kind(WIDTH, DEPTH);
      localparam integer MACRO_DEPTH = macro_depth(KIND);
      localparam integer MACRO_WIDTH = macro_width(KIND);
      localparam integer MACRO_ADDR_W = bits_for(MACRO_DEPTH);
      localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer ROW_W = COLUMNS * MACRO_WIDTH;
      localparam integer BANK_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;

      wire    [MACRO_ADDR_W-1:0] word;
      wire    [      BANK_W-1:0] bank;
      wire    [       ROW_W-1:0] wr_row_data;
      wire    [        ROWS-1:0] select;
      wire    [  ROWS*ROW_W-1:0] bank_data;
      reg     [       WIDTH-1:0] bank_word;
      reg     [        ROWS-1:0] rd_row_q;
      reg                        rd_fresh_q;
      reg     [       WIDTH-1:0] rd_hold_q;
      integer                    read_row;

      // Split the address into bank and word
      if (ADDR_W > MACRO_ADDR_W) begin : g_banked
        assign word = addr[MACRO_ADDR_W-1:0];
        assign bank = addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_single
        assign word = addr;
        assign bank = 1'b0;
      end else begin : g_narrow
        assign word = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign bank = 1'b0;
      end

      // Pad write data to whole macros
      assign wr_row_data[WIDTH-1:0] = wr_data;
      if (ROW_W > WIDTH) begin : g_pad
        assign wr_row_data[ROW_W-1:WIDTH] = {(ROW_W - WIDTH) {1'b0}};
      end

      // Place the macro array
      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [BANK_W-1:0] ROW_BANK = row;

        assign select[row] = en & (bank == ROW_BANK);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam integer DATA_LSB = row * ROW_W + column * MACRO_WIDTH;

          if (KIND == 0) begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (select[row]),
                .we_in  (wr_en),
                .addr_in(word),
                .wd_in  (wr_row_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_data[DATA_LSB+:MACRO_WIDTH])
            );
          end else if (KIND == 1) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (select[row]),
                .we_in  (wr_en),
                .addr_in(word),
                .wd_in  (wr_row_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_data[DATA_LSB+:MACRO_WIDTH])
            );
          end else if (KIND == 2) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (select[row]),
                .we_in  (wr_en),
                .addr_in(word),
                .wd_in  (wr_row_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_data[DATA_LSB+:MACRO_WIDTH])
            );
          end else if (KIND == 3) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (select[row]),
                .we_in  (wr_en),
                .addr_in(word),
                .wd_in  (wr_row_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_data[DATA_LSB+:MACRO_WIDTH])
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (select[row]),
                .we_in  (wr_en),
                .addr_in(word),
                .wd_in  (wr_row_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_data[DATA_LSB+:MACRO_WIDTH])
            );
          end
        end
      end

      // Register the row read as a one-hot select
      always @(posedge clk) begin
        rd_fresh_q <= en & ~wr_en;
        rd_row_q   <= select & {ROWS{~wr_en}};
      end

      // Hold read data in flops through writes and idle cycles, because the
      // macro output changes on a write and is not defined after an idle cycle
      always @(posedge clk) begin
        if (rd_fresh_q) begin
          rd_hold_q <= bank_word;
        end
      end

      // Merge the row read last cycle with the held word as an AND-OR tree
      always @(*) begin
        bank_word = rd_hold_q & {WIDTH{~rd_fresh_q}};
        for (read_row = 0; read_row < ROWS; read_row = read_row + 1) begin
          bank_word = bank_word | (bank_data[read_row*ROW_W+:WIDTH] & {WIDTH{rd_row_q[read_row]}});
        end
      end

      assign rd_data = bank_word;
    end else begin : g_flop
      reg  [WIDTH-1:0] mem         [0:DEPTH-1];
      reg  [WIDTH-1:0] rd_data_q;
      wire             addr_inside;

      // Ignore addresses past the last word, which a depth other than 2^n leaves
      if (DEPTH < (1 << ADDR_W)) begin : g_partial
        assign addr_inside = (addr < DEPTH[ADDR_W-1:0]);
      end else begin : g_whole
        assign addr_inside = 1'b1;
      end

      // Read data holds through a write
      always @(posedge clk) begin
        if (en) begin
          if (wr_en) begin
            if (addr_inside) begin
              mem[addr] <= wr_data;
            end
          end else begin
            rd_data_q <= addr_inside ? mem[addr] : {WIDTH{1'b0}};
          end
        end
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

endmodule
