/* Aude-MVS register map */
#ifndef AMV_REGS_H
#define AMV_REGS_H

/* Identification */
#define AMV_REG_ID                  0x0000u
#define AMV_REG_BUILD               0x0004u
#define AMV_ID_VALUE                0x414D5601u
#define AMV_BUILD_INLINE_SHIFT      0
#define AMV_BUILD_INLINE_MASK       0x00000001u

/* Control and status */
#define AMV_REG_CTRL                0x0008u
#define AMV_CTRL_ENABLE_SHIFT       0
#define AMV_CTRL_ENABLE_MASK        0x00000001u
#define AMV_CTRL_STOP_SHIFT         1
#define AMV_CTRL_STOP_MASK          0x00000002u

#define AMV_REG_COMMIT              0x000Cu
#define AMV_COMMIT_PENDING_SHIFT    0
#define AMV_COMMIT_PENDING_MASK     0x00000001u

#define AMV_REG_STATUS              0x0010u
#define AMV_STATUS_IDLE_SHIFT       0
#define AMV_STATUS_IDLE_MASK        0x00000001u
#define AMV_STATUS_BUSY_SHIFT       1
#define AMV_STATUS_BUSY_MASK        0x00000002u
#define AMV_STATUS_DESC_FULL_SHIFT  2
#define AMV_STATUS_DESC_FULL_MASK   0x00000004u
#define AMV_STATUS_WARP_VALID_SHIFT 3
#define AMV_STATUS_WARP_VALID_MASK  0x00000008u

/* Interrupt bits, the same in IRQ_STATUS and IRQ_ENABLE */
#define AMV_REG_IRQ_STATUS          0x0014u
#define AMV_REG_IRQ_ENABLE          0x0018u
#define AMV_IRQ_FRAME_DONE_SHIFT    0
#define AMV_IRQ_FRAME_DONE_MASK     0x00000001u
#define AMV_IRQ_SOLVE_FAIL_SHIFT    1
#define AMV_IRQ_SOLVE_FAIL_MASK     0x00000002u
#define AMV_IRQ_DEADLINE_SHIFT      2
#define AMV_IRQ_DEADLINE_MASK       0x00000004u
#define AMV_IRQ_TRUNCATED_SHIFT     3
#define AMV_IRQ_TRUNCATED_MASK      0x00000008u
#define AMV_IRQ_CONFIG_ERROR_SHIFT  4
#define AMV_IRQ_CONFIG_ERROR_MASK   0x00000010u
#define AMV_IRQ_AXI_ERROR_SHIFT     5
#define AMV_IRQ_AXI_ERROR_MASK      0x00000020u
#define AMV_IRQ_LATE_SHIFT          6
#define AMV_IRQ_LATE_MASK           0x00000040u
#define AMV_IRQ_UNDERRUN_SHIFT      7
#define AMV_IRQ_UNDERRUN_MASK       0x00000080u
#define AMV_IRQ_SCENE_CUT_SHIFT     8
#define AMV_IRQ_SCENE_CUT_MASK      0x00000100u
#define AMV_IRQ_STOPPED_SHIFT       9
#define AMV_IRQ_STOPPED_MASK        0x00000200u

#define AMV_REG_ERROR_INFO                 0x001Cu
#define AMV_ERROR_INFO_AXI_CLIENT_SHIFT    0
#define AMV_ERROR_INFO_AXI_CLIENT_MASK     0x0000000Fu
#define AMV_ERROR_INFO_AXI_WRITE_SHIFT     4
#define AMV_ERROR_INFO_AXI_WRITE_MASK      0x00000010u
#define AMV_ERROR_INFO_AXI_RESP_SHIFT      5
#define AMV_ERROR_INFO_AXI_RESP_MASK       0x00000060u
#define AMV_ERROR_INFO_CONFIG_CODE_SHIFT   8
#define AMV_ERROR_INFO_CONFIG_CODE_MASK    0x0000FF00u

/* Configuration error codes */
#define AMV_CFG_VIEW_SIZE           1u
#define AMV_CFG_GRID_SIZE           2u
#define AMV_CFG_LATTICE             3u
#define AMV_CFG_PACKING             4u
#define AMV_CFG_DELAY               5u
#define AMV_CFG_PANEL_SIZE          6u
#define AMV_CFG_VIEW_COUNT          7u

