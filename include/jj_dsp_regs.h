/* =============================================================================
 * jj_dsp_regs.h
 * Jiujiang-DSP register map for software
 * ============================================================================= */

#ifndef JJ_DSP_REGS_H
#define JJ_DSP_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------- */

#define JJ_DSP_ID_OFFSET                  0x000u
#define JJ_DSP_CTRL_OFFSET                0x004u
#define JJ_DSP_COMMIT_OFFSET              0x008u
#define JJ_DSP_STATUS_OFFSET              0x00Cu
#define JJ_DSP_IRQ_STATUS_OFFSET          0x010u
#define JJ_DSP_IRQ_MASK_OFFSET            0x014u
#define JJ_DSP_SHADOW_STATE_OFFSET        0x018u
#define JJ_DSP_ALIGN_OFFSET               0x020u
#define JJ_DSP_PAIR_MAP_OFFSET            0x024u
#define JJ_DSP_SKEW_OFFSET                0x028u
#define JJ_DSP_PHASE_OVR_OFFSET           0x02Cu
#define JJ_DSP_GAIN_OVR_OFFSET            0x030u
#define JJ_DSP_FREEZE_OFFSET              0x034u
#define JJ_DSP_AGC_CFG_OFFSET             0x038u
#define JJ_DSP_OVL_CFG_OFFSET             0x03Cu
#define JJ_DSP_DC_CFG_OFFSET              0x040u
#define JJ_DSP_ADAPT_CTRL_OFFSET          0x044u
#define JJ_DSP_STEP_TIME_OFFSET           0x048u
#define JJ_DSP_STEP_FFE_OFFSET            0x04Cu
#define JJ_DSP_STEP_GAIN_OFFSET           0x050u
#define JJ_DSP_STEP_ECHO_OFFSET           0x054u
#define JJ_DSP_STEP_NEXT_OFFSET           0x058u
#define JJ_DSP_STEP_DFE_OFFSET            0x05Cu
#define JJ_DSP_STEP_DC_OFFSET             0x060u
#define JJ_DSP_LEAK_OFFSET                0x064u
#define JJ_DSP_OVL_FLAGS_OFFSET           0x080u
#define JJ_DSP_OVL_EVENTS_OFFSET          0x084u
#define JJ_DSP_GAIN_CODE_OFFSET           0x088u
#define JJ_DSP_PHASE_CODE_OFFSET          0x08Cu
#define JJ_DSP_PATH_BREAKS_OFFSET         0x090u
#define JJ_DSP_ADAPT_STATUS_OFFSET        0x094u
#define JJ_DSP_TIMING_CFG_OFFSET          0x100u
#define JJ_DSP_SEQ_CFG_OFFSET             0x104u
#define JJ_DSP_SEQ_TIMEOUT0_OFFSET        0x108u
#define JJ_DSP_SEQ_TIMEOUT1_OFFSET        0x10Cu
#define JJ_DSP_SEQ_DWELL_OFFSET           0x110u
#define JJ_DSP_SEQ_THRESH0_OFFSET         0x114u
#define JJ_DSP_SEQ_THRESH1_OFFSET         0x118u
#define JJ_DSP_SEQ_AGC_OFFSET             0x11Cu
#define JJ_DSP_DESKEW_CFG_OFFSET          0x120u
#define JJ_DSP_MON_CFG_OFFSET             0x124u
#define JJ_DSP_MON_THRESH_OFFSET          0x128u
#define JJ_DSP_SEQ_FAREND_OFFSET          0x12Cu
#define JJ_DSP_BIN_THRESH0_OFFSET         0x130u
#define JJ_DSP_BIN_THRESH1_OFFSET         0x134u
#define JJ_DSP_SEQ_STATUS_OFFSET          0x140u
#define JJ_DSP_SEQ_COUNT_OFFSET           0x144u
#define JJ_DSP_LINK_TIME_OFFSET           0x148u
#define JJ_DSP_TIMING_STATUS_OFFSET       0x14Cu
#define JJ_DSP_MSE_01_OFFSET              0x150u
#define JJ_DSP_MSE_23_OFFSET              0x154u
#define JJ_DSP_DESKEW_MAP_OFFSET          0x158u
#define JJ_DSP_DESKEW_SKEW_OFFSET         0x15Cu
#define JJ_DSP_MON_STATUS_OFFSET          0x160u
#define JJ_DSP_MON_EVENTS_OFFSET          0x164u
#define JJ_DSP_MON_ALARMS_OFFSET          0x168u
#define JJ_DSP_BIN_STATUS_OFFSET          0x16Cu
#define JJ_DSP_LINE_LEVEL_OFFSET          0x170u
#define JJ_DSP_OVL_MIN_OFFSET             0x174u
#define JJ_DSP_CORR_01_OFFSET             0x178u
#define JJ_DSP_CORR_23_OFFSET             0x17Cu
#define JJ_DSP_TIMING_CFG1_OFFSET         0x180u
#define JJ_DSP_SEARCH_CFG_OFFSET          0x184u
#define JJ_DSP_CLASS_STATUS_OFFSET        0x188u

/* -----------------------------------------------------------------------------
 * ID
 * ----------------------------------------------------------------------------- */

#define JJ_DSP_ID_CODE_SHIFT              16u
#define JJ_DSP_ID_CODE_MASK               0xFFFF0000u
#define JJ_DSP_ID_CODE_VALUE              0x4A4Au
#define JJ_DSP_ID_VERSION_SHIFT           8u
#define JJ_DSP_ID_VERSION_MASK            0x0000FF00u
#define JJ_DSP_ID_VERSION_VALUE           0x01u
#define JJ_DSP_ID_VARIANT_SHIFT           0u
#define JJ_DSP_ID_VARIANT_MASK            0x00000001u
#define JJ_DSP_ID_VARIANT_EDGE            0u
#define JJ_DSP_ID_VARIANT_REACH           1u

/* -----------------------------------------------------------------------------
 * CTRL
 * ----------------------------------------------------------------------------- */

#define JJ_DSP_CTRL_RESET                 0x00000020u
#define JJ_DSP_CTRL_RUN_SHIFT             0u
#define JJ_DSP_CTRL_RUN_MASK              0x00000001u
#define JJ_DSP_CTRL_TRELLIS_EN_SHIFT      1u
#define JJ_DSP_CTRL_TRELLIS_EN_MASK       0x00000002u
#define JJ_DSP_CTRL_AGC_EN_SHIFT          2u
#define JJ_DSP_CTRL_AGC_EN_MASK           0x00000004u
#define JJ_DSP_CTRL_DC_EN_SHIFT           3u
#define JJ_DSP_CTRL_DC_EN_MASK            0x00000008u
#define JJ_DSP_CTRL_LOC_OK_SHIFT          4u
#define JJ_DSP_CTRL_LOC_OK_MASK           0x00000010u
#define JJ_DSP_CTRL_AUTO_SHIFT            5u
#define JJ_DSP_CTRL_AUTO_MASK             0x00000020u
#define JJ_DSP_CTRL_TIMING_EN_SHIFT       6u
#define JJ_DSP_CTRL_TIMING_EN_MASK        0x00000040u
#define JJ_DSP_CTRL_FIVE_LEVEL_SHIFT      7u
#define JJ_DSP_CTRL_FIVE_LEVEL_MASK       0x00000080u

