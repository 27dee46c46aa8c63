/* ============================================================================
 * slr_spad_regs.h : register map and beats of the SPAD histogrammer
 * ============================================================================ */

#ifndef SLR_SPAD_REGS_H
#define SLR_SPAD_REGS_H

/* Release of the block that this map describes */
#define SLR_SPAD_RELEASE_MAJOR                   0u
#define SLR_SPAD_RELEASE_MINOR                   1u

/* Offsets are byte addresses on the AXI4-Lite port. Each field has a mask,
 * already shifted into place, and the shift of its lowest bit. */

/* ----------------------------------------------------------------------------
 * Identification and control
 * ------------------------------------------------------------------------- */

#define SLR_SPAD_REG_ID                          0x000u
#define SLR_SPAD_ID_VALUE                        0x534C5348u

#define SLR_SPAD_REG_BUILD                       0x004u
#define SLR_SPAD_BUILD_BEAMS_MASK                0x000000FFu
#define SLR_SPAD_BUILD_BEAMS_SHIFT               0u
#define SLR_SPAD_BUILD_LOG2_BINS_MASK            0x0000FF00u
#define SLR_SPAD_BUILD_LOG2_BINS_SHIFT           8u
#define SLR_SPAD_BUILD_LOG2_SHOTS_MASK           0x00FF0000u
#define SLR_SPAD_BUILD_LOG2_SHOTS_SHIFT          16u

#define SLR_SPAD_REG_CTRL                        0x008u
#define SLR_SPAD_CTRL_ENABLE_MASK                0x00000001u
#define SLR_SPAD_CTRL_ENABLE_SHIFT               0u
#define SLR_SPAD_CTRL_COMMIT_MASK                0x00000002u
#define SLR_SPAD_CTRL_COMMIT_SHIFT               1u
#define SLR_SPAD_CTRL_CLEAR_COUNTERS_MASK        0x00000004u
#define SLR_SPAD_CTRL_CLEAR_COUNTERS_SHIFT       2u

#define SLR_SPAD_REG_STATUS                      0x00Cu
#define SLR_SPAD_STATUS_COMMIT_PENDING_MASK      0x00000001u
#define SLR_SPAD_STATUS_COMMIT_PENDING_SHIFT     0u
#define SLR_SPAD_STATUS_COMMIT_ERR_MASK          0x00000002u
#define SLR_SPAD_STATUS_COMMIT_ERR_SHIFT         1u
#define SLR_SPAD_STATUS_CLEARING_MASK            0x00000004u
#define SLR_SPAD_STATUS_CLEARING_SHIFT           2u
#define SLR_SPAD_STATUS_SHOT_OPEN_MASK           0x00000008u
#define SLR_SPAD_STATUS_SHOT_OPEN_SHIFT          3u
#define SLR_SPAD_STATUS_HIST_OPEN_MASK           0x00000010u
#define SLR_SPAD_STATUS_HIST_OPEN_SHIFT          4u
#define SLR_SPAD_STATUS_HIST_WAITING_MASK        0x00000020u
#define SLR_SPAD_STATUS_HIST_WAITING_SHIFT       5u
#define SLR_SPAD_STATUS_READOUT_BUSY_MASK        0x00000040u
#define SLR_SPAD_STATUS_READOUT_BUSY_SHIFT       6u

#define SLR_SPAD_REG_SEQ_NEXT                    0x010u

#define SLR_SPAD_REG_RELEASE                     0x014u
#define SLR_SPAD_RELEASE_MINOR_MASK              0x000000FFu
#define SLR_SPAD_RELEASE_MINOR_SHIFT             0u
#define SLR_SPAD_RELEASE_MAJOR_MASK              0x0000FF00u
#define SLR_SPAD_RELEASE_MAJOR_SHIFT             8u

/* ----------------------------------------------------------------------------
 * Settings, taken together at the first shot of a histogram after COMMIT
 * ------------------------------------------------------------------------- */

#define SLR_SPAD_REG_SHOTS                       0x100u
#define SLR_SPAD_SHOTS_MASK                      0x000007FFu
#define SLR_SPAD_SHOTS_SHIFT                     0u

#define SLR_SPAD_REG_NUM_BINS                    0x104u
#define SLR_SPAD_NUM_BINS_MASK                   0x000007FFu
#define SLR_SPAD_NUM_BINS_SHIFT                  0u

#define SLR_SPAD_REG_BIN_SHIFT                   0x108u
#define SLR_SPAD_BIN_SHIFT_MASK                  0x00000007u
#define SLR_SPAD_BIN_SHIFT_SHIFT                 0u

#define SLR_SPAD_REG_MODE                        0x10Cu
#define SLR_SPAD_MODE_MASK                       0x00000003u
#define SLR_SPAD_MODE_SHIFT                      0u
#define SLR_SPAD_MODE_RAW                        0u
#define SLR_SPAD_MODE_DEAD_TIME                  1u
#define SLR_SPAD_MODE_FIRST_PHOTON               2u

#define SLR_SPAD_REG_DEAD_BINS                   0x110u
#define SLR_SPAD_DEAD_BINS_MASK                  0x000000FFu
#define SLR_SPAD_DEAD_BINS_SHIFT                 0u

#define SLR_SPAD_REG_BEAM_MASK                   0x114u

/* GATE_START of beam b */
#define SLR_SPAD_REG_GATE_START(b)               (0x140u + 4u * (b))
#define SLR_SPAD_GATE_START_MASK                 0x0000FFFFu
#define SLR_SPAD_GATE_START_SHIFT                0u

/* ----------------------------------------------------------------------------
 * Counters, 32 bits, stopping at their largest value
 * ------------------------------------------------------------------------- */

#define SLR_SPAD_REG_CNT_SHOTS                   0x200u
#define SLR_SPAD_REG_CNT_DROPPED_SHOTS           0x204u
#define SLR_SPAD_REG_CNT_FRAMING                 0x208u
#define SLR_SPAD_REG_CNT_EVENTS_IN               0x20Cu
#define SLR_SPAD_REG_CNT_EVENTS_OUT              0x210u
#define SLR_SPAD_REG_CNT_EVENTS_NO_SHOT          0x214u
#define SLR_SPAD_REG_CNT_EVENTS_DROPPED          0x218u
#define SLR_SPAD_REG_CNT_SATURATED_BINS          0x21Cu
#define SLR_SPAD_REG_CNT_FULL_BINS               0x220u
#define SLR_SPAD_REG_CNT_HISTOGRAMS              0x224u

/* ----------------------------------------------------------------------------
 * Histogram stream: beat kinds, flags of the trailer, bin format
 * ------------------------------------------------------------------------- */

#define SLR_SPAD_BEAT_KIND_HEADER                1u
#define SLR_SPAD_BEAT_KIND_TRAILER               2u
#define SLR_SPAD_BEAT_FORMAT                     1u

#define SLR_SPAD_FLAG_SHORT                      0x01u
#define SLR_SPAD_FLAG_DROPS                      0x02u
#define SLR_SPAD_FLAG_NO_INFO                    0x04u
#define SLR_SPAD_FLAG_SATURATED                  0x08u
#define SLR_SPAD_FLAG_NEGATIVE                   0x10u
#define SLR_SPAD_FLAG_FULL                       0x20u
#define SLR_SPAD_FLAG_PREGATE_FULL               0x40u

/* Bins are UQ16.16; a saturated bin reads all ones */
#define SLR_SPAD_BIN_FRACTION_BITS               16u
#define SLR_SPAD_BIN_SATURATED                   0xFFFFFFFFu

#endif
