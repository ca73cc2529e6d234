// Register map
// Included inside module bodies. Offsets are byte addresses on the APB port.

// Every module uses only part of this file, so unused localparams are waived here
// verilator lint_off UNUSEDPARAM

localparam integer AMV_APB_ADDR_W = 16;
localparam integer AMV_APB_DATA_W = 32;
localparam integer AMV_APB_STRB_W = 4;
localparam integer AMV_APB_PROT_W = 3;

// Identification
localparam [15:0] AMV_REG_ID = 16'h0000;
localparam [15:0] AMV_REG_BUILD = 16'h0004;
localparam [31:0] AMV_ID_VALUE = 32'h414D_5601;
localparam integer AMV_BUILD_INLINE_BIT = 0;

// Control and status, not shadowed
localparam [15:0] AMV_REG_CTRL = 16'h0008;
localparam integer AMV_CTRL_ENABLE_BIT = 0;
localparam integer AMV_CTRL_STOP_BIT = 1;
localparam [15:0] AMV_REG_COMMIT = 16'h000C;
localparam integer AMV_COMMIT_PENDING_BIT = 0;
localparam [15:0] AMV_REG_STATUS = 16'h0010;
localparam integer AMV_STATUS_IDLE_BIT = 0;
localparam integer AMV_STATUS_BUSY_BIT = 1;
localparam integer AMV_STATUS_DESC_FULL_BIT = 2;
localparam integer AMV_STATUS_WARP_VALID_BIT = 3;
localparam [15:0] AMV_REG_IRQ_STATUS = 16'h0014;
localparam [15:0] AMV_REG_IRQ_ENABLE = 16'h0018;
localparam integer AMV_IRQ_W = 11;
localparam integer AMV_IRQ_FRAME_DONE_BIT = 0;
localparam integer AMV_IRQ_SOLVE_FAIL_BIT = 1;
localparam integer AMV_IRQ_DEADLINE_BIT = 2;
localparam integer AMV_IRQ_TRUNCATED_BIT = 3;
localparam integer AMV_IRQ_CONFIG_ERROR_BIT = 4;
localparam integer AMV_IRQ_AXI_ERROR_BIT = 5;
localparam integer AMV_IRQ_LATE_BIT = 6;
localparam integer AMV_IRQ_UNDERRUN_BIT = 7;
localparam integer AMV_IRQ_SCENE_CUT_BIT = 8;
localparam integer AMV_IRQ_STOPPED_BIT = 9;
localparam integer AMV_IRQ_AXI_ILLEGAL_BIT = 10;
localparam [15:0] AMV_REG_ERROR_INFO = 16'h001C;
localparam integer AMV_ERROR_INFO_W = 24;
localparam integer AMV_ERROR_INFO_ILLEGAL_CLIENT_LSB = 16;
localparam integer AMV_ERROR_INFO_ILLEGAL_CLIENT_W = 4;
localparam integer AMV_ERROR_INFO_ILLEGAL_WRITE_BIT = 20;
localparam integer AMV_ERROR_INFO_ILLEGAL_ALIGN_BIT = 21;
localparam integer AMV_ERROR_INFO_ILLEGAL_LEN_BIT = 22;
localparam integer AMV_ERROR_INFO_ILLEGAL_PAGE_BIT = 23;
localparam integer AMV_ILLEGAL_INFO_W = 8;
localparam [15:0] AMV_REG_SCRATCH_LO = 16'h0020;
localparam [15:0] AMV_REG_SCRATCH_HI = 16'h0024;
localparam [15:0] AMV_REG_WDOG_BUDGET = 16'h0028;
localparam integer AMV_WDOG_BUDGET_W = 32;

// Frame descriptor staging and queue (memory-to-memory build)
localparam [15:0] AMV_REG_DESC_IN_LO = 16'h0040;
localparam [15:0] AMV_REG_DESC_IN_HI = 16'h0044;
localparam [15:0] AMV_REG_DESC_IN_STRIDE = 16'h0048;
localparam [15:0] AMV_REG_DESC_OUT_LO = 16'h004C;
localparam [15:0] AMV_REG_DESC_OUT_HI = 16'h0050;
localparam [15:0] AMV_REG_DESC_OUT_STRIDE = 16'h0054;
localparam [15:0] AMV_REG_DESC_PUSH = 16'h0058;
localparam integer AMV_DESC_FLUSH_BIT = 0;
localparam [15:0] AMV_REG_DESC_STATUS = 16'h005C;
localparam integer AMV_DESC_DEPTH = 4;

