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

// Token row that ends a unit's frame
localparam integer AMV_TOKEN_FRAME_END = 4095;

// Weight limits
localparam integer AMV_CONTRIB_WEIGHT_MAX = 8191;
localparam integer AMV_L1_MERGE_MAX = 8;

// verilator lint_on UNUSEDPARAM
