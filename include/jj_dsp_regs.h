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

#define JJ_DSP_CTRL_RESET                 0x00000000u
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

/* -----------------------------------------------------------------------------
 * COMMIT, STATUS and interrupt
 * ----------------------------------------------------------------------------- */

#define JJ_DSP_COMMIT_COMMIT_SHIFT        0u
#define JJ_DSP_COMMIT_COMMIT_MASK         0x00000001u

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

#define JJ_DSP_IRQ_MASK_RESET             0x00000000u
#define JJ_DSP_IRQ_MASK_ENABLE_SHIFT      0u
#define JJ_DSP_IRQ_MASK_ENABLE_MASK       0x00000003u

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

#define JJ_DSP_AGC_CFG_RESET              0x0208A060u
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

#define JJ_DSP_STEP_FFE_RESET             0x00007864u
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

#define JJ_DSP_STEP_ECHO_RESET            0x0000ECA8u
#define JJ_DSP_STEP_ECHO_STAGE_0_SHIFT    0u
#define JJ_DSP_STEP_ECHO_STAGE_0_MASK     0x0000000Fu
#define JJ_DSP_STEP_ECHO_STAGE_1_SHIFT    4u
#define JJ_DSP_STEP_ECHO_STAGE_1_MASK     0x000000F0u
#define JJ_DSP_STEP_ECHO_STAGE_2_SHIFT    8u
#define JJ_DSP_STEP_ECHO_STAGE_2_MASK     0x00000F00u
#define JJ_DSP_STEP_ECHO_DATA_SHIFT       12u
#define JJ_DSP_STEP_ECHO_DATA_MASK        0x0000F000u

#define JJ_DSP_STEP_NEXT_RESET            0x0000ECA8u
#define JJ_DSP_STEP_NEXT_STAGE_0_SHIFT    0u
#define JJ_DSP_STEP_NEXT_STAGE_0_MASK     0x0000000Fu
#define JJ_DSP_STEP_NEXT_STAGE_1_SHIFT    4u
#define JJ_DSP_STEP_NEXT_STAGE_1_MASK     0x000000F0u
#define JJ_DSP_STEP_NEXT_STAGE_2_SHIFT    8u
#define JJ_DSP_STEP_NEXT_STAGE_2_MASK     0x00000F00u
#define JJ_DSP_STEP_NEXT_DATA_SHIFT       12u
#define JJ_DSP_STEP_NEXT_DATA_MASK        0x0000F000u

#define JJ_DSP_STEP_DFE_RESET             0x0000A975u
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

#define JJ_DSP_LEAK_RESET                 0x00010000u
#define JJ_DSP_LEAK_FFE_SHIFT             0u
#define JJ_DSP_LEAK_FFE_MASK              0x0000000Fu
#define JJ_DSP_LEAK_GAIN_SHIFT            4u
#define JJ_DSP_LEAK_GAIN_MASK             0x000000F0u
#define JJ_DSP_LEAK_ECHO_SHIFT            8u
#define JJ_DSP_LEAK_ECHO_MASK             0x00000F00u
#define JJ_DSP_LEAK_NEXT_SHIFT            12u
#define JJ_DSP_LEAK_NEXT_MASK             0x0000F000u
#define JJ_DSP_LEAK_DFE_SHIFT             16u
#define JJ_DSP_LEAK_DFE_MASK              0x000F0000u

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
