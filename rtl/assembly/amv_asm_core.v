// Constraint assembly core
module amv_asm_core (
    clk,
    rst_n,
    asm_start,
    asm_grid_rows,
    asm_busy,
    asm_done,
    asm_overflow,
    prog_wr_en,
    prog_wr_addr,
    prog_wr_data,
    cfg_valid,
    cfg_ready,
    cfg_data,
    data_valid,
    data_ready,
    data_data,
    col_valid,
    col_ready,
    col_data
);

  `include "amv_sizes.vh"
  `include "amv_fp.vh"
  `include "amv_if.vh"

  input wire clk;
  input wire rst_n;
  input wire asm_start;
  input wire [AMV_GRID_Y_W-1:0] asm_grid_rows;
  output reg asm_busy;
  output reg asm_done;
  output wire asm_overflow;
  input wire prog_wr_en;
  input wire [AMV_PROG_ADDR_W-1:0] prog_wr_addr;
  input wire [AMV_INSTR_W-1:0] prog_wr_data;
  input wire cfg_valid;
  output wire cfg_ready;
  input wire [AMV_FP_W-1:0] cfg_data;
  input wire data_valid;
  output wire data_ready;
  input wire [AMV_ASM_WORD_W-1:0] data_data;
  output wire col_valid;
  input wire col_ready;
  output wire [AMV_ASM_COL_W-1:0] col_data;

  localparam integer REGS = 64;
  localparam integer REG_W = 6;
  localparam integer TAG_W = 3;
  localparam integer DATA_W = AMV_FP_W + TAG_W;
  localparam integer SLOT_W = 7;
  localparam integer FIELD_W = 3;
  localparam integer MAT_ADDR_W = SLOT_W + FIELD_W;
  localparam integer MAT_DEPTH = 1 << MAT_ADDR_W;
  localparam integer DATA_FIFO_DEPTH = 32;
  localparam integer DATA_FIFO_ADDR_W = 5;
  localparam integer CFG_FIFO_DEPTH = 16;
  localparam integer CFG_FIFO_ADDR_W = 4;
  localparam integer COL_FIFO_DEPTH = 4;
  localparam integer COL_FIFO_ADDR_W = 2;

  // Control operations, zero for none
  localparam [2:0] CTL_JMP = 3'd1;
  localparam [2:0] CTL_BEQ = 3'd2;
  localparam [2:0] CTL_BLT = 3'd3;
  localparam [2:0] CTL_BTAG = 3'd4;
  localparam [2:0] CTL_HALT = 3'd5;

  // Arithmetic operations
  localparam [1:0] AOP_NOP = 2'd0;
  localparam [1:0] AOP_MACP = 2'd2;
  localparam [1:0] AOP_MUL = 2'd3;

  // Memory operations
  localparam [2:0] MOP_LDIN = 3'd1;
  localparam [2:0] MOP_LDCF = 3'd2;
  localparam [2:0] MOP_LDMAT = 3'd3;
  localparam [2:0] MOP_LDACC = 3'd4;
  localparam [2:0] MOP_STMAT = 3'd5;
  localparam [2:0] MOP_OUT = 3'd6;

  // Vertex offsets and record fields
  localparam [2:0] OFF_ONE = 3'd1;
  localparam [2:0] OFF_HM1 = 3'd2;
  localparam [2:0] OFF_H = 3'd3;
  localparam [2:0] OFF_H1 = 3'd4;
  localparam [2:0] FLD_RHS = 3'd5;
  localparam integer RECORD_WORDS = 5;

  // Run states
  localparam [1:0] RUN_IDLE = 2'd0;
  localparam [1:0] RUN_FETCH = 2'd1;
  localparam [1:0] RUN_DRAIN = 2'd2;

  reg     [                1:0] run_state;
  reg                           fetching;
  reg     [AMV_PROG_ADDR_W-1:0] read_addr;
  reg                           x_valid;
  wire                          take_read;
  wire    [    AMV_INSTR_W-1:0] instr;

  wire    [                2:0] ctl;
  wire                          adv;
  wire    [                2:0] tag_value;
  wire    [AMV_PROG_ADDR_W-1:0] target;
  wire    [                1:0] aop;
  wire                          negate;
  wire    [                3:0] acc_index;
  wire    [          REG_W-1:0] dst;
  wire    [          REG_W-1:0] reg_a;
  wire    [          REG_W-1:0] reg_b;
  wire    [                2:0] mop;
  wire    [          REG_W-1:0] mem_reg;
  wire    [                2:0] offset_select;
  wire    [        FIELD_W-1:0] field;

  reg     [       AMV_FP_W-1:0] regfile           [        0:REGS-1];
  reg     [           REGS-1:0] pending;
  wire    [       AMV_FP_W-1:0] value_a;
  wire    [       AMV_FP_W-1:0] value_b;
  wire    [       AMV_FP_W-1:0] value_mem;

  wire                          reads_a;
  wire                          reads_b;
  wire                          reads_mem;
  wire                          writes_dst;
  wire                          loads_reg;
  wire                          stall_reg;
  wire                          stall_fifo;
  wire                          stall_out;
  wire                          issue;
  wire                          branch_taken;
  wire                          condition;
  wire                          equal;
  wire                          less;
  wire    [          TAG_W-1:0] tag_now;
  reg     [          TAG_W-1:0] tag_last;

  reg     [         SLOT_W-1:0] vertex_base;
  reg     [         SLOT_W-1:0] slot_one;
  reg     [         SLOT_W-1:0] slot_hm1;
  reg     [         SLOT_W-1:0] slot_h;
  reg     [         SLOT_W-1:0] slot_h1;
  reg     [         SLOT_W-1:0] slot;
  wire    [     MAT_ADDR_W-1:0] mat_addr;
  wire    [       AMV_FP_W-1:0] mat_rd_data;
  wire                          store_issue;
  reg                           store_valid;
  reg     [     MAT_ADDR_W-1:0] store_addr;
  reg     [       AMV_FP_W-1:0] store_data;
  reg                           store_forward_s1;
  wire    [       AMV_FP_W-1:0] mat_word_s1;

  reg                           load_valid_s1;
  reg                           load_from_mat_s1;
  reg                           load_to_acc_s1;
  reg     [          REG_W-1:0] load_reg_s1;
  reg     [       AMV_FP_W-1:0] load_fifo_word_s1;
  wire    [       AMV_FP_W-1:0] load_word_s1;

  wire                          mul_wb_valid;
  wire    [          REG_W-1:0] mul_wb_reg;
  wire    [       AMV_FP_W-1:0] mul_wb_data;
  wire                          pack_wb_valid;
  wire    [          REG_W-1:0] pack_wb_reg;
  wire    [       AMV_FP_W-1:0] pack_wb_data;
  wire                          mac_busy;

  reg     [       AMV_FP_W-1:0] record            [0:RECORD_WORDS-1];
  wire                          col_push;
  wire                          col_push_ready;
  wire    [  COL_FIFO_ADDR_W:0] col_level;

  wire                          cfg_out_valid;
  wire                          cfg_pop;
  wire    [       AMV_FP_W-1:0] cfg_out_data;
  wire                          data_out_valid;
  wire                          data_pop;
  wire    [         DATA_W-1:0] data_out_data;

  wire                          drained;

  integer                       index;

  // Program RAM. The macros read read_addr in every cycle, and rd_en only
  // decides whether the word is taken, because rd_en follows the issue
  // decision and settles too late for a macro pin.
  amv_ram_1r1w #(
      .WIDTH           (AMV_INSTR_W),
      .DEPTH           (AMV_PROG_DEPTH),
      .ADDR_W          (AMV_PROG_ADDR_W),
      .READ_EVERY_CYCLE(1)
  ) u_program (
      .clk    (clk),
      .wr_en  (prog_wr_en),
      .wr_addr(prog_wr_addr),
      .wr_data(prog_wr_data),
      .rd_en  (take_read),
      .rd_addr(read_addr),
      .rd_data(instr)
  );

  // Decode
  assign ctl = instr[63:61];
  assign adv = instr[60];
  assign tag_value = instr[59:57];
  assign target = instr[56:49];
  assign aop = instr[48:47];
  assign negate = instr[46];
  assign acc_index = instr[45:42];
  assign dst = instr[41:36];
  assign reg_a = instr[35:30];
  assign reg_b = instr[29:24];
  assign mop = instr[23:21];
  assign mem_reg = instr[20:15];
  assign offset_select = instr[14:12];
  assign field = instr[11:9];

  assign reads_a = (aop != AOP_NOP) || (ctl == CTL_BEQ) || (ctl == CTL_BLT);
  assign reads_b = reads_a;
  assign reads_mem = (mop == MOP_STMAT) || (mop == MOP_OUT);
  assign writes_dst = (aop == AOP_MACP) || (aop == AOP_MUL);
  assign loads_reg = (mop == MOP_LDIN) || (mop == MOP_LDCF) || (mop == MOP_LDMAT);

  // Interlock on pending registers, empty FIFOs and a full record queue
  assign stall_reg = (reads_a && pending[reg_a]) || (reads_b && pending[reg_b])
                   || (reads_mem && pending[mem_reg]) || (writes_dst && pending[dst])
                   || (loads_reg && pending[mem_reg]);
  assign stall_fifo = ((mop == MOP_LDIN) && !data_out_valid) || ((mop == MOP_LDCF) && !cfg_out_valid);
  assign stall_out = (mop == MOP_OUT) && (field == FLD_RHS)
                   && (col_level == COL_FIFO_DEPTH[COL_FIFO_ADDR_W:0]);
  assign issue = x_valid && !stall_reg && !stall_fifo && !stall_out;

  // Register file reads
  assign value_a = regfile[reg_a];
  assign value_b = regfile[reg_b];
  assign value_mem = regfile[mem_reg];

  // Compare by value; zero equals zero whatever its sign bit
  amv_asm_compare u_compare (
      .a    (value_a),
      .b    (value_b),
      .equal(equal),
      .less (less)
  );

  assign tag_now = (mop == MOP_LDIN) ? data_out_data[DATA_W-1:AMV_FP_W] : tag_last;

  assign condition = (ctl == CTL_JMP)
                  || ((ctl == CTL_BEQ) && equal)
                  || ((ctl == CTL_BLT) && less)
                  || ((ctl == CTL_BTAG) && (tag_now == tag_value));
  assign branch_taken = issue && condition;

  // Fetch one instruction ahead of decode. A stalled instruction stays at
  // the RAM output, which holds its last word while rd_en is low, and a taken
  // branch squashes the instruction read behind it.
  assign take_read = fetching && (!x_valid || issue);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_state <= RUN_IDLE;
      fetching  <= 1'b0;
      read_addr <= {AMV_PROG_ADDR_W{1'b0}};
      x_valid   <= 1'b0;
      asm_busy  <= 1'b0;
      asm_done  <= 1'b0;
    end else begin
      asm_done <= 1'b0;
      case (run_state)
        RUN_IDLE: begin
          if (asm_start) begin
            run_state <= RUN_FETCH;
            fetching  <= 1'b1;
            read_addr <= {AMV_PROG_ADDR_W{1'b0}};
            asm_busy  <= 1'b1;
          end
        end
        RUN_FETCH: begin
          x_valid <= !branch_taken;
          if (branch_taken) begin
            read_addr <= target;
          end else if (take_read) begin
            read_addr <= read_addr + 1'b1;
          end
          if (issue && (ctl == CTL_HALT)) begin
            run_state <= RUN_DRAIN;
            fetching  <= 1'b0;
            x_valid   <= 1'b0;
          end
        end
        RUN_DRAIN: begin
          if (drained) begin
            run_state <= RUN_IDLE;
            asm_busy  <= 1'b0;
            asm_done  <= 1'b1;
          end
        end
        default: begin
          run_state <= RUN_IDLE;
          fetching  <= 1'b0;
        end
      endcase
    end
  end

  // Scoreboard: set at issue, cleared at write-back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= {REGS{1'b0}};
    end else begin
      for (index = 0; index < REGS; index = index + 1) begin
        if ((load_valid_s1 && !load_to_acc_s1 && (load_reg_s1 == index[REG_W-1:0]))
            || (mul_wb_valid && (mul_wb_reg == index[REG_W-1:0]))
            || (pack_wb_valid && (pack_wb_reg == index[REG_W-1:0]))) begin
          pending[index] <= 1'b0;
        end
        if (issue && ((writes_dst && (dst == index[REG_W-1:0]))
                      || (loads_reg && (mem_reg == index[REG_W-1:0])))) begin
          pending[index] <= 1'b1;
        end
      end
    end
  end

  // Register file writes
  always @(posedge clk) begin
    for (index = 0; index < REGS; index = index + 1) begin
      if (load_valid_s1 && !load_to_acc_s1 && (load_reg_s1 == index[REG_W-1:0])) begin
        regfile[index] <= load_word_s1;
      end
      if (mul_wb_valid && (mul_wb_reg == index[REG_W-1:0])) begin
        regfile[index] <= mul_wb_data;
      end
      if (pack_wb_valid && (pack_wb_reg == index[REG_W-1:0])) begin
        regfile[index] <= pack_wb_data;
      end
    end
  end

  // Tag of the last data word and the vertex base. Each neighbour slot is
  // kept summed with the base, so that no adder sits in front of the matrix
  // RAM pins behind the instruction decode.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_last <= {TAG_W{1'b0}};
      vertex_base <= {SLOT_W{1'b0}};
      slot_one <= {SLOT_W{1'b0}};
      slot_hm1 <= {SLOT_W{1'b0}};
      slot_h <= {SLOT_W{1'b0}};
      slot_h1 <= {SLOT_W{1'b0}};
    end else if ((run_state == RUN_IDLE) && asm_start) begin
      tag_last <= {TAG_W{1'b0}};
      vertex_base <= {SLOT_W{1'b0}};
      slot_one <= {{(SLOT_W - 1) {1'b0}}, 1'b1};
      slot_hm1 <= asm_grid_rows - 1'b1;
      slot_h <= asm_grid_rows;
      slot_h1 <= asm_grid_rows + 1'b1;
    end else if (issue) begin
      if (mop == MOP_LDIN) begin
        tag_last <= tag_now;
      end
      if (adv) begin
        vertex_base <= vertex_base + 1'b1;
        slot_one <= slot_one + 1'b1;
        slot_hm1 <= slot_hm1 + 1'b1;
        slot_h <= slot_h + 1'b1;
        slot_h1 <= slot_h1 + 1'b1;
      end
    end
  end

  // Matrix memory
  always @(*) begin
    case (offset_select)
      OFF_ONE: slot = slot_one;
      OFF_HM1: slot = slot_hm1;
      OFF_H:   slot = slot_h;
      OFF_H1:  slot = slot_h1;
      default: slot = vertex_base;
    endcase
  end

  assign mat_addr = {slot, field};

  // Write a store one cycle after its issue, from registers, because the
  // issue decision settles too late for the macro pins. A load in the next
  // cycle at the same address takes the stored word instead of the RAM's.
  assign store_issue = issue && (mop == MOP_STMAT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_valid <= 1'b0;
    end else begin
      store_valid <= store_issue;
    end
  end

  always @(posedge clk) begin
    if (store_issue) begin
      store_addr <= mat_addr;
      store_data <= value_mem;
    end
    store_forward_s1 <= store_valid && (store_addr == mat_addr);
  end

  // The macros read in every cycle, so that the issue decision reaches only
  // the wrapper's own flops
  amv_ram_1r1w #(
      .WIDTH           (AMV_FP_W),
      .DEPTH           (MAT_DEPTH),
      .ADDR_W          (MAT_ADDR_W),
      .READ_EVERY_CYCLE(1)
  ) u_matrix (
      .clk    (clk),
      .wr_en  (store_valid),
      .wr_addr(store_addr),
      .wr_data(store_data),
      .rd_en  (issue && ((mop == MOP_LDMAT) || (mop == MOP_LDACC))),
      .rd_addr(mat_addr),
      .rd_data(mat_rd_data)
  );

  assign mat_word_s1 = store_forward_s1 ? store_data : mat_rd_data;

  // Loads write back one cycle after issue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_s1 <= 1'b0;
    end else begin
      load_valid_s1 <= issue && (loads_reg || (mop == MOP_LDACC));
    end
  end

  always @(posedge clk) begin
    load_from_mat_s1 <= (mop == MOP_LDMAT) || (mop == MOP_LDACC);
    load_to_acc_s1 <= mop == MOP_LDACC;
    load_reg_s1 <= mem_reg;
    load_fifo_word_s1 <= (mop == MOP_LDIN) ? data_out_data[AMV_FP_W-1:0] : cfg_out_data;
  end

  assign load_word_s1 = load_from_mat_s1 ? mat_word_s1 : load_fifo_word_s1;

  amv_asm_mac u_mac (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        ((run_state == RUN_IDLE) && asm_start),
      .op_valid     (issue && (aop != AOP_NOP)),
      .op_code      (aop),
      .op_negate    (negate),
      .op_acc       (acc_index),
      .op_dst       (dst),
      .op_a         (value_a),
      .op_b         (value_b),
      .load_valid_s1(load_valid_s1 && load_to_acc_s1),
      .load_acc_s1  (load_reg_s1[3:0]),
      .load_word_s1 (mat_word_s1),
      .mul_wb_valid (mul_wb_valid),
      .mul_wb_reg   (mul_wb_reg),
      .mul_wb_data  (mul_wb_data),
      .pack_wb_valid(pack_wb_valid),
      .pack_wb_reg  (pack_wb_reg),
      .pack_wb_data (pack_wb_data),
      .overflow     (asm_overflow),
      .busy         (mac_busy)
  );

  // Input FIFOs
  assign cfg_pop  = issue && (mop == MOP_LDCF);
  assign data_pop = issue && (mop == MOP_LDIN);

  // The pops follow the issue decision, which settles late
  amv_sync_fifo #(
      .WIDTH   (AMV_FP_W),
      .DEPTH   (CFG_FIFO_DEPTH),
      .ADDR_W  (CFG_FIFO_ADDR_W),
      .LATE_POP(1)
  ) u_cfg_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cfg_valid),
      .in_ready (cfg_ready),
      .in_data  (cfg_data),
      .out_valid(cfg_out_valid),
      .out_ready(cfg_pop),
      .out_data (cfg_out_data),
      .level    ()
  );

  amv_sync_fifo #(
      .WIDTH   (DATA_W),
      .DEPTH   (DATA_FIFO_DEPTH),
      .ADDR_W  (DATA_FIFO_ADDR_W),
      .LATE_POP(1)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_valid),
      .in_ready (data_ready),
      .in_data  (data_data),
      .out_valid(data_out_valid),
      .out_ready(data_pop),
      .out_data (data_out_data),
      .level    ()
  );

  // Output record
  always @(posedge clk) begin
    if (issue && (mop == MOP_OUT) && (field < FLD_RHS)) begin
      record[field] <= value_mem;
    end
  end

  assign col_push = issue && (mop == MOP_OUT) && (field == FLD_RHS);

  amv_sync_fifo #(
      .WIDTH (AMV_ASM_COL_W),
      .DEPTH (COL_FIFO_DEPTH),
      .ADDR_W(COL_FIFO_ADDR_W)
  ) u_col_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (col_push),
      .in_ready (col_push_ready),
      .in_data  ({value_mem, record[4], record[3], record[2], record[1], record[0]}),
      .out_valid(col_valid),
      .out_ready(col_ready),
      .out_data (col_data),
      .level    (col_level)
  );

  assign drained = !mac_busy && !load_valid_s1 && (pending == {REGS{1'b0}})
                && (col_level == {(COL_FIFO_ADDR_W + 1) {1'b0}});

  // Instruction bits 8:0 are unused, and the record FIFO is never pushed while full
  wire unused_core;
  assign unused_core = ^{instr[8:0], col_push_ready};

endmodule