/* -----------------------------------------------------------------------------
 * COMMIT, STATUS and interrupt
 * ----------------------------------------------------------------------------- */

#define JJ_DSP_COMMIT_COMMIT_SHIFT        0u
#define JJ_DSP_COMMIT_COMMIT_MASK         0x00000001u
#define JJ_DSP_COMMIT_RETRAIN_SHIFT       1u
#define JJ_DSP_COMMIT_RETRAIN_MASK        0x00000002u
#define JJ_DSP_COMMIT_CLEAR_SHIFT         2u
#define JJ_DSP_COMMIT_CLEAR_MASK          0x00000004u

#define JJ_DSP_STATUS_LOC_RCVR_OK_SHIFT   0u
#define JJ_DSP_STATUS_LOC_RCVR_OK_MASK    0x00000001u
#define JJ_DSP_STATUS_RX_VALID_SHIFT      1u
#define JJ_DSP_STATUS_RX_VALID_MASK       0x00000002u
#define JJ_DSP_STATUS_MASTER_SHIFT        2u
#define JJ_DSP_STATUS_MASTER_MASK         0x00000004u
#define JJ_DSP_STATUS_LINK_ENABLE_SHIFT   3u
#define JJ_DSP_STATUS_LINK_ENABLE_MASK    0x00000008u
#define JJ_DSP_STATUS_CFG_HOLD_SHIFT      4u
#define JJ_DSP_STATUS_CFG_HOLD_MASK       0x00000010u

#define JJ_DSP_IRQ_STATUS_RESET           0x00000000u
#define JJ_DSP_IRQ_STATUS_OVERLOAD_SHIFT  0u
#define JJ_DSP_IRQ_STATUS_OVERLOAD_MASK   0x00000001u
#define JJ_DSP_IRQ_STATUS_PATH_BREAK_SHIFT 1u
#define JJ_DSP_IRQ_STATUS_PATH_BREAK_MASK 0x00000002u
#define JJ_DSP_IRQ_STATUS_LINK_UP_SHIFT   2u
#define JJ_DSP_IRQ_STATUS_LINK_UP_MASK    0x00000004u
#define JJ_DSP_IRQ_STATUS_LINK_DOWN_SHIFT 3u
#define JJ_DSP_IRQ_STATUS_LINK_DOWN_MASK  0x00000008u
#define JJ_DSP_IRQ_STATUS_STARTUP_FAIL_SHIFT 4u
#define JJ_DSP_IRQ_STATUS_STARTUP_FAIL_MASK 0x00000010u
#define JJ_DSP_IRQ_STATUS_IMPULSE_SHIFT   5u
#define JJ_DSP_IRQ_STATUS_IMPULSE_MASK    0x00000020u
#define JJ_DSP_IRQ_STATUS_PROPAGATION_SHIFT 6u
#define JJ_DSP_IRQ_STATUS_PROPAGATION_MASK 0x00000040u
#define JJ_DSP_IRQ_STATUS_MSE_ALARM_SHIFT 7u
#define JJ_DSP_IRQ_STATUS_MSE_ALARM_MASK  0x00000080u
#define JJ_DSP_IRQ_STATUS_OVL_MIN_SHIFT   8u
#define JJ_DSP_IRQ_STATUS_OVL_MIN_MASK    0x00000100u

#define JJ_DSP_IRQ_MASK_RESET             0x00000000u
#define JJ_DSP_IRQ_MASK_ENABLE_SHIFT      0u
#define JJ_DSP_IRQ_MASK_ENABLE_MASK       0x000001FFu

#define JJ_DSP_SHADOW_STATE_UNCOMMITTED_SHIFT 0u
#define JJ_DSP_SHADOW_STATE_UNCOMMITTED_MASK  0x00000001u

/* -----------------------------------------------------------------------------
 * Shadowed configuration
 * ----------------------------------------------------------------------------- */

#define JJ_DSP_ALIGN_RESET                0x00000000u
#define JJ_DSP_ALIGN_DELAY_SHIFT          0u
#define JJ_DSP_ALIGN_DELAY_MASK           0x00000007u

#define JJ_DSP_PAIR_MAP_RESET             0x000000E4u
#define JJ_DSP_PAIR_MAP_PHYS_0_SHIFT      0u
#define JJ_DSP_PAIR_MAP_PHYS_0_MASK       0x00000003u
#define JJ_DSP_PAIR_MAP_PHYS_1_SHIFT      2u
#define JJ_DSP_PAIR_MAP_PHYS_1_MASK       0x0000000Cu
#define JJ_DSP_PAIR_MAP_PHYS_2_SHIFT      4u
#define JJ_DSP_PAIR_MAP_PHYS_2_MASK       0x00000030u
#define JJ_DSP_PAIR_MAP_PHYS_3_SHIFT      6u
#define JJ_DSP_PAIR_MAP_PHYS_3_MASK       0x000000C0u
#define JJ_DSP_PAIR_MAP_INVERT_0_SHIFT    8u
#define JJ_DSP_PAIR_MAP_INVERT_0_MASK     0x00000100u
#define JJ_DSP_PAIR_MAP_INVERT_1_SHIFT    9u
#define JJ_DSP_PAIR_MAP_INVERT_1_MASK     0x00000200u
#define JJ_DSP_PAIR_MAP_INVERT_2_SHIFT    10u
#define JJ_DSP_PAIR_MAP_INVERT_2_MASK     0x00000400u
#define JJ_DSP_PAIR_MAP_INVERT_3_SHIFT    11u
#define JJ_DSP_PAIR_MAP_INVERT_3_MASK     0x00000800u

#define JJ_DSP_SKEW_RESET                 0x00000000u
#define JJ_DSP_SKEW_PAIR_0_SHIFT          0u
#define JJ_DSP_SKEW_PAIR_0_MASK           0x00000007u
#define JJ_DSP_SKEW_PAIR_1_SHIFT          4u
#define JJ_DSP_SKEW_PAIR_1_MASK           0x00000070u
#define JJ_DSP_SKEW_PAIR_2_SHIFT          8u
#define JJ_DSP_SKEW_PAIR_2_MASK           0x00000700u
#define JJ_DSP_SKEW_PAIR_3_SHIFT          12u
#define JJ_DSP_SKEW_PAIR_3_MASK           0x00007000u

