/* ============================================================================
 * slr_regs.h : register map of the waveform and ranging processor
 * ============================================================================ */

#ifndef SLR_REGS_H
#define SLR_REGS_H

/* Release of the block that this map describes */
#define SLR_RELEASE_MAJOR                   1u
#define SLR_RELEASE_MINOR                   5u

/* Offsets are byte addresses on the AXI4-Lite port. Each field has a mask,
 * already shifted into place, and the shift of its lowest bit. */

/* ----------------------------------------------------------------------------
 * Identification and control
 * ------------------------------------------------------------------------- */

#define SLR_REG_ID                          0x000u
#define SLR_ID_VALUE                        0x534C5250u

#define SLR_REG_BUILD                       0x004u
#define SLR_BUILD_CHANNELS_MASK             0x000000FFu
#define SLR_BUILD_CHANNELS_SHIFT            0u
#define SLR_BUILD_LOG2_GATE_MASK            0x0000FF00u
#define SLR_BUILD_LOG2_GATE_SHIFT           8u
#define SLR_BUILD_MAX_SHOTS_MASK            0x00FF0000u
#define SLR_BUILD_MAX_SHOTS_SHIFT           16u
#define SLR_BUILD_SHOT_QUEUE_MASK           0xFF000000u
#define SLR_BUILD_SHOT_QUEUE_SHIFT          24u

#define SLR_REG_CTRL                        0x008u
#define SLR_CTRL_ENABLE_MASK                0x00000001u
#define SLR_CTRL_ENABLE_SHIFT               0u
#define SLR_CTRL_COMMIT_MASK                0x00000002u
#define SLR_CTRL_COMMIT_SHIFT               1u
#define SLR_CTRL_CLEAR_COUNTERS_MASK        0x00000004u
#define SLR_CTRL_CLEAR_COUNTERS_SHIFT       2u

#define SLR_REG_STATUS                      0x00Cu
#define SLR_STATUS_COMMIT_BUSY_MASK         0x00000001u
#define SLR_STATUS_COMMIT_BUSY_SHIFT        0u
#define SLR_STATUS_COMMIT_ERR_MASK          0x00000002u
#define SLR_STATUS_COMMIT_ERR_SHIFT         1u
#define SLR_STATUS_IDLE_MASK                0x00000004u
#define SLR_STATUS_IDLE_SHIFT               2u
#define SLR_STATUS_GAIN_BANK_MASK           0x00000010u
#define SLR_STATUS_GAIN_BANK_SHIFT          4u
#define SLR_STATUS_GAIN_PENDING_MASK        0x00000020u
#define SLR_STATUS_GAIN_PENDING_SHIFT       5u
#define SLR_STATUS_DECAY_BANK_MASK          0x00000040u
#define SLR_STATUS_DECAY_BANK_SHIFT         6u
#define SLR_STATUS_DECAY_PENDING_MASK       0x00000080u
#define SLR_STATUS_DECAY_PENDING_SHIFT      7u
#define SLR_STATUS_ACTIVE_GEN_MASK          0x00000F00u
#define SLR_STATUS_ACTIVE_GEN_SHIFT         8u
#define SLR_STATUS_STAGED_GEN_MASK          0x0000F000u
#define SLR_STATUS_STAGED_GEN_SHIFT         12u

#define SLR_REG_SEQ_NEXT                    0x010u
#define SLR_SEQ_NEXT_MASK                   0xFFFFFFFFu
#define SLR_SEQ_NEXT_SHIFT                  0u

/* ----------------------------------------------------------------------------
 * Placement settings
 * ------------------------------------------------------------------------- */

/* Bits at and above BUILD.CHANNELS read 0 */
#define SLR_REG_CH_ENABLE                   0x100u
#define SLR_CH_ENABLE_MASK                  0x000000FFu
#define SLR_CH_ENABLE_SHIFT                 0u

#define SLR_REG_SHOTS                       0x104u
#define SLR_SHOTS_N_MASK                    0x0000007Fu
#define SLR_SHOTS_N_SHIFT                   0u

#define SLR_REG_T0_WINDOW                   0x108u
#define SLR_T0_WINDOW_START_MASK            0x000003FFu
#define SLR_T0_WINDOW_START_SHIFT           0u
#define SLR_T0_WINDOW_LENGTH_MASK           0x03FF0000u
#define SLR_T0_WINDOW_LENGTH_SHIFT          16u

