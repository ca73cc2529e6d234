// Unit interface records
// Included inside module bodies. Every stream is valid/ready; field positions are bit offsets in the record.

// Every module uses only part of this file, so unused localparams are waived here
// verilator lint_off UNUSEDPARAM

// Video pixel and stream flags
localparam integer AMV_VID_DATA_W = 32;
localparam integer AMV_VID_B_LSB = 0;
localparam integer AMV_VID_G_LSB = 10;
localparam integer AMV_VID_R_LSB = 20;

// Analysis pixel: {view, eol, sof, luma, rgb8}
localparam integer AMV_APIX_W = 35;
localparam integer AMV_APIX_RGB_LSB = 0;
localparam integer AMV_APIX_LUMA_LSB = 24;
localparam integer AMV_APIX_SOF_BIT = 32;
localparam integer AMV_APIX_EOL_BIT = 33;
localparam integer AMV_APIX_VIEW_BIT = 34;

// Feature: {last, mark, view, descriptor, score, y, x}, analysis coordinates
localparam integer AMV_FEAT_W = 293;
localparam integer AMV_FEAT_X_LSB = 0;
localparam integer AMV_FEAT_Y_LSB = 9;
localparam integer AMV_FEAT_SCORE_LSB = 18;
localparam integer AMV_FEAT_SCORE_W = 16;
localparam integer AMV_FEAT_DESC_LSB = 34;
localparam integer AMV_FEAT_VIEW_BIT = 290;
localparam integer AMV_FEAT_MARK_BIT = 291;
localparam integer AMV_FEAT_LAST_BIT = 292;

// Match and bin entry: view coordinates in 12.2 fixed point, confidence 0 marks an empty entry
localparam integer AMV_COORD_W = 14;
localparam integer AMV_COORD_FRAC = 2;
localparam integer AMV_MATCH_W = 64;
localparam integer AMV_MATCH_SRC_X_LSB = 0;
localparam integer AMV_MATCH_SRC_Y_LSB = 14;
localparam integer AMV_MATCH_TGT_X_LSB = 28;
localparam integer AMV_MATCH_TGT_Y_LSB = 42;
localparam integer AMV_MATCH_CONF_LSB = 56;
localparam integer AMV_MATCH_CONF_W = 8;
localparam integer AMV_BIN_W = 256;

// Match stream toward a binner: a match or a progress marker, {last, mark, match}
localparam integer AMV_MATCH_REC_W = 66;
localparam integer AMV_MATCH_MARK_BIT = 64;
localparam integer AMV_MATCH_LAST_BIT = 65;

// Map sample at a grid vertex
localparam integer AMV_MAP_W = 16;

// Feeder word toward an assembly core: {tag, solver word}
localparam integer AMV_ASM_TAG_W = 3;
localparam integer AMV_ASM_WORD_W = 35;

// Word request inside the feeder: conversion mode and grid cell corner
localparam integer AMV_ASM_MODE_W = 3;
localparam integer AMV_ASM_CORNER_W = 2;

// Assembled column toward an engine: {rhs, off_h1, off_h, off_hm1, off_1, diag}
localparam integer AMV_ASM_COL_W = 192;
localparam integer AMV_ASM_DIAG_LSB = 0;
localparam integer AMV_ASM_OFF1_LSB = 32;
localparam integer AMV_ASM_OFFHM1_LSB = 64;
localparam integer AMV_ASM_OFFH_LSB = 96;
localparam integer AMV_ASM_OFFH1_LSB = 128;
localparam integer AMV_ASM_RHS_LSB = 160;

// Splat job toward a render unit
localparam integer AMV_POS_W = 20;
localparam integer AMV_POS_FRAC = 6;
localparam integer AMV_JAC_W = 16;
localparam integer AMV_JAC_FRAC = 12;
localparam integer AMV_SPLAT_W = 140;
localparam integer AMV_SPLAT_X_LSB = 0;
localparam integer AMV_SPLAT_Y_LSB = 20;
localparam integer AMV_SPLAT_J00_LSB = 40;
localparam integer AMV_SPLAT_J01_LSB = 56;
localparam integer AMV_SPLAT_J10_LSB = 72;
localparam integer AMV_SPLAT_J11_LSB = 88;
localparam integer AMV_SPLAT_RGB_LSB = 104;
localparam integer AMV_SPLAT_VIEW_LSB = 134;
localparam integer AMV_SPLAT_EOR_BIT = 138;
localparam integer AMV_SPLAT_SOURCE_BIT = 139;

// Contribution toward L1 and the window: {eor, value, weight, row, subpixel column}
localparam integer AMV_WEIGHT_W = 16;
localparam integer AMV_VALUE_W = 26;
localparam integer AMV_CONTRIB_W = 69;
localparam integer AMV_CONTRIB_COL_LSB = 0;
localparam integer AMV_CONTRIB_ROW_LSB = 14;
localparam integer AMV_CONTRIB_WEIGHT_LSB = 26;
localparam integer AMV_CONTRIB_VALUE_LSB = 42;
localparam integer AMV_CONTRIB_EOR_BIT = 68;

// Window sums per subpixel
localparam integer AMV_WSUM_W = 24;
localparam integer AMV_VSUM_W = 34;
localparam integer AMV_SUM_COUNTER_W = 48;

// verilator lint_on UNUSEDPARAM