/* Scratch base and watchdog, writable only while disabled and idle except WDOG_BUDGET */
#define AMV_REG_SCRATCH_LO          0x0020u
#define AMV_SCRATCH_LO_BASE_SHIFT   12
#define AMV_SCRATCH_LO_BASE_MASK    0xFFFFF000u
#define AMV_REG_SCRATCH_HI          0x0024u
#define AMV_SCRATCH_HI_BASE_SHIFT   0
#define AMV_SCRATCH_HI_BASE_MASK    0x000000FFu
#define AMV_REG_WDOG_BUDGET         0x0028u
#define AMV_WDOG_BUDGET_CYCLES_SHIFT 0
#define AMV_WDOG_BUDGET_CYCLES_MASK 0xFFFFFFFFu

/* Frame descriptors */
#define AMV_REG_DESC_IN_LO            0x0040u
#define AMV_DESC_IN_LO_ADDR_SHIFT     0
#define AMV_DESC_IN_LO_ADDR_MASK      0xFFFFFFFFu
#define AMV_REG_DESC_IN_HI            0x0044u
#define AMV_DESC_IN_HI_ADDR_SHIFT     0
#define AMV_DESC_IN_HI_ADDR_MASK      0x000000FFu
#define AMV_REG_DESC_IN_STRIDE        0x0048u
#define AMV_DESC_IN_STRIDE_BYTES_SHIFT 0
#define AMV_DESC_IN_STRIDE_BYTES_MASK 0xFFFFFFFFu
#define AMV_REG_DESC_OUT_LO           0x004Cu
#define AMV_DESC_OUT_LO_ADDR_SHIFT    0
#define AMV_DESC_OUT_LO_ADDR_MASK     0xFFFFFFFFu
#define AMV_REG_DESC_OUT_HI           0x0050u
#define AMV_DESC_OUT_HI_ADDR_SHIFT    0
#define AMV_DESC_OUT_HI_ADDR_MASK     0x000000FFu
#define AMV_REG_DESC_OUT_STRIDE       0x0054u
#define AMV_DESC_OUT_STRIDE_BYTES_SHIFT 0
#define AMV_DESC_OUT_STRIDE_BYTES_MASK 0xFFFFFFFFu
#define AMV_REG_DESC_PUSH             0x0058u
#define AMV_DESC_PUSH_FLUSH_SHIFT     0
#define AMV_DESC_PUSH_FLUSH_MASK      0x00000001u
#define AMV_REG_DESC_STATUS           0x005Cu
#define AMV_DESC_STATUS_LEVEL_SHIFT   0
#define AMV_DESC_STATUS_LEVEL_MASK    0x00000007u
#define AMV_DESC_STATUS_DONE_SHIFT    8
#define AMV_DESC_STATUS_DONE_MASK     0x0000FF00u
#define AMV_DESC_STATUS_STARTED_SHIFT 16
#define AMV_DESC_STATUS_STARTED_MASK  0x00FF0000u
#define AMV_DESC_DEPTH                4u