#define JJ_DSP_PHASE_OVR_RESET            0x00000000u
#define JJ_DSP_PHASE_OVR_VALUE_SHIFT      0u
#define JJ_DSP_PHASE_OVR_VALUE_MASK       0x0000007Fu
#define JJ_DSP_PHASE_OVR_ENABLE_SHIFT     8u
#define JJ_DSP_PHASE_OVR_ENABLE_MASK      0x00000100u

#define JJ_DSP_GAIN_OVR_RESET             0x10101010u
#define JJ_DSP_GAIN_OVR_CODE_0_SHIFT      0u
#define JJ_DSP_GAIN_OVR_CODE_0_MASK       0x0000001Fu
#define JJ_DSP_GAIN_OVR_CODE_1_SHIFT      8u
#define JJ_DSP_GAIN_OVR_CODE_1_MASK       0x00001F00u
#define JJ_DSP_GAIN_OVR_CODE_2_SHIFT      16u
#define JJ_DSP_GAIN_OVR_CODE_2_MASK       0x001F0000u
#define JJ_DSP_GAIN_OVR_CODE_3_SHIFT      24u
#define JJ_DSP_GAIN_OVR_CODE_3_MASK       0x1F000000u
#define JJ_DSP_GAIN_OVR_ENABLE_SHIFT      31u
#define JJ_DSP_GAIN_OVR_ENABLE_MASK       0x80000000u

#define JJ_DSP_FREEZE_RESET               0x00000000u
#define JJ_DSP_FREEZE_FFE_SHIFT           0u
#define JJ_DSP_FREEZE_FFE_MASK            0x00000001u
#define JJ_DSP_FREEZE_ECHO_SHIFT          1u
#define JJ_DSP_FREEZE_ECHO_MASK           0x00000002u
#define JJ_DSP_FREEZE_NEXT_SHIFT          2u
#define JJ_DSP_FREEZE_NEXT_MASK           0x00000004u
#define JJ_DSP_FREEZE_GAIN_SHIFT          3u
#define JJ_DSP_FREEZE_GAIN_MASK           0x00000008u
#define JJ_DSP_FREEZE_DFE_SHIFT           4u
#define JJ_DSP_FREEZE_DFE_MASK            0x00000010u
#define JJ_DSP_FREEZE_DC_SHIFT            5u
#define JJ_DSP_FREEZE_DC_MASK             0x00000020u

#define JJ_DSP_AGC_CFG_RESET              0x0208A048u
#define JJ_DSP_AGC_CFG_TARGET_SHIFT       0u
#define JJ_DSP_AGC_CFG_TARGET_MASK        0x000003FFu
#define JJ_DSP_AGC_CFG_WIN_LOG2_SHIFT     12u
#define JJ_DSP_AGC_CFG_WIN_LOG2_MASK      0x0000F000u
#define JJ_DSP_AGC_CFG_HYSTERESIS_SHIFT   16u
#define JJ_DSP_AGC_CFG_HYSTERESIS_MASK    0x00FF0000u
#define JJ_DSP_AGC_CFG_ATTACK_SHIFT       24u
#define JJ_DSP_AGC_CFG_ATTACK_MASK        0x03000000u

#define JJ_DSP_OVL_CFG_RESET              0x000A0004u
#define JJ_DSP_OVL_CFG_THRESH_SHIFT       0u
#define JJ_DSP_OVL_CFG_THRESH_MASK        0x0000FFFFu
#define JJ_DSP_OVL_CFG_WIN_LOG2_SHIFT     16u
#define JJ_DSP_OVL_CFG_WIN_LOG2_MASK      0x000F0000u

#define JJ_DSP_DC_CFG_RESET               0x00000010u
#define JJ_DSP_DC_CFG_STEP_SHIFT          0u
#define JJ_DSP_DC_CFG_STEP_MASK           0x000000FFu

/* -----------------------------------------------------------------------------
 * Adaptation
 * ----------------------------------------------------------------------------- */

#define JJ_DSP_ADAPT_CTRL_RESET           0x00000002u
#define JJ_DSP_ADAPT_CTRL_MODE_SHIFT      0u
#define JJ_DSP_ADAPT_CTRL_MODE_MASK       0x00000003u
#define JJ_DSP_ADAPT_CTRL_MODE_ZERO       0u
#define JJ_DSP_ADAPT_CTRL_MODE_REFERENCE  1u
#define JJ_DSP_ADAPT_CTRL_MODE_DECISION   2u
#define JJ_DSP_ADAPT_CTRL_DATA_MODE_SHIFT 2u
#define JJ_DSP_ADAPT_CTRL_DATA_MODE_MASK  0x00000004u
#define JJ_DSP_ADAPT_CTRL_FFE_SHIFT       4u
#define JJ_DSP_ADAPT_CTRL_FFE_MASK        0x00000010u
#define JJ_DSP_ADAPT_CTRL_GAIN_SHIFT      5u
#define JJ_DSP_ADAPT_CTRL_GAIN_MASK       0x00000020u
#define JJ_DSP_ADAPT_CTRL_ECHO_SHIFT      6u
#define JJ_DSP_ADAPT_CTRL_ECHO_MASK       0x00000040u
#define JJ_DSP_ADAPT_CTRL_NEXT_SHIFT      7u
#define JJ_DSP_ADAPT_CTRL_NEXT_MASK       0x00000080u
#define JJ_DSP_ADAPT_CTRL_DFE_SHIFT       8u
#define JJ_DSP_ADAPT_CTRL_DFE_MASK        0x00000100u
#define JJ_DSP_ADAPT_CTRL_TIMING_HOLD_SHIFT 12u
#define JJ_DSP_ADAPT_CTRL_TIMING_HOLD_MASK 0x00001000u
#define JJ_DSP_ADAPT_CTRL_TIMING_PAIR_SHIFT 13u
#define JJ_DSP_ADAPT_CTRL_TIMING_PAIR_MASK 0x00006000u

#define JJ_DSP_STEP_TIME_RESET            0x10000400u
#define JJ_DSP_STEP_TIME_T1_SHIFT         0u
#define JJ_DSP_STEP_TIME_T1_MASK          0x0000FFFFu
#define JJ_DSP_STEP_TIME_T2_SHIFT         16u
#define JJ_DSP_STEP_TIME_T2_MASK          0xFFFF0000u
#define JJ_DSP_STEP_TIME_UNIT             16u