#define SLR_REG_T0_THRESHOLD                0x10Cu
#define SLR_T0_THRESHOLD_MASK               0x00000FFFu
#define SLR_T0_THRESHOLD_SHIFT              0u

#define SLR_REG_T0_NOMINAL                  0x110u
#define SLR_T0_NOMINAL_MASK                 0x0000FFFFu
#define SLR_T0_NOMINAL_SHIFT                0u

#define SLR_REG_GATE_DELAY                  0x114u
#define SLR_GATE_DELAY_MASK                 0x0000FFFFu
#define SLR_GATE_DELAY_SHIFT                0u

#define SLR_REG_DELAY_MIN                   0x118u
#define SLR_DELAY_MIN_MASK                  0x0000FFFFu
#define SLR_DELAY_MIN_SHIFT                 0u

#define SLR_REG_DELAY_MAX                   0x11Cu
#define SLR_DELAY_MAX_MASK                  0x0000FFFFu
#define SLR_DELAY_MAX_SHIFT                 0u

/* The tracking enable is a placement setting, TRACK_HOLD a processing one */
#define SLR_REG_TRACK_CTRL                  0x120u
#define SLR_TRACK_CTRL_ENABLE_MASK          0x00000001u
#define SLR_TRACK_CTRL_ENABLE_SHIFT         0u
#define SLR_TRACK_CTRL_HOLD_MASK            0x0000FF00u
#define SLR_TRACK_CTRL_HOLD_SHIFT           8u

/* ----------------------------------------------------------------------------
 * Processing settings
 * ------------------------------------------------------------------------- */

#define SLR_REG_TRACK_TARGET                0x124u
#define SLR_TRACK_TARGET_MASK               0x000FFFFFu
#define SLR_TRACK_TARGET_SHIFT              0u

#define SLR_REG_TRACK_STEP                  0x128u
#define SLR_TRACK_STEP_MASK                 0x0000FFFFu
#define SLR_TRACK_STEP_SHIFT                0u

/* Channel c from 0 to BUILD.CHANNELS - 1 */
#define SLR_REG_WEIGHT(c)                   (0x140u + 4u * (unsigned)(c))
#define SLR_WEIGHT_MASK                     0x000000FFu
#define SLR_WEIGHT_SHIFT                    0u

#define SLR_REG_COMBINE_SHIFT               0x160u
#define SLR_COMBINE_SHIFT_MASK              0x0000001Fu
#define SLR_COMBINE_SHIFT_SHIFT             0u

#define SLR_REG_NIR_GAIN                    0x164u
#define SLR_NIR_GAIN_MASK                   0x0000FFFFu
#define SLR_NIR_GAIN_SHIFT                  0u

#define SLR_REG_GAIN_STEP                   0x168u
#define SLR_GAIN_STEP_MASK                  0x00000003u
#define SLR_GAIN_STEP_SHIFT                 0u

#define SLR_REG_FILT_SHIFT                  0x16Cu
#define SLR_FILT_SHIFT_GREEN_MASK           0x0000001Fu
#define SLR_FILT_SHIFT_GREEN_SHIFT          0u
#define SLR_FILT_SHIFT_NIR_MASK             0x00001F00u
#define SLR_FILT_SHIFT_NIR_SHIFT            8u

#define SLR_REG_SURF_FACTOR                 0x170u
#define SLR_SURF_FACTOR_GREEN_MASK          0x0000FFFFu
#define SLR_SURF_FACTOR_GREEN_SHIFT         0u
#define SLR_SURF_FACTOR_NIR_MASK            0xFFFF0000u
#define SLR_SURF_FACTOR_NIR_SHIFT           16u

#define SLR_REG_SURF_WINDOW                 0x174u
#define SLR_SURF_WINDOW_MASK                0x0000003Fu
#define SLR_SURF_WINDOW_SHIFT               0u

#define SLR_REG_LANE_OFFSET                 0x178u
#define SLR_LANE_OFFSET_GREEN_MASK          0x0000FFFFu
#define SLR_LANE_OFFSET_GREEN_SHIFT         0u
#define SLR_LANE_OFFSET_NIR_MASK            0xFFFF0000u
#define SLR_LANE_OFFSET_NIR_SHIFT           16u

#define SLR_REG_BOT_BLANK                   0x180u
#define SLR_BOT_BLANK_MASK                  0x000003FFu
#define SLR_BOT_BLANK_SHIFT                 0u