// Shadow registers, copied into the frame context at slot start
localparam [15:0] AMV_REG_SHADOW_FIRST = 16'h0100;
localparam [15:0] AMV_REG_IN_SIZE = 16'h0100;
localparam [15:0] AMV_REG_IN_FORMAT = 16'h0104;
localparam integer AMV_FMT_TOP_BOTTOM_BIT = 0;
localparam integer AMV_FMT_HALF_RES_BIT = 1;
localparam integer AMV_FMT_SMALL_ANA_BIT = 2;
localparam [15:0] AMV_REG_ANA_STEP = 16'h0108;
localparam [15:0] AMV_REG_GRID_SIZE = 16'h010C;
localparam [15:0] AMV_REG_GRID_STEP = 16'h0110;
localparam [15:0] AMV_REG_GRID_RECIP = 16'h0114;
localparam [15:0] AMV_REG_FEAT_CFG = 16'h0118;
localparam [15:0] AMV_REG_MATCH_CFG = 16'h011C;
localparam [15:0] AMV_REG_MATCH_RANGE = 16'h0120;
localparam [15:0] AMV_REG_LAMBDA_T = 16'h0124;
localparam [15:0] AMV_REG_LAMBDA_PT = 16'h0128;
localparam [15:0] AMV_REG_LAMBDA_SAL = 16'h012C;
localparam [15:0] AMV_REG_LAMBDA_EDGE = 16'h0130;
localparam [15:0] AMV_REG_ANCHOR = 16'h0134;
localparam [15:0] AMV_REG_SCENE_CUT = 16'h0138;
localparam [15:0] AMV_REG_VIEW_CFG = 16'h013C;
localparam [15:0] AMV_REG_VIEW_K0 = 16'h0140;
localparam [15:0] AMV_REG_PANEL_SIZE = 16'h0164;
localparam [15:0] AMV_REG_PANEL_STEP = 16'h0168;
localparam [15:0] AMV_REG_LATTICE = 16'h016C;
localparam [15:0] AMV_REG_SIGMA2_DISP = 16'h0170;
localparam [15:0] AMV_REG_OUT_DELAY = 16'h0174;
localparam [15:0] AMV_REG_ZERO_CODE = 16'h0178;
localparam [15:0] AMV_REG_SHADOW_LAST = 16'h0178;
localparam integer AMV_SHADOW_WORDS = 31;

// Counters, read-only
localparam integer AMV_CNT_W = 32;
localparam [15:0] AMV_REG_CNT_FRAMES_IN = 16'h0200;
localparam [15:0] AMV_REG_CNT_FRAMES_OUT = 16'h0204;
localparam [15:0] AMV_REG_CNT_TRUNCATED = 16'h0208;
localparam [15:0] AMV_REG_CNT_DEADLINE = 16'h020C;
localparam [15:0] AMV_REG_CNT_SOLVE_FAIL = 16'h0210;
localparam [15:0] AMV_REG_CNT_SCENE_CUT = 16'h0214;
localparam [15:0] AMV_REG_CNT_MATCHES = 16'h0218;
localparam [15:0] AMV_REG_CNT_SOLVE_CYCLES = 16'h021C;
localparam [15:0] AMV_REG_CNT_OUT_DISCARD = 16'h0220;
localparam [15:0] AMV_REG_CNT_UNDERRUN = 16'h0224;
localparam [15:0] AMV_REG_CNT_OUT_WAIT = 16'h0228;
localparam [15:0] AMV_REG_SUM_EMITTED_LO = 16'h0240;
localparam [15:0] AMV_REG_SUM_EMITTED_HI = 16'h0244;
localparam [15:0] AMV_REG_SUM_RETIRED_LO = 16'h0248;
localparam [15:0] AMV_REG_SUM_RETIRED_HI = 16'h024C;
localparam [15:0] AMV_REG_SUM_LATE_LO = 16'h0250;
localparam [15:0] AMV_REG_SUM_LATE_HI = 16'h0254;
localparam [15:0] AMV_REG_SUM_EARLY_LO = 16'h0258;
localparam [15:0] AMV_REG_SUM_EARLY_HI = 16'h025C;
localparam [15:0] AMV_REG_SUM_DISCARD_LO = 16'h0260;
localparam [15:0] AMV_REG_SUM_DISCARD_HI = 16'h0264;
localparam [15:0] AMV_REG_CNT_LATE = 16'h0268;
localparam [15:0] AMV_REG_CNT_EARLY = 16'h026C;

// Microcode program window: two words an instruction, low word first
localparam [15:0] AMV_PROG_BASE = 16'h1000;
localparam [15:0] AMV_PROG_LAST = 16'h17FC;