#define JJ_DSP_STEP_FFE_RESET             0x0000DCA8u
#define JJ_DSP_STEP_FFE_STAGE_0_SHIFT     0u
#define JJ_DSP_STEP_FFE_STAGE_0_MASK      0x0000000Fu
#define JJ_DSP_STEP_FFE_STAGE_1_SHIFT     4u
#define JJ_DSP_STEP_FFE_STAGE_1_MASK      0x000000F0u
#define JJ_DSP_STEP_FFE_STAGE_2_SHIFT     8u
#define JJ_DSP_STEP_FFE_STAGE_2_MASK      0x00000F00u
#define JJ_DSP_STEP_FFE_DATA_SHIFT        12u
#define JJ_DSP_STEP_FFE_DATA_MASK         0x0000F000u

#define JJ_DSP_STEP_GAIN_RESET            0x0000CA86u
#define JJ_DSP_STEP_GAIN_STAGE_0_SHIFT    0u
#define JJ_DSP_STEP_GAIN_STAGE_0_MASK     0x0000000Fu
#define JJ_DSP_STEP_GAIN_STAGE_1_SHIFT    4u
#define JJ_DSP_STEP_GAIN_STAGE_1_MASK     0x000000F0u
#define JJ_DSP_STEP_GAIN_STAGE_2_SHIFT    8u
#define JJ_DSP_STEP_GAIN_STAGE_2_MASK     0x00000F00u
#define JJ_DSP_STEP_GAIN_DATA_SHIFT       12u
#define JJ_DSP_STEP_GAIN_DATA_MASK        0x0000F000u

#define JJ_DSP_STEP_ECHO_RESET            0x0000A743u
#define JJ_DSP_STEP_ECHO_STAGE_0_SHIFT    0u
#define JJ_DSP_STEP_ECHO_STAGE_0_MASK     0x0000000Fu
#define JJ_DSP_STEP_ECHO_STAGE_1_SHIFT    4u
#define JJ_DSP_STEP_ECHO_STAGE_1_MASK     0x000000F0u
#define JJ_DSP_STEP_ECHO_STAGE_2_SHIFT    8u
#define JJ_DSP_STEP_ECHO_STAGE_2_MASK     0x00000F00u
#define JJ_DSP_STEP_ECHO_DATA_SHIFT       12u
#define JJ_DSP_STEP_ECHO_DATA_MASK        0x0000F000u

#define JJ_DSP_STEP_NEXT_RESET            0x0000A865u
#define JJ_DSP_STEP_NEXT_STAGE_0_SHIFT    0u
#define JJ_DSP_STEP_NEXT_STAGE_0_MASK     0x0000000Fu
#define JJ_DSP_STEP_NEXT_STAGE_1_SHIFT    4u
#define JJ_DSP_STEP_NEXT_STAGE_1_MASK     0x000000F0u
#define JJ_DSP_STEP_NEXT_STAGE_2_SHIFT    8u
#define JJ_DSP_STEP_NEXT_STAGE_2_MASK     0x00000F00u
#define JJ_DSP_STEP_NEXT_DATA_SHIFT       12u
#define JJ_DSP_STEP_NEXT_DATA_MASK        0x0000F000u

#define JJ_DSP_STEP_DFE_RESET             0x0000B975u
#define JJ_DSP_STEP_DFE_STAGE_0_SHIFT     0u
#define JJ_DSP_STEP_DFE_STAGE_0_MASK      0x0000000Fu
#define JJ_DSP_STEP_DFE_STAGE_1_SHIFT     4u
#define JJ_DSP_STEP_DFE_STAGE_1_MASK      0x000000F0u
#define JJ_DSP_STEP_DFE_STAGE_2_SHIFT     8u
#define JJ_DSP_STEP_DFE_STAGE_2_MASK      0x00000F00u
#define JJ_DSP_STEP_DFE_DATA_SHIFT        12u
#define JJ_DSP_STEP_DFE_DATA_MASK         0x0000F000u

#define JJ_DSP_STEP_DC_RESET              0x00000000u
#define JJ_DSP_STEP_DC_STAGE_0_SHIFT      0u
#define JJ_DSP_STEP_DC_STAGE_0_MASK       0x0000000Fu
#define JJ_DSP_STEP_DC_STAGE_1_SHIFT      4u
#define JJ_DSP_STEP_DC_STAGE_1_MASK       0x000000F0u
#define JJ_DSP_STEP_DC_STAGE_2_SHIFT      8u
#define JJ_DSP_STEP_DC_STAGE_2_MASK       0x00000F00u
#define JJ_DSP_STEP_DC_DATA_SHIFT         12u
#define JJ_DSP_STEP_DC_DATA_MASK          0x0000F000u

#define JJ_DSP_LEAK_RESET                 0x001E0000u
#define JJ_DSP_LEAK_FFE_SHIFT             0u
#define JJ_DSP_LEAK_FFE_MASK              0x0000000Fu
#define JJ_DSP_LEAK_GAIN_SHIFT            4u
#define JJ_DSP_LEAK_GAIN_MASK             0x000000F0u
#define JJ_DSP_LEAK_DFE_OFFSET_SHIFT      16u
#define JJ_DSP_LEAK_DFE_OFFSET_MASK       0x000F0000u
#define JJ_DSP_LEAK_DFE_LEAK_EN_SHIFT     20u
#define JJ_DSP_LEAK_DFE_LEAK_EN_MASK      0x00100000u

/* -----------------------------------------------------------------------------
 * Live status
 * ----------------------------------------------------------------------------- */

#define JJ_DSP_OVL_FLAGS_PAIR_SHIFT       0u
#define JJ_DSP_OVL_FLAGS_PAIR_MASK        0x0000000Fu

#define JJ_DSP_OVL_EVENTS_COUNT_SHIFT     0u
#define JJ_DSP_OVL_EVENTS_COUNT_MASK      0x0000FFFFu

#define JJ_DSP_GAIN_CODE_CODE_0_SHIFT     0u
#define JJ_DSP_GAIN_CODE_CODE_0_MASK      0x0000001Fu
#define JJ_DSP_GAIN_CODE_CODE_1_SHIFT     8u
#define JJ_DSP_GAIN_CODE_CODE_1_MASK      0x00001F00u
#define JJ_DSP_GAIN_CODE_CODE_2_SHIFT     16u
#define JJ_DSP_GAIN_CODE_CODE_2_MASK      0x001F0000u
#define JJ_DSP_GAIN_CODE_CODE_3_SHIFT     24u
#define JJ_DSP_GAIN_CODE_CODE_3_MASK      0x1F000000u