#define SLR_REG_BOT_FACTOR                  0x184u
#define SLR_BOT_FACTOR_MASK                 0x0000FFFFu
#define SLR_BOT_FACTOR_SHIFT                0u

#define SLR_REG_BOT_WIDTH                   0x188u
#define SLR_BOT_WIDTH_MIN_MASK              0x0000003Fu
#define SLR_BOT_WIDTH_MIN_SHIFT             0u
#define SLR_BOT_WIDTH_MAX_MASK              0x00003F00u
#define SLR_BOT_WIDTH_MAX_SHIFT             8u

#define SLR_REG_BOT_CONF_MIN                0x18Cu
#define SLR_BOT_CONF_MIN_MASK               0x0000001Fu
#define SLR_BOT_CONF_MIN_SHIFT              0u

#define SLR_REG_SHALLOW_LIMIT               0x190u
#define SLR_SHALLOW_LIMIT_MASK              0x000000FFu
#define SLR_SHALLOW_LIMIT_SHIFT             0u

#define SLR_REG_DECAY_STEP                  0x194u
#define SLR_DECAY_STEP_MASK                 0x00000003u
#define SLR_DECAY_STEP_SHIFT                0u

#define SLR_REG_GROUP_INDEX                 0x198u
#define SLR_GROUP_INDEX_MASK                0x00FFFFFFu
#define SLR_GROUP_INDEX_SHIFT               0u

#define SLR_REG_GREEN_TAIL                  0x19Cu
#define SLR_GREEN_TAIL_WEIGHT_MASK          0x000000FFu
#define SLR_GREEN_TAIL_WEIGHT_SHIFT         0u
#define SLR_GREEN_TAIL_DISTANCE_MASK        0x001F0000u
#define SLR_GREEN_TAIL_DISTANCE_SHIFT       16u

#define SLR_REG_DECAY_MODE                  0x1A0u
#define SLR_DECAY_MODE_REF_MASK             0x00000001u
#define SLR_DECAY_MODE_REF_SHIFT            0u
#define SLR_DECAY_MODE_PHASE_MASK           0x00000002u
#define SLR_DECAY_MODE_PHASE_SHIFT          1u
#define SLR_DECAY_MODE_LEAD_MASK            0x00000300u
#define SLR_DECAY_MODE_LEAD_SHIFT           8u

/* Tap t from 0 to SLR_COEF_TAPS - 1, signed 12-bit values */
#define SLR_COEF_TAPS                       24u
#define SLR_REG_COEF_GREEN(t)               (0x200u + 4u * (unsigned)(t))
#define SLR_REG_COEF_NIR(t)                 (0x280u + 4u * (unsigned)(t))
#define SLR_COEF_MASK                       0x00000FFFu
#define SLR_COEF_SHIFT                      0u

/* ----------------------------------------------------------------------------
 * Counters
 * ------------------------------------------------------------------------- */

#define SLR_REG_CNT_TRIGGERS                0x300u
#define SLR_REG_CNT_RECORDS                 0x304u
#define SLR_REG_CNT_DROPPED                 0x308u
#define SLR_REG_CNT_OVERRUNS                0x30Cu
#define SLR_REG_CNT_T0_MISSING              0x310u
#define SLR_REG_CNT_DEFERRED                0x314u
#define SLR_REG_CNT_INVALID                 0x318u
#define SLR_REG_CNT_SKEW                    0x31Cu
#define SLR_REG_CNT_NAV_STALE               0x320u
#define SLR_REG_CNT_SATURATED               0x324u
#define SLR_CNT_MASK                        0xFFFFFFFFu
#define SLR_CNT_SHIFT                       0u

/* ----------------------------------------------------------------------------
 * Table windows
 * ------------------------------------------------------------------------- */

/* Word a holds entries 2a (bits 15:0) and 2a + 1 (bits 31:16). Only full
 * words are written (WSTRB 1111). */
#define SLR_TABLE_WORDS                     512u
#define SLR_REG_GAIN_TABLE(a)               (0x1000u + 4u * (unsigned)(a))
#define SLR_REG_DECAY_TABLE(a)              (0x1800u + 4u * (unsigned)(a))
#define SLR_TABLE_ENTRY_EVEN_MASK           0x0000FFFFu
#define SLR_TABLE_ENTRY_EVEN_SHIFT          0u
#define SLR_TABLE_ENTRY_ODD_MASK            0xFFFF0000u
#define SLR_TABLE_ENTRY_ODD_SHIFT           16u

#endif /* SLR_REGS_H */