// Shadow fields read by the control unit
localparam integer AMV_IN_SIZE_W_LSB = 0;
localparam integer AMV_IN_SIZE_W_W = 11;
localparam integer AMV_IN_SIZE_H_LSB = 16;
localparam integer AMV_IN_SIZE_H_W = 11;
localparam integer AMV_GRID_SIZE_COLS_LSB = 0;
localparam integer AMV_GRID_SIZE_COLS_W = 8;
localparam integer AMV_GRID_SIZE_ROWS_LSB = 16;
localparam integer AMV_GRID_SIZE_ROWS_W = 7;
localparam integer AMV_VIEW_CFG_COUNT_LSB = 0;
localparam integer AMV_VIEW_CFG_COUNT_W = 4;
localparam integer AMV_PANEL_SIZE_W_LSB = 0;
localparam integer AMV_PANEL_SIZE_W_W = 12;
localparam integer AMV_PANEL_SIZE_H_LSB = 16;
localparam integer AMV_PANEL_SIZE_H_W = 12;
localparam integer AMV_PANEL_STEP_X_LSB = 0;
localparam integer AMV_PANEL_STEP_X_W = 16;
localparam integer AMV_PANEL_STEP_Y_LSB = 16;
localparam integer AMV_PANEL_STEP_Y_W = 16;
localparam integer AMV_LATTICE_A_LSB = 0;
localparam integer AMV_LATTICE_B_LSB = 4;
localparam integer AMV_LATTICE_N_LSB = 12;
localparam integer AMV_LATTICE_FIELD_W = 4;
localparam integer AMV_OUT_DELAY_LINES_LSB = 0;
localparam integer AMV_OUT_DELAY_MARGIN_LSB = 16;
localparam integer AMV_OUT_DELAY_FIELD_W = 6;
localparam integer AMV_SIGMA2_DISP_W = 16;

// Shadow field widths read by the analysis stage
localparam integer AMV_ANA_STEP_FIELD_W = 16;
localparam integer AMV_MATCH_CFG_THRESHOLD_W = 9;
localparam integer AMV_MATCH_CFG_TOLERANCE_W = 5;
localparam integer AMV_MATCH_CFG_CONF_SHIFT_W = 4;
localparam integer AMV_MATCH_RANGE_FIELD_W = 10;

// Configuration error codes, reported in ERROR_INFO[15:8]
localparam integer AMV_CFG_CODE_W = 8;
localparam [7:0] AMV_CFG_OK = 8'd0;
localparam [7:0] AMV_CFG_VIEW_SIZE = 8'd1;
localparam [7:0] AMV_CFG_GRID_SIZE = 8'd2;
localparam [7:0] AMV_CFG_LATTICE = 8'd3;
localparam [7:0] AMV_CFG_PACKING = 8'd4;
localparam [7:0] AMV_CFG_DELAY = 8'd5;
localparam [7:0] AMV_CFG_PANEL_SIZE = 8'd6;
localparam [7:0] AMV_CFG_VIEW_COUNT = 8'd7;
localparam [7:0] AMV_CFG_ANTIALIAS = 8'd8;
localparam [7:0] AMV_CFG_PANEL_STEP = 8'd9;

// Register set as handed to the stages: shadow word i at bits 32 i + 31 .. 32 i
localparam integer AMV_SET_W = 992;

// Descriptor record, as queued by DESC_PUSH
localparam integer AMV_DESC_REC_W = 145;
localparam integer AMV_DESC_IN_ADDR_LSB = 0;
localparam integer AMV_DESC_IN_STRIDE_LSB = 40;
localparam integer AMV_DESC_OUT_ADDR_LSB = 72;
localparam integer AMV_DESC_OUT_STRIDE_LSB = 112;
localparam integer AMV_DESC_STRIDE_W = 32;
localparam integer AMV_DESC_REC_FLUSH_BIT = 144;

// Frame record handed to each stage with its start: descriptor, frame number and flags
localparam integer AMV_FRAME_W = 158;
localparam integer AMV_FRAME_DESC_LSB = 0;
localparam integer AMV_FRAME_NUMBER_LSB = 145;
localparam integer AMV_FRAME_NUMBER_W = 8;
localparam integer AMV_FRAME_TRUNCATED_BIT = 153;
localparam integer AMV_FRAME_SCENE_CUT_BIT = 154;
localparam integer AMV_FRAME_SOLVE_FAILED_BIT = 155;
localparam integer AMV_FRAME_SOLVE_ABORTED_BIT = 156;
localparam integer AMV_FRAME_BIN_SET_BIT = 157;

// Warp-slot number
localparam integer AMV_WARP_SLOT_W = 2;

// Shadow word numbers within the register set
localparam integer AMV_WORD_IN_SIZE = 0;
localparam integer AMV_WORD_IN_FORMAT = 1;
localparam integer AMV_WORD_GRID_SIZE = 3;
localparam integer AMV_WORD_VIEW_CFG = 15;
localparam integer AMV_WORD_PANEL_SIZE = 25;
localparam integer AMV_WORD_PANEL_STEP = 26;
localparam integer AMV_WORD_LATTICE = 27;
localparam integer AMV_WORD_SIGMA2_DISP = 28;
localparam integer AMV_WORD_OUT_DELAY = 29;

// verilator lint_on UNUSEDPARAM