#define JJ_DSP_PHASE_CODE_VALUE_SHIFT     0u
#define JJ_DSP_PHASE_CODE_VALUE_MASK      0x0000007Fu

#define JJ_DSP_PATH_BREAKS_COUNT_SHIFT    0u
#define JJ_DSP_PATH_BREAKS_COUNT_MASK     0x0000FFFFu

#define JJ_DSP_ADAPT_STATUS_STAGE_SHIFT   0u
#define JJ_DSP_ADAPT_STATUS_STAGE_MASK    0x00000003u
#define JJ_DSP_ADAPT_STATUS_STAGE_DATA    3u
#define JJ_DSP_ADAPT_STATUS_REF_LOCKED_SHIFT 2u
#define JJ_DSP_ADAPT_STATUS_REF_LOCKED_MASK 0x00000004u

/* -----------------------------------------------------------------------------
 * Timing loop, sequencer and deskew search
 * ----------------------------------------------------------------------------- */

#define JJ_DSP_TIMING_CFG_RESET           0x20102739u
#define JJ_DSP_TIMING_CFG_KP_ACQ_SHIFT    0u
#define JJ_DSP_TIMING_CFG_KP_ACQ_MASK     0x0000000Fu
#define JJ_DSP_TIMING_CFG_KI_ACQ_SHIFT    4u
#define JJ_DSP_TIMING_CFG_KI_ACQ_MASK     0x000000F0u
#define JJ_DSP_TIMING_CFG_KP_TRK_SHIFT    8u
#define JJ_DSP_TIMING_CFG_KP_TRK_MASK     0x00000F00u
#define JJ_DSP_TIMING_CFG_KI_TRK_SHIFT    12u
#define JJ_DSP_TIMING_CFG_KI_TRK_MASK     0x0000F000u
#define JJ_DSP_TIMING_CFG_RHO_SHIFT       16u
#define JJ_DSP_TIMING_CFG_RHO_MASK        0x00FF0000u
#define JJ_DSP_TIMING_CFG_GEAR_TIME_SHIFT 24u
#define JJ_DSP_TIMING_CFG_GEAR_TIME_MASK  0xFF000000u

#define JJ_DSP_SEQ_CFG_RESET              0x0010443Au
#define JJ_DSP_SEQ_CFG_MSE_WIN_LOG2_SHIFT 0u
#define JJ_DSP_SEQ_CFG_MSE_WIN_LOG2_MASK  0x0000000Fu
#define JJ_DSP_SEQ_CFG_OVL_PERSIST_SHIFT  4u
#define JJ_DSP_SEQ_CFG_OVL_PERSIST_MASK   0x000000F0u
#define JJ_DSP_SEQ_CFG_OVL_STEPS_SHIFT    8u
#define JJ_DSP_SEQ_CFG_OVL_STEPS_MASK     0x00000F00u
#define JJ_DSP_SEQ_CFG_RETRAIN_WINDOWS_SHIFT 12u
#define JJ_DSP_SEQ_CFG_RETRAIN_WINDOWS_MASK 0x0000F000u
#define JJ_DSP_SEQ_CFG_DATA_COUNT_SHIFT   16u
#define JJ_DSP_SEQ_CFG_DATA_COUNT_MASK    0x00FF0000u
#define JJ_DSP_SEQ_CFG_MAP_OVR_SHIFT      24u
#define JJ_DSP_SEQ_CFG_MAP_OVR_MASK       0x01000000u

#define JJ_DSP_SEQ_TIMEOUT0_RESET         0x1080FF20u
#define JJ_DSP_SEQ_TIMEOUT0_GAIN_SHIFT    0u
#define JJ_DSP_SEQ_TIMEOUT0_GAIN_MASK     0x000000FFu
#define JJ_DSP_SEQ_TIMEOUT0_ECHO_SHIFT    8u
#define JJ_DSP_SEQ_TIMEOUT0_ECHO_MASK     0x0000FF00u
#define JJ_DSP_SEQ_TIMEOUT0_TIMING_SHIFT  16u
#define JJ_DSP_SEQ_TIMEOUT0_TIMING_MASK   0x00FF0000u
#define JJ_DSP_SEQ_TIMEOUT0_ALIGN_SHIFT   24u
#define JJ_DSP_SEQ_TIMEOUT0_ALIGN_MASK    0xFF000000u

#define JJ_DSP_SEQ_TIMEOUT1_RESET         0x078080E0u
#define JJ_DSP_SEQ_TIMEOUT1_REFERENCE_SHIFT 0u
#define JJ_DSP_SEQ_TIMEOUT1_REFERENCE_MASK 0x000000FFu
#define JJ_DSP_SEQ_TIMEOUT1_DECISION_SHIFT 8u
#define JJ_DSP_SEQ_TIMEOUT1_DECISION_MASK 0x0000FF00u
#define JJ_DSP_SEQ_TIMEOUT1_ATTEMPT_SHIFT 16u
#define JJ_DSP_SEQ_TIMEOUT1_ATTEMPT_MASK  0xFFFF0000u

#define JJ_DSP_SEQ_DWELL_RESET            0x10080470u
#define JJ_DSP_SEQ_DWELL_ECHO_DWELL_SHIFT 0u
#define JJ_DSP_SEQ_DWELL_ECHO_DWELL_MASK  0x000000FFu
#define JJ_DSP_SEQ_DWELL_GAIN_SETTLE_SHIFT 8u
#define JJ_DSP_SEQ_DWELL_GAIN_SETTLE_MASK 0x0000FF00u
#define JJ_DSP_SEQ_DWELL_OVL_SETTLE_SHIFT 16u
#define JJ_DSP_SEQ_DWELL_OVL_SETTLE_MASK  0x00FF0000u
#define JJ_DSP_SEQ_DWELL_HOLDOFF_SHIFT    24u
#define JJ_DSP_SEQ_DWELL_HOLDOFF_MASK     0xFF000000u

#define JJ_DSP_SEQ_THRESH0_RESET          0x028F0666u
#define JJ_DSP_SEQ_THRESH0_TIMING_SHIFT   0u
#define JJ_DSP_SEQ_THRESH0_TIMING_MASK    0x0000FFFFu
#define JJ_DSP_SEQ_THRESH0_REFERENCE_SHIFT 16u
#define JJ_DSP_SEQ_THRESH0_REFERENCE_MASK 0xFFFF0000u

#define JJ_DSP_SEQ_THRESH1_RESET          0x06661000u
#define JJ_DSP_SEQ_THRESH1_RETRAIN_SHIFT  0u
#define JJ_DSP_SEQ_THRESH1_RETRAIN_MASK   0x0000FFFFu
#define JJ_DSP_SEQ_THRESH1_SIGNAL_SHIFT   16u
#define JJ_DSP_SEQ_THRESH1_SIGNAL_MASK    0xFFFF0000u

