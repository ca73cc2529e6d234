// AXI master parameters and client numbers
// Included inside module bodies.

// Every module uses only part of this file, so unused localparams are waived here
// verilator lint_off UNUSEDPARAM

// Bus widths
localparam integer AMV_AXI_ADDR_W = 40;
localparam integer AMV_AXI_DATA_W = 256;
localparam integer AMV_AXI_STRB_W = 32;
localparam integer AMV_AXI_ID_W = 4;
localparam integer AMV_AXI_LEN_W = 8;
localparam integer AMV_AXI_RESP_W = 2;
localparam integer AMV_AXI_SIZE_W = 3;
localparam integer AMV_AXI_BURST_W = 2;
localparam integer AMV_AXI_BEAT_BYTES = 32;
localparam integer AMV_AXI_BURST_MAX = 16;
localparam [2:0] AMV_AXI_SIZE_32B = 3'd5;
localparam [1:0] AMV_AXI_BURST_INCR = 2'd1;
localparam [1:0] AMV_AXI_RESP_OKAY = 2'd0;
localparam [1:0] AMV_AXI_RESP_SLVERR = 2'd2;
localparam [1:0] AMV_AXI_RESP_DECERR = 2'd3;

// Failed checks of an illegal request, as reported by the arbiters
localparam integer AMV_AXI_CHECK_W = 3;
localparam integer AMV_AXI_CHECK_ALIGN_BIT = 0;
localparam integer AMV_AXI_CHECK_LEN_BIT = 1;
localparam integer AMV_AXI_CHECK_PAGE_BIT = 2;

// Read clients, in falling priority; the client number is the ARID
localparam integer AMV_RD_CLIENTS = 7;
localparam [3:0] AMV_RID_WARP_FETCH = 4'd0;
localparam [3:0] AMV_RID_TEXTURE = 4'd1;
localparam [3:0] AMV_RID_SOLVER0 = 4'd2;
localparam [3:0] AMV_RID_SOLVER1 = 4'd3;
localparam [3:0] AMV_RID_FEED_BINS = 4'd4;
localparam [3:0] AMV_RID_FEED_WARP = 4'd5;
localparam [3:0] AMV_RID_ANALYSIS = 4'd6;

// Write clients, in falling priority; the client number is the AWID
localparam integer AMV_WR_CLIENTS = 7;
localparam [3:0] AMV_WID_FRAME_WRITER = 4'd0;
localparam [3:0] AMV_WID_SOLVER0 = 4'd1;
localparam [3:0] AMV_WID_SOLVER1 = 4'd2;
localparam [3:0] AMV_WID_WARP0 = 4'd3;
localparam [3:0] AMV_WID_WARP1 = 4'd4;
localparam [3:0] AMV_WID_BINNER_L = 4'd5;
localparam [3:0] AMV_WID_BINNER_R = 4'd6;

// Scratch layout, byte offsets from the scratch base
localparam [39:0] AMV_SCR_BINS = 40'h00_0000_0000;
localparam [39:0] AMV_SCR_BIN_BLOCK = 40'h00_000A_2000;
localparam [39:0] AMV_SCR_LY = 40'h00_0030_0000;
localparam [39:0] AMV_SCR_LY_BLOCK = 40'h00_008D_C000;
localparam [39:0] AMV_SCR_WARP = 40'h00_0270_0000;
localparam [39:0] AMV_SCR_WARP_SLOT = 40'h00_0005_4000;
localparam [39:0] AMV_SCR_WARP_PROBLEM = 40'h00_0001_5000;
localparam [39:0] AMV_SCR_SIZE = 40'h00_0280_0000;
localparam integer AMV_BIN_BYTES = 32;
localparam integer AMV_LY_RECORD_BYTES = 448;
localparam integer AMV_LY_RECORD_BEATS = 14;

// verilator lint_on UNUSEDPARAM
