// Two-port RAM, one read and one write
module amv_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 16,
    parameter integer ADDR_W = 4,
    // Nonzero: every macro reads rd_addr in every cycle and rd_en only decides
    // whether the word is taken, so that a late rd_en reaches one flop alone
    parameter integer READ_EVERY_CYCLE = 0
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // Register file macros: 0 fakeregfile_32x46, 1 fakeregfile_64x64
  localparam integer MACRO_KINDS = 2;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 32;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 46;
        default: macro_width = 64;
      endcase
    end
  endfunction

  // Placed footprint with a 2 um halo on every side, in units of 0.01 um2
  function integer macro_footprint;
    input integer kind;
    begin
      case (kind)
        0: macro_footprint = 20966;
        default: macro_footprint = 39552;
      endcase
    end
  endfunction

  function integer tiles;
    input integer kind;
    input integer width;
    input integer depth;
    begin
      tiles = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
          ((width + macro_width(kind) - 1) / macro_width(kind));
    end
  endfunction

  function integer tiling_footprint;
    input integer kind;
    input integer width;
    input integer depth;
    begin
      tiling_footprint = tiles(kind, width, depth) * macro_footprint(kind);
    end
  endfunction

  // Pick the tiling of least placed footprint, the deeper macro on a tie.
  // The halo makes the small macro cost more per bit than its Liberty area
  // suggests, so fakeregfile_32x46 wins only where fakeregfile_64x64 would
  // leave much of its words or bits unused.
  function integer best_kind;
    input integer width;
    input integer depth;
    integer kind;
    begin
      best_kind = 0;
      for (kind = 1; kind < MACRO_KINDS; kind = kind + 1) begin
        if (tiling_footprint(kind, width, depth) <= tiling_footprint(best_kind, width, depth)) begin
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

  localparam integer SMALLEST_KIND = best_kind(WIDTH, DEPTH);

`ifdef SYNTHESIS
  // Arrays from 1,024 bits up go to macros where the placed tiling is smaller
  // than flops. A flop bit with its share of the read mux takes about 0.53 um2.
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer MACRO_BITS_MIN = 1024;
  localparam integer FLOP_BIT_AREA = 53;
  localparam integer BITS = WIDTH * DEPTH;
  localparam integer TILING_FOOTPRINT = tiling_footprint(SMALLEST_KIND, WIDTH, DEPTH);
  localparam integer USE_MACROS = ((BITS > FLOP_BITS_MAX) ||
      ((BITS >= MACRO_BITS_MIN) && (TILING_FOOTPRINT < BITS * FLOP_BIT_AREA))) ? 1 : 0;
`else
  localparam integer USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS != 0) begin : g_macro
      localparam integer KIND = SMALLEST_KIND;
      localparam integer MACRO_DEPTH = macro_depth(KIND);
      localparam integer MACRO_WIDTH = macro_width(KIND);
      localparam integer MACRO_ADDR_W = bits_for(MACRO_DEPTH);
      localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer ROW_W = COLUMNS * MACRO_WIDTH;
      localparam integer BANK_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;

      wire    [MACRO_ADDR_W-1:0] wr_word;
      wire    [MACRO_ADDR_W-1:0] rd_word;
      wire    [      BANK_W-1:0] wr_bank;
      wire    [      BANK_W-1:0] rd_bank;
      wire    [       ROW_W-1:0] wr_row_data;
      wire    [        ROWS-1:0] wr_select;
      wire    [        ROWS-1:0] rd_select;
      wire    [        ROWS-1:0] rd_enable;
      wire    [        ROWS-1:0] rd_row_next;
      wire    [        ROWS-1:0] rd_take;
      wire    [  ROWS*ROW_W-1:0] bank_data;
      reg     [       WIDTH-1:0] bank_word;
      reg     [        ROWS-1:0] rd_row_q;
      reg                        rd_fresh_q;
      reg     [       WIDTH-1:0] rd_hold_q;
      integer                    read_row;

      // Split addresses into bank and word
      if (ADDR_W > MACRO_ADDR_W) begin : g_banked
        assign wr_word = wr_addr[MACRO_ADDR_W-1:0];
        assign rd_word = rd_addr[MACRO_ADDR_W-1:0];
        assign wr_bank = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign rd_bank = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_single
        assign wr_word = wr_addr;
        assign rd_word = rd_addr;
        assign wr_bank = 1'b0;
        assign rd_bank = 1'b0;
      end else begin : g_narrow
        assign wr_word = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_word = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_bank = 1'b0;
        assign rd_bank = 1'b0;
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

        assign wr_select[row]   = wr_en & (wr_bank == ROW_BANK);
        assign rd_select[row]   = rd_en & (rd_bank == ROW_BANK);
        assign rd_enable[row]   = (READ_EVERY_CYCLE != 0) ? 1'b1 : rd_select[row];
        assign rd_row_next[row] = (READ_EVERY_CYCLE != 0) ? (rd_bank == ROW_BANK) : rd_select[row];

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam integer DATA_LSB = row * ROW_W + column * MACRO_WIDTH;

          if (KIND == 0) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (rd_enable[row]),
                .raddr_in (rd_word),
                .rdata_out(bank_data[DATA_LSB+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (wr_select[row]),
                .waddr_in (wr_word),
                .wdata_in (wr_row_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (rd_enable[row]),
                .raddr_in (rd_word),
                .rdata_out(bank_data[DATA_LSB+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (wr_select[row]),
                .waddr_in (wr_word),
                .wdata_in (wr_row_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end

      // Register the row read as a one-hot select. When every macro reads in
      // every cycle, the select follows the address alone and rd_fresh_q
      // gates it, so that rd_en reaches no other flop.
      always @(posedge clk) begin
        rd_fresh_q <= rd_en;
        rd_row_q   <= rd_row_next;
      end

      // Hold read data in flops between reads. The macro output is not
      // defined after a cycle without a read, and the wrapper promises the
      // last word read until the next rd_en.
      always @(posedge clk) begin
        if (rd_fresh_q) begin
          rd_hold_q <= bank_word;
        end
      end

      assign rd_take = (READ_EVERY_CYCLE != 0) ? (rd_row_q & {ROWS{rd_fresh_q}}) : rd_row_q;

      // Merge the row read last cycle with the held word as an AND-OR tree
      always @(*) begin
        bank_word = rd_hold_q & {WIDTH{~rd_fresh_q}};
        for (read_row = 0; read_row < ROWS; read_row = read_row + 1) begin
          bank_word = bank_word | (bank_data[read_row*ROW_W+:WIDTH] & {WIDTH{rd_take[read_row]}});
        end
      end

      assign rd_data = bank_word;
    end else begin : g_flop
      reg  [WIDTH-1:0] mem       [0:DEPTH-1];
      reg  [WIDTH-1:0] rd_data_q;
      wire             wr_inside;
      wire             rd_inside;

      // Ignore addresses past the last word, which a depth other than 2^n leaves
      if (DEPTH < (1 << ADDR_W)) begin : g_partial
        assign wr_inside = (wr_addr < DEPTH[ADDR_W-1:0]);
        assign rd_inside = (rd_addr < DEPTH[ADDR_W-1:0]);
      end else begin : g_whole
        assign wr_inside = 1'b1;
        assign rd_inside = 1'b1;
      end

      // Write port
      always @(posedge clk) begin
        if (wr_en && wr_inside) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // Read port, old data on a same-address write
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= rd_inside ? mem[rd_addr] : {WIDTH{1'b0}};
        end
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

endmodule