#define JJ_DSP_SEQ_AGC_RESET              0x00000010u
#define JJ_DSP_SEQ_AGC_MASTER_TARGET_SHIFT 0u
#define JJ_DSP_SEQ_AGC_MASTER_TARGET_MASK 0x000003FFu

#define JJ_DSP_DESKEW_CFG_RESET           0x00004008u
#define JJ_DSP_DESKEW_CFG_WIN_LOG2_SHIFT  0u
#define JJ_DSP_DESKEW_CFG_WIN_LOG2_MASK   0x0000000Fu
#define JJ_DSP_DESKEW_CFG_MIN_CORR_SHIFT  8u
#define JJ_DSP_DESKEW_CFG_MIN_CORR_MASK   0x0000FF00u

/* -----------------------------------------------------------------------------
 * Monitor
 * ----------------------------------------------------------------------------- */

#define JJ_DSP_MON_CFG_RESET              0x18600830u
#define JJ_DSP_MON_CFG_IMP_LEVEL_SHIFT    0u
#define JJ_DSP_MON_CFG_IMP_LEVEL_MASK     0x000000FFu
#define JJ_DSP_MON_CFG_IMP_COUNT_SHIFT    8u
#define JJ_DSP_MON_CFG_IMP_COUNT_MASK     0x00003F00u
#define JJ_DSP_MON_CFG_IMP_LENGTH_SHIFT   16u
#define JJ_DSP_MON_CFG_IMP_LENGTH_MASK    0x00FF0000u
#define JJ_DSP_MON_CFG_PROP_RUN_SHIFT     24u
#define JJ_DSP_MON_CFG_PROP_RUN_MASK      0x0F000000u
#define JJ_DSP_MON_CFG_IMP_EN_SHIFT       28u
#define JJ_DSP_MON_CFG_IMP_EN_MASK        0x10000000u

#define JJ_DSP_MON_THRESH_RESET           0x00000800u
#define JJ_DSP_MON_THRESH_MSE_ALARM_SHIFT 0u
#define JJ_DSP_MON_THRESH_MSE_ALARM_MASK  0x0000FFFFu

#define JJ_DSP_MON_STATUS_IMP_FLAG_SHIFT  0u
#define JJ_DSP_MON_STATUS_IMP_FLAG_MASK   0x00000001u
#define JJ_DSP_MON_STATUS_HOLD_SHIFT      1u
#define JJ_DSP_MON_STATUS_HOLD_MASK       0x00000002u
#define JJ_DSP_MON_STATUS_REARMED_SHIFT   2u
#define JJ_DSP_MON_STATUS_REARMED_MASK    0x00000004u
#define JJ_DSP_MON_STATUS_ARMED_SHIFT     3u
#define JJ_DSP_MON_STATUS_ARMED_MASK      0x00000008u
#define JJ_DSP_MON_STATUS_LOS_SHIFT       4u
#define JJ_DSP_MON_STATUS_LOS_MASK        0x00000010u
#define JJ_DSP_MON_STATUS_MSE_ALARM_SHIFT 8u
#define JJ_DSP_MON_STATUS_MSE_ALARM_MASK  0x00000F00u
#define JJ_DSP_MON_STATUS_BAD_WINDOWS_SHIFT 12u
#define JJ_DSP_MON_STATUS_BAD_WINDOWS_MASK 0x0000F000u

#define JJ_DSP_MON_EVENTS_IMPULSES_SHIFT  0u
#define JJ_DSP_MON_EVENTS_IMPULSES_MASK   0x0000FFFFu
#define JJ_DSP_MON_EVENTS_PROP_RUNS_SHIFT 16u
#define JJ_DSP_MON_EVENTS_PROP_RUNS_MASK  0xFFFF0000u

#define JJ_DSP_MON_ALARMS_LINK_FAILS_SHIFT 0u
#define JJ_DSP_MON_ALARMS_LINK_FAILS_MASK 0x0000FFFFu
#define JJ_DSP_MON_ALARMS_MSE_ALARMS_SHIFT 16u
#define JJ_DSP_MON_ALARMS_MSE_ALARMS_MASK 0xFFFF0000u

/* -----------------------------------------------------------------------------
 * Sequencer and link status
 * ----------------------------------------------------------------------------- */

#define JJ_DSP_SEQ_STATUS_PHASE_SHIFT     0u
#define JJ_DSP_SEQ_STATUS_PHASE_MASK      0x00000007u
#define JJ_DSP_SEQ_STATUS_PHASE_IDLE      0u
#define JJ_DSP_SEQ_STATUS_PHASE_GAIN      1u
#define JJ_DSP_SEQ_STATUS_PHASE_ECHO      2u
#define JJ_DSP_SEQ_STATUS_PHASE_TIMING    3u
#define JJ_DSP_SEQ_STATUS_PHASE_ALIGN     4u
#define JJ_DSP_SEQ_STATUS_PHASE_REFERENCE 5u
#define JJ_DSP_SEQ_STATUS_PHASE_DECISION  6u
#define JJ_DSP_SEQ_STATUS_PHASE_TRELLIS   7u
#define JJ_DSP_SEQ_STATUS_LOC_RCVR_OK_SHIFT 3u
#define JJ_DSP_SEQ_STATUS_LOC_RCVR_OK_MASK 0x00000008u
#define JJ_DSP_SEQ_STATUS_FAIL_SHIFT      4u
#define JJ_DSP_SEQ_STATUS_FAIL_MASK       0x00000010u
#define JJ_DSP_SEQ_STATUS_FAIL_CODE_SHIFT 8u
#define JJ_DSP_SEQ_STATUS_FAIL_CODE_MASK  0x00000F00u
#define JJ_DSP_SEQ_STATUS_ATTEMPTS_SHIFT  16u
#define JJ_DSP_SEQ_STATUS_ATTEMPTS_MASK   0x00FF0000u
#define JJ_DSP_SEQ_STATUS_JOIN_SHIFT      24u
#define JJ_DSP_SEQ_STATUS_JOIN_MASK       0x01000000u
#define JJ_DSP_SEQ_STATUS_TX_READY_SHIFT  25u
#define JJ_DSP_SEQ_STATUS_TX_READY_MASK   0x02000000u

#define JJ_DSP_SEQ_COUNT_FAILURES_SHIFT   0u
#define JJ_DSP_SEQ_COUNT_FAILURES_MASK    0x0000FFFFu
#define JJ_DSP_SEQ_COUNT_RETRAINS_SHIFT   16u
#define JJ_DSP_SEQ_COUNT_RETRAINS_MASK    0xFFFF0000u

