// Render records
// Included inside module bodies. Layouts used between the render units only.

// Every module uses only part of this file, so unused localparams are waived here
// verilator lint_off UNUSEDPARAM

// Contribution group from a render unit toward its L1 cache
localparam integer AMV_GROUP_LANES = 24;
localparam integer AMV_GROUP_DATA_W = AMV_GROUP_LANES * 69;

// Weight and value sums of one retired pixel: three subpixels, then the flags
localparam integer AMV_RSUM_SUB_W = 58;
localparam integer AMV_RSUM_W = 176;
localparam integer AMV_RSUM_SOF_BIT = 174;
localparam integer AMV_RSUM_EOL_BIT = 175;

// Accumulation record from an L1 cache toward the window: the contribution record with the
// frame tag above it. An L1 port carries up to four records a cycle, oldest first.
localparam integer AMV_ACC_REC_W = 70;
localparam integer AMV_ACC_TAG_BIT = 69;
localparam integer AMV_L1_OUT_RECORDS = 4;
localparam integer AMV_L1_OUT_W = AMV_L1_OUT_RECORDS * AMV_ACC_REC_W;

// Counts of contributions that the window dropped early or late
localparam integer AMV_DROP_COUNT_W = 32;

// Frame fields of the render units
localparam integer AMV_LATTICE_W = 16;
localparam integer AMV_SIGMA2_W = 16;
localparam integer AMV_COL_COUNT_W = 14;
localparam integer AMV_COL_MAX_W = 15;
localparam integer AMV_ROW_MAX_W = 13;
localparam integer AMV_SIGMA_FLOOR_W = 20;
localparam integer AMV_SCRATCH_PAGE_W = 28;
localparam integer AMV_SPLATS_W = 4 * 140;

// Warp interpolation fields
localparam integer AMV_VIEW_FACTOR_W = 16;
localparam integer AMV_PANEL_STEP_W = 16;
localparam integer AMV_WARP_WORD_W = 24;
localparam integer AMV_WARP_PAIR_W = 2 * AMV_WARP_WORD_W;
localparam integer AMV_WARP_BAND_W = 4 * AMV_WARP_PAIR_W;
localparam integer AMV_WARP_FRAC_W = 17;
localparam integer AMV_WARP_STEP_W = 20;
localparam integer AMV_WARP_POS_W = 27;
localparam integer AMV_WARP_DISP_W = 30;
localparam integer AMV_WARP_GRAD_W = 24;

// Lattice tables: first-candidate offsets by view gap, row steps by box row, candidates per row
localparam integer AMV_LATTICE_ENTRY_W = 4;
localparam integer AMV_LAT_INVERSE_W = 9 * AMV_LATTICE_ENTRY_W;
localparam integer AMV_LAT_ROW_STEP_W = 15 * AMV_LATTICE_ENTRY_W;
localparam integer AMV_LANE_INDEX_W = 5;
localparam integer AMV_LAT_CANDIDATES_W = AMV_GROUP_LANES * AMV_LANE_INDEX_W;

// Splat fields from the setup to the rasterizer and lanes
localparam integer AMV_BOX_COL_W = 16;
localparam integer AMV_BOX_ROW_W = 15;
localparam integer AMV_BOX_RX_W = 5;
localparam integer AMV_BOX_RY_W = 3;
localparam integer AMV_BOX_SPAN_W = 4;
localparam integer AMV_BOX_RR_W = 6;
localparam integer AMV_BOX_FRAC_W = 6;
localparam integer AMV_COLOUR_W = 2;
localparam integer AMV_LANE_TABLE_W = AMV_GROUP_LANES * AMV_LANE_INDEX_W;
localparam integer AMV_CONIC_W = 20;
localparam integer AMV_CONIC_CROSS_W = 21;
localparam integer AMV_NORM_W = 16;

// Reciprocal and inverse square root table entries and results
localparam integer AMV_INTERP_VALUE_W = 17;

// Lane results and the group they form
localparam integer AMV_LANE_WEIGHT_W = 13;
localparam integer AMV_LANE_VALUE_W = 23;
localparam integer AMV_LANE_COL_W = 16;
localparam integer AMV_LANE_OFF_W = 8;
localparam integer AMV_GROUP_WEIGHT_W = AMV_GROUP_LANES * AMV_LANE_WEIGHT_W;
localparam integer AMV_GROUP_VALUE_W = AMV_GROUP_LANES * AMV_LANE_VALUE_W;
localparam integer AMV_GROUP_COL_W = AMV_GROUP_LANES * AMV_LANE_COL_W;
localparam integer AMV_GROUP_ROW_W = AMV_GROUP_LANES * 12;
localparam integer AMV_PASS_WEIGHT_W = 18;

// Token row that ends a unit's frame
localparam integer AMV_TOKEN_FRAME_END = 4095;

// Weight limits
localparam integer AMV_CONTRIB_WEIGHT_MAX = 8191;
localparam integer AMV_L1_MERGE_MAX = 8;

// verilator lint_on UNUSEDPARAM