/* Shadow registers */
#define AMV_REG_IN_SIZE               0x0100u
#define AMV_IN_SIZE_WIDTH_SHIFT       0
#define AMV_IN_SIZE_WIDTH_MASK        0x000007FFu
#define AMV_IN_SIZE_HEIGHT_SHIFT      16
#define AMV_IN_SIZE_HEIGHT_MASK       0x07FF0000u
#define AMV_REG_IN_FORMAT             0x0104u
#define AMV_IN_FORMAT_TOP_BOTTOM_SHIFT 0
#define AMV_IN_FORMAT_TOP_BOTTOM_MASK 0x00000001u
#define AMV_IN_FORMAT_HALF_RES_SHIFT  1
#define AMV_IN_FORMAT_HALF_RES_MASK   0x00000002u
#define AMV_IN_FORMAT_SMALL_ANA_SHIFT 2
#define AMV_IN_FORMAT_SMALL_ANA_MASK  0x00000004u
#define AMV_REG_ANA_STEP              0x0108u
#define AMV_ANA_STEP_X_SHIFT          0
#define AMV_ANA_STEP_X_MASK           0x0000FFFFu
#define AMV_ANA_STEP_Y_SHIFT          16
#define AMV_ANA_STEP_Y_MASK           0xFFFF0000u
#define AMV_REG_GRID_SIZE             0x010Cu
#define AMV_GRID_SIZE_COLS_SHIFT      0
#define AMV_GRID_SIZE_COLS_MASK       0x000000FFu
#define AMV_GRID_SIZE_ROWS_SHIFT      16
#define AMV_GRID_SIZE_ROWS_MASK       0x007F0000u
#define AMV_REG_GRID_STEP             0x0110u
#define AMV_GRID_STEP_X_SHIFT         0
#define AMV_GRID_STEP_X_MASK          0x0000FFFFu
#define AMV_GRID_STEP_Y_SHIFT         16
#define AMV_GRID_STEP_Y_MASK          0xFFFF0000u
#define AMV_REG_GRID_RECIP            0x0114u
#define AMV_GRID_RECIP_X_SHIFT        0
#define AMV_GRID_RECIP_X_MASK         0x0000FFFFu
#define AMV_GRID_RECIP_Y_SHIFT        16
#define AMV_GRID_RECIP_Y_MASK         0xFFFF0000u
#define AMV_REG_FEAT_CFG              0x0118u
#define AMV_FEAT_CFG_THRESHOLD_SHIFT  0
#define AMV_FEAT_CFG_THRESHOLD_MASK   0x0000FFFFu
#define AMV_FEAT_CFG_TILE_CAP_SHIFT   16
#define AMV_FEAT_CFG_TILE_CAP_MASK    0x000F0000u
#define AMV_REG_MATCH_CFG             0x011Cu
#define AMV_MATCH_CFG_MAX_DIST_SHIFT  0
#define AMV_MATCH_CFG_MAX_DIST_MASK   0x000001FFu
#define AMV_MATCH_CFG_TOLERANCE_SHIFT 16
#define AMV_MATCH_CFG_TOLERANCE_MASK  0x001F0000u
#define AMV_MATCH_CFG_CONF_SHIFT_SHIFT 24
#define AMV_MATCH_CFG_CONF_SHIFT_MASK 0x0F000000u
#define AMV_REG_MATCH_RANGE           0x0120u
#define AMV_MATCH_RANGE_MIN_SHIFT     0
#define AMV_MATCH_RANGE_MIN_MASK      0x000003FFu
#define AMV_MATCH_RANGE_MAX_SHIFT     16
#define AMV_MATCH_RANGE_MAX_MASK      0x03FF0000u
#define AMV_REG_LAMBDA_T              0x0124u
#define AMV_LAMBDA_T_WEIGHT_SHIFT     0
#define AMV_LAMBDA_T_WEIGHT_MASK      0xFFFFFFFFu
#define AMV_REG_LAMBDA_PT             0x0128u
#define AMV_LAMBDA_PT_WEIGHT_SHIFT    0
#define AMV_LAMBDA_PT_WEIGHT_MASK     0xFFFFFFFFu
#define AMV_REG_LAMBDA_SAL            0x012Cu
#define AMV_LAMBDA_SAL_WEIGHT_SHIFT   0
#define AMV_LAMBDA_SAL_WEIGHT_MASK    0xFFFFFFFFu
#define AMV_REG_LAMBDA_EDGE           0x0130u
#define AMV_LAMBDA_EDGE_WEIGHT_SHIFT  0
#define AMV_LAMBDA_EDGE_WEIGHT_MASK   0xFFFFFFFFu
#define AMV_REG_ANCHOR                0x0134u
#define AMV_ANCHOR_WEIGHT_SHIFT       0
#define AMV_ANCHOR_WEIGHT_MASK        0xFFFFFFFFu
#define AMV_REG_SCENE_CUT             0x0138u
#define AMV_SCENE_CUT_THRESHOLD_SHIFT 0
#define AMV_SCENE_CUT_THRESHOLD_MASK  0x0000FFFFu
#define AMV_REG_VIEW_CFG              0x013Cu
#define AMV_VIEW_CFG_COUNT_SHIFT      0
#define AMV_VIEW_CFG_COUNT_MASK       0x0000000Fu
#define AMV_VIEW_CFG_BASELINE_SHIFT   16
#define AMV_VIEW_CFG_BASELINE_MASK    0xFFFF0000u
#define AMV_REG_VIEW_K0               0x0140u
#define AMV_REG_VIEW_K(v)             (AMV_REG_VIEW_K0 + 4u * (v))
#define AMV_VIEW_K_COUNT              9u
#define AMV_VIEW_K_POSITION_SHIFT     0
#define AMV_VIEW_K_POSITION_MASK      0x0000FFFFu
#define AMV_VIEW_K_SOURCE_SHIFT       16
#define AMV_VIEW_K_SOURCE_MASK        0x00010000u
#define AMV_REG_PANEL_SIZE            0x0164u
#define AMV_PANEL_SIZE_WIDTH_SHIFT    0
#define AMV_PANEL_SIZE_WIDTH_MASK     0x00000FFFu
#define AMV_PANEL_SIZE_HEIGHT_SHIFT   16
#define AMV_PANEL_SIZE_HEIGHT_MASK    0x0FFF0000u
#define AMV_REG_PANEL_STEP            0x0168u
#define AMV_PANEL_STEP_X_SHIFT        0
#define AMV_PANEL_STEP_X_MASK         0x0000FFFFu
#define AMV_PANEL_STEP_Y_SHIFT        16
#define AMV_PANEL_STEP_Y_MASK         0xFFFF0000u
#define AMV_REG_LATTICE               0x016Cu
#define AMV_LATTICE_A_SHIFT           0
#define AMV_LATTICE_A_MASK            0x0000000Fu
#define AMV_LATTICE_B_SHIFT           4
#define AMV_LATTICE_B_MASK            0x000000F0u
#define AMV_LATTICE_C_SHIFT           8
#define AMV_LATTICE_C_MASK            0x00000F00u
#define AMV_LATTICE_N_SHIFT           12
#define AMV_LATTICE_N_MASK            0x0000F000u
#define AMV_REG_SIGMA2_DISP           0x0170u
#define AMV_SIGMA2_DISP_VALUE_SHIFT   0
#define AMV_SIGMA2_DISP_VALUE_MASK    0x0000FFFFu
#define AMV_REG_OUT_DELAY             0x0174u
#define AMV_OUT_DELAY_LINES_SHIFT     0
#define AMV_OUT_DELAY_LINES_MASK      0x0000003Fu
#define AMV_OUT_DELAY_MARGIN_SHIFT    16
#define AMV_OUT_DELAY_MARGIN_MASK     0x003F0000u
#define AMV_REG_ZERO_CODE             0x0178u
#define AMV_ZERO_CODE_VALUE_SHIFT     0
#define AMV_ZERO_CODE_VALUE_MASK      0x000003FFu
#define AMV_SHADOW_WORDS              31u

