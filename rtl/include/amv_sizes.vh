// Size limits
// Included inside module bodies; no include guard, because every module needs its own copy of the localparams.

// Every module uses only part of this file, so unused localparams are waived here
// verilator lint_off UNUSEDPARAM

// Views and input frames
localparam integer AMV_VIEW_W_MAX = 1920;
localparam integer AMV_VIEW_H_MAX = 1080;
localparam integer AMV_VIEW_X_W = 11;
localparam integer AMV_VIEW_Y_W = 11;
localparam integer AMV_PIXEL_W = 30;
localparam integer AMV_CHANNEL_W = 10;

// Inline source-line buffer, the default LINE_DEPTH of amv_render_stage
localparam integer AMV_LINE_BUFFER_PIXELS = 16384;

// Analysis image
localparam integer AMV_ANA_W_MAX = 512;
localparam integer AMV_ANA_H_MAX = 288;
localparam integer AMV_ANA_X_W = 9;
localparam integer AMV_ANA_Y_W = 9;
localparam integer AMV_ANA_SIZE_W = 10;
localparam integer AMV_LUMA_W = 8;
localparam integer AMV_TILE_SIZE = 16;
localparam integer AMV_TILE_CAP_MAX = 8;
localparam integer AMV_TILE_CAP_W = 4;
localparam integer AMV_DESC_W = 256;
localparam integer AMV_STRIPES = 16;

// Warp grid
localparam integer AMV_GRID_W_MAX = 192;
localparam integer AMV_GRID_H_MAX = 108;
localparam integer AMV_GRID_X_W = 8;
localparam integer AMV_GRID_Y_W = 7;
localparam integer AMV_VERTEX_MAX = 20736;
localparam integer AMV_VERTEX_W = 15;
localparam integer AMV_MATCHES_PER_CELL = 4;
localparam integer AMV_PROBLEMS = 4;
localparam integer AMV_PROBLEM_W = 2;
localparam integer AMV_WARP_SLOTS = 3;
localparam integer AMV_BIN_SETS = 2;

// Map store banks, two vertices a word
localparam integer AMV_MAP_GROUP_DEPTH = 1024;
localparam integer AMV_MAP_LEVELS = 2;
localparam integer AMV_MAP_READ_LATENCY = 1 + 2 * AMV_MAP_LEVELS;
localparam integer AMV_WARP_ROWS_PADDED = 112;

// Saliency row ring and stripe buffers, staged
localparam integer AMV_SAL_GROUP_DEPTH = 2048;
localparam integer AMV_SAL_LEVELS = 2;
localparam integer AMV_SAL_READ_LATENCY = 1 + 2 * AMV_SAL_LEVELS;

// Solver band
localparam integer AMV_BAND_MAX = 112;
localparam integer AMV_BAND_W = 7;

// Panel and views
localparam integer AMV_PANEL_W_MAX = 3840;
localparam integer AMV_PANEL_H_MAX = 2160;
localparam integer AMV_PANEL_X_W = 12;
localparam integer AMV_PANEL_Y_W = 12;
localparam integer AMV_SUBPIX_MAX = 11520;
localparam integer AMV_SUBPIX_X_W = 14;
localparam integer AMV_VIEWS_MAX = 9;
localparam integer AMV_VIEW_ID_W = 4;

// Render and accumulation
localparam integer AMV_RENDER_UNITS = 4;
localparam integer AMV_RENDER_LANES = 24;
localparam integer AMV_WINDOW_ROWS = 48;
localparam integer AMV_WINDOW_BANKS = 32;

// Microcode
localparam integer AMV_PROG_DEPTH = 256;
localparam integer AMV_PROG_ADDR_W = 8;
localparam integer AMV_INSTR_W = 64;

// verilator lint_on UNUSEDPARAM
