// Solver number format
// Included inside module bodies.

// Every module uses only part of this file, so unused localparams are waived here
// verilator lint_off UNUSEDPARAM

// Word fields
localparam integer AMV_FP_W = 32;
localparam integer AMV_FP_SIGN_BIT = 31;
localparam integer AMV_FP_ZERO_BIT = 30;
localparam integer AMV_FP_EXP_MSB = 29;
localparam integer AMV_FP_EXP_LSB = 24;
localparam integer AMV_FP_EXP_W = 6;
localparam integer AMV_FP_MAN_W = 24;
localparam integer AMV_FP_EXP_BIAS = 24;
localparam integer AMV_FP_EXP_MAX = 63;

// Constants
localparam [31:0] AMV_FP_ZERO = 32'h4000_0000;
localparam [31:0] AMV_FP_ONE = 32'h1880_0000;
localparam [31:0] AMV_FP_MAX = 32'h3FFF_FFFF;

// Accumulator: two's complement, LSB weight 2^-48
localparam integer AMV_ACC_W = 96;
localparam integer AMV_ACC_FRAC = 48;
localparam integer AMV_ACC_OVF_W = 7;

// Warp words: two's complement displacement in input pixels
localparam integer AMV_WARP_W = 32;
localparam integer AMV_WARP_FRAC = 12;

// verilator lint_on UNUSEDPARAM