#define JJ_DSP_LINK_TIME_CLOCKS_SHIFT     0u
#define JJ_DSP_LINK_TIME_CLOCKS_MASK      0xFFFFFFFFu

#define JJ_DSP_TIMING_STATUS_FREQ_SHIFT   0u
#define JJ_DSP_TIMING_STATUS_FREQ_MASK    0x003FFFFFu

#define JJ_DSP_MSE_01_PAIR_0_SHIFT        0u
#define JJ_DSP_MSE_01_PAIR_0_MASK         0x0000FFFFu
#define JJ_DSP_MSE_01_PAIR_1_SHIFT        16u
#define JJ_DSP_MSE_01_PAIR_1_MASK         0xFFFF0000u

#define JJ_DSP_MSE_23_PAIR_2_SHIFT        0u
#define JJ_DSP_MSE_23_PAIR_2_MASK         0x0000FFFFu
#define JJ_DSP_MSE_23_PAIR_3_SHIFT        16u
#define JJ_DSP_MSE_23_PAIR_3_MASK         0xFFFF0000u

#define JJ_DSP_DESKEW_MAP_MAP_SHIFT       0u
#define JJ_DSP_DESKEW_MAP_MAP_MASK        0x00000FFFu
#define JJ_DSP_DESKEW_MAP_FOUND_SHIFT     16u
#define JJ_DSP_DESKEW_MAP_FOUND_MASK      0x00010000u
#define JJ_DSP_DESKEW_MAP_REF_SHIFT       18u
#define JJ_DSP_DESKEW_MAP_REF_MASK        0x000C0000u

#define JJ_DSP_DESKEW_SKEW_SKEW_SHIFT     0u
#define JJ_DSP_DESKEW_SKEW_SKEW_MASK      0x00007FFFu

/* -----------------------------------------------------------------------------
 * Far end and cable-length bins
 * ----------------------------------------------------------------------------- */

#define JJ_DSP_SEQ_FAREND_RESET           0x001800A0u
#define JJ_DSP_SEQ_FAREND_TX_WAIT_SHIFT   0u
#define JJ_DSP_SEQ_FAREND_TX_WAIT_MASK    0x000000FFu
#define JJ_DSP_SEQ_FAREND_PRESENCE_SHIFT  16u
#define JJ_DSP_SEQ_FAREND_PRESENCE_MASK   0x0FFF0000u

/* The threshold fields reset to the variant's preset thresholds, the force fields to 0. */
#define JJ_DSP_BIN_THRESH0_THRESH_0_SHIFT 0u
#define JJ_DSP_BIN_THRESH0_THRESH_0_MASK  0x000000FFu
#define JJ_DSP_BIN_THRESH0_THRESH_1_SHIFT 8u
#define JJ_DSP_BIN_THRESH0_THRESH_1_MASK  0x0000FF00u
#define JJ_DSP_BIN_THRESH0_THRESH_2_SHIFT 16u
#define JJ_DSP_BIN_THRESH0_THRESH_2_MASK  0x00FF0000u
#define JJ_DSP_BIN_THRESH0_THRESH_3_SHIFT 24u
#define JJ_DSP_BIN_THRESH0_THRESH_3_MASK  0xFF000000u

#define JJ_DSP_BIN_THRESH1_THRESH_4_SHIFT 0u
#define JJ_DSP_BIN_THRESH1_THRESH_4_MASK  0x000000FFu
#define JJ_DSP_BIN_THRESH1_THRESH_5_SHIFT 8u
#define JJ_DSP_BIN_THRESH1_THRESH_5_MASK  0x0000FF00u
#define JJ_DSP_BIN_THRESH1_THRESH_6_SHIFT 16u
#define JJ_DSP_BIN_THRESH1_THRESH_6_MASK  0x00FF0000u
#define JJ_DSP_BIN_THRESH1_FORCE_BIN_SHIFT 24u
#define JJ_DSP_BIN_THRESH1_FORCE_BIN_MASK 0x07000000u
#define JJ_DSP_BIN_THRESH1_FORCE_EN_SHIFT 28u
#define JJ_DSP_BIN_THRESH1_FORCE_EN_MASK  0x10000000u

#define JJ_DSP_BIN_STATUS_BIN_0_SHIFT     0u
#define JJ_DSP_BIN_STATUS_BIN_0_MASK      0x00000007u
#define JJ_DSP_BIN_STATUS_BIN_1_SHIFT     4u
#define JJ_DSP_BIN_STATUS_BIN_1_MASK      0x00000070u
#define JJ_DSP_BIN_STATUS_BIN_2_SHIFT     8u
#define JJ_DSP_BIN_STATUS_BIN_2_MASK      0x00000700u
#define JJ_DSP_BIN_STATUS_BIN_3_SHIFT     12u
#define JJ_DSP_BIN_STATUS_BIN_3_MASK      0x00007000u

#define JJ_DSP_LINE_LEVEL_LEVEL_0_SHIFT   0u
#define JJ_DSP_LINE_LEVEL_LEVEL_0_MASK    0x000000FFu
#define JJ_DSP_LINE_LEVEL_LEVEL_1_SHIFT   8u
#define JJ_DSP_LINE_LEVEL_LEVEL_1_MASK    0x0000FF00u
#define JJ_DSP_LINE_LEVEL_LEVEL_2_SHIFT   16u
#define JJ_DSP_LINE_LEVEL_LEVEL_2_MASK    0x00FF0000u
#define JJ_DSP_LINE_LEVEL_LEVEL_3_SHIFT   24u
#define JJ_DSP_LINE_LEVEL_LEVEL_3_MASK    0xFF000000u

#define JJ_DSP_OVL_MIN_COUNT_SHIFT        0u
#define JJ_DSP_OVL_MIN_COUNT_MASK         0x0000FFFFu

#define JJ_DSP_CORR_01_CORR_0_SHIFT       0u
#define JJ_DSP_CORR_01_CORR_0_MASK        0x0000FFFFu
#define JJ_DSP_CORR_01_CORR_1_SHIFT       16u
#define JJ_DSP_CORR_01_CORR_1_MASK        0xFFFF0000u

#define JJ_DSP_CORR_23_CORR_2_SHIFT       0u
#define JJ_DSP_CORR_23_CORR_2_MASK        0x0000FFFFu
#define JJ_DSP_CORR_23_CORR_3_SHIFT       16u
#define JJ_DSP_CORR_23_CORR_3_MASK        0xFFFF0000u

/* -----------------------------------------------------------------------------
 * Tracking bias and phase-class search
 * ----------------------------------------------------------------------------- */