/* Counters */
#define AMV_REG_CNT_FRAMES_IN         0x0200u
#define AMV_REG_CNT_FRAMES_OUT        0x0204u
#define AMV_REG_CNT_TRUNCATED         0x0208u
#define AMV_REG_CNT_DEADLINE          0x020Cu
#define AMV_REG_CNT_SOLVE_FAIL        0x0210u
#define AMV_REG_CNT_SCENE_CUT         0x0214u
#define AMV_REG_CNT_MATCHES           0x0218u
#define AMV_REG_CNT_SOLVE_CYCLES      0x021Cu
#define AMV_REG_CNT_OUT_DISCARD       0x0220u
#define AMV_REG_CNT_UNDERRUN          0x0224u
#define AMV_REG_CNT_OUT_WAIT          0x0228u
#define AMV_REG_SUM_EMITTED_LO        0x0240u
#define AMV_REG_SUM_EMITTED_HI        0x0244u
#define AMV_REG_SUM_RETIRED_LO        0x0248u
#define AMV_REG_SUM_RETIRED_HI        0x024Cu
#define AMV_REG_SUM_LATE_LO           0x0250u
#define AMV_REG_SUM_LATE_HI           0x0254u
#define AMV_REG_SUM_EARLY_LO          0x0258u
#define AMV_REG_SUM_EARLY_HI          0x025Cu
#define AMV_REG_SUM_DISCARD_LO        0x0260u
#define AMV_REG_SUM_DISCARD_HI        0x0264u
#define AMV_REG_CNT_LATE              0x0268u
#define AMV_REG_CNT_EARLY             0x026Cu
#define AMV_SUM_HI_MASK               0x0000FFFFu

/* Microcode program window: instruction i at AMV_PROG_BASE + 8 i, low word first */
#define AMV_PROG_BASE                 0x1000u
#define AMV_PROG_LAST                 0x17FCu
#define AMV_PROG_DEPTH                256u
#define AMV_PROG_LO(i)                (AMV_PROG_BASE + 8u * (i))
#define AMV_PROG_HI(i)                (AMV_PROG_BASE + 8u * (i) + 4u)

#endif