#define JJ_DSP_TIMING_CFG1_RESET          0x00000000u
#define JJ_DSP_TIMING_CFG1_RHO_TRK_SHIFT  0u
#define JJ_DSP_TIMING_CFG1_RHO_TRK_MASK   0x000000FFu

#define JJ_DSP_SEARCH_CFG_RESET           0x08000000u
#define JJ_DSP_SEARCH_CFG_CLASS_0_SHIFT   0u
#define JJ_DSP_SEARCH_CFG_CLASS_0_MASK    0x00000007u
#define JJ_DSP_SEARCH_CFG_CLASS_1_SHIFT   4u
#define JJ_DSP_SEARCH_CFG_CLASS_1_MASK    0x00000070u
#define JJ_DSP_SEARCH_CFG_CLASS_2_SHIFT   8u
#define JJ_DSP_SEARCH_CFG_CLASS_2_MASK    0x00000700u
#define JJ_DSP_SEARCH_CFG_CLASS_3_SHIFT   12u
#define JJ_DSP_SEARCH_CFG_CLASS_3_MASK    0x00007000u
#define JJ_DSP_SEARCH_CFG_FORCE_EN_SHIFT  16u
#define JJ_DSP_SEARCH_CFG_FORCE_EN_MASK   0x000F0000u
#define JJ_DSP_SEARCH_CFG_SETTLE_SHIFT    24u
#define JJ_DSP_SEARCH_CFG_SETTLE_MASK     0xFF000000u
#define JJ_DSP_SEARCH_CFG_SETTLE_UNIT     8u

#define JJ_DSP_CLASS_STATUS_ENTRY_0_SHIFT 0u
#define JJ_DSP_CLASS_STATUS_ENTRY_0_MASK  0x0000000Fu
#define JJ_DSP_CLASS_STATUS_ENTRY_1_SHIFT 4u
#define JJ_DSP_CLASS_STATUS_ENTRY_1_MASK  0x000000F0u
#define JJ_DSP_CLASS_STATUS_ENTRY_2_SHIFT 8u
#define JJ_DSP_CLASS_STATUS_ENTRY_2_MASK  0x00000F00u
#define JJ_DSP_CLASS_STATUS_ENTRY_3_SHIFT 12u
#define JJ_DSP_CLASS_STATUS_ENTRY_3_MASK  0x0000F000u
#define JJ_DSP_CLASS_STATUS_ENTRY_LOCK    8u
#define JJ_DSP_CLASS_STATUS_SEARCH_RUNNING_SHIFT 16u
#define JJ_DSP_CLASS_STATUS_SEARCH_RUNNING_MASK 0x00010000u

/* -----------------------------------------------------------------------------
 * Coefficient window
 * ----------------------------------------------------------------------------- */

#define JJ_DSP_COEF_BASE                  0x8000u
#define JJ_DSP_COEF_LAST                  0xFFFFu
#define JJ_DSP_COEF_CLASS_SHIFT           12u
#define JJ_DSP_COEF_CLASS_MASK            0x00007000u
#define JJ_DSP_COEF_PAIR_SHIFT            10u
#define JJ_DSP_COEF_PAIR_MASK             0x00000C00u
#define JJ_DSP_COEF_TAP_SHIFT             2u
#define JJ_DSP_COEF_TAP_MASK              0x000003FCu

#define JJ_DSP_COEF_ADDR(cls, pair, tap)                                   \
  (JJ_DSP_COEF_BASE |                                                      \
   (((unsigned)(cls) << JJ_DSP_COEF_CLASS_SHIFT) & JJ_DSP_COEF_CLASS_MASK) | \
   (((unsigned)(pair) << JJ_DSP_COEF_PAIR_SHIFT) & JJ_DSP_COEF_PAIR_MASK) |  \
   (((unsigned)(tap) << JJ_DSP_COEF_TAP_SHIFT) & JJ_DSP_COEF_TAP_MASK))

/* tap field of a NEXT coefficient */
#define JJ_DSP_COEF_NEXT_TAP(path, tap)                                    \
  ((((unsigned)(path) << JJ_DSP_COEF_NEXT_PATH_SHIFT) &                    \
    JJ_DSP_COEF_NEXT_PATH_MASK) |                                          \
   ((unsigned)(tap) & JJ_DSP_COEF_NEXT_TAP_MASK))

#define JJ_DSP_COEF_FFE                   0u
#define JJ_DSP_COEF_FFE_FIRST             0u
#define JJ_DSP_COEF_FFE_LAST              15u
#define JJ_DSP_COEF_FFE_WIDTH             16u
#define JJ_DSP_COEF_FFE_SIGNED            1u
#define JJ_DSP_COEF_FFE_RESET_TAP         2u
#define JJ_DSP_COEF_FFE_RESET             8192u

#define JJ_DSP_COEF_GAIN                  1u
#define JJ_DSP_COEF_GAIN_FIRST            0u
#define JJ_DSP_COEF_GAIN_LAST             0u
#define JJ_DSP_COEF_GAIN_WIDTH            16u
#define JJ_DSP_COEF_GAIN_SIGNED           0u
#define JJ_DSP_COEF_GAIN_RESET            8192u

#define JJ_DSP_COEF_ECHO                  2u
#define JJ_DSP_COEF_ECHO_FIRST            0u
#define JJ_DSP_COEF_ECHO_LAST_EDGE        127u
#define JJ_DSP_COEF_ECHO_LAST_REACH       191u
#define JJ_DSP_COEF_ECHO_WIDTH            18u
#define JJ_DSP_COEF_ECHO_SIGNED           1u
#define JJ_DSP_COEF_ECHO_RESET            0u

#define JJ_DSP_COEF_NEXT                  3u
#define JJ_DSP_COEF_NEXT_PATH_SHIFT       6u
#define JJ_DSP_COEF_NEXT_PATH_MASK        0x000000C0u
#define JJ_DSP_COEF_NEXT_PATH_FIRST       0u
#define JJ_DSP_COEF_NEXT_PATH_LAST        2u
#define JJ_DSP_COEF_NEXT_TAP_MASK         0x0000003Fu
#define JJ_DSP_COEF_NEXT_WIDTH            18u
#define JJ_DSP_COEF_NEXT_SIGNED           1u
#define JJ_DSP_COEF_NEXT_RESET            0u

#define JJ_DSP_COEF_DFE                   4u
#define JJ_DSP_COEF_DFE_FIRST             1u
#define JJ_DSP_COEF_DFE_LAST              16u
#define JJ_DSP_COEF_DFE_WIDTH             14u
#define JJ_DSP_COEF_DFE_SIGNED            1u
#define JJ_DSP_COEF_DFE_RESET             0u

#endif /* JJ_DSP_REGS_H */
