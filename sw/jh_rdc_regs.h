/* Jinghu-RDC register map */

#ifndef JH_RDC_REGS_H
#define JH_RDC_REGS_H

#include <stdint.h>

/* Register offsets */
#define JH_ID_OFFSET                 0x000u
#define JH_CTRL_OFFSET               0x004u
#define JH_STATUS_OFFSET             0x008u
#define JH_IRQ_STATUS_OFFSET         0x00Cu
#define JH_IRQ_ENABLE_OFFSET         0x010u
#define JH_FLUSH_RANGE_OFFSET        0x014u
#define JH_COMMIT_OFFSET             0x018u
#define JH_STAT_READS_OFFSET         0x020u
#define JH_STAT_FAILED_OFFSET        0x024u
#define JH_STAT_CORRECTED_OFFSET     0x028u
#define JH_STAT_OVERRUNS_OFFSET      0x02Cu
#define JH_STAT_SECDED_SINGLE_OFFSET 0x030u
#define JH_STAT_SECDED_DOUBLE_OFFSET 0x034u
#define JH_STAT_ITERATIONS_OFFSET    0x038u
#define JH_STAT_TIMING_LOST_OFFSET   0x03Cu

/* Parameter set windows */
#define JH_PSETS                     4u
#define JH_PSET_WORDS                19u
#define JH_PSET_STRIDE               0x080u
#define JH_PSET_SHADOW_BASE          0x200u
#define JH_PSET_ACTIVE_BASE          0x400u
#define JH_PSET_SHADOW_OFFSET(s, w)  (JH_PSET_SHADOW_BASE + (s) * JH_PSET_STRIDE + (w) * 4u)
#define JH_PSET_ACTIVE_OFFSET(s, w)  (JH_PSET_ACTIVE_BASE + (s) * JH_PSET_STRIDE + (w) * 4u)

/* ID */
#define JH_ID_MAGIC_SHIFT            16u
#define JH_ID_MAGIC_MASK             0xFFFF0000u
#define JH_ID_MAGIC_VALUE            0x4A48u
#define JH_ID_VERSION_SHIFT          8u
#define JH_ID_VERSION_MASK           0x0000FF00u
#define JH_ID_VERSION_VALUE          0x01u
#define JH_ID_BUILD_SHIFT            0u
#define JH_ID_BUILD_MASK             0x00000003u
#define JH_BUILD_LARGE               0u
#define JH_BUILD_SMALL               1u
#define JH_BUILD_PROOF               2u

/* CTRL */
#define JH_CTRL_READ_ENABLE_SHIFT    0u
#define JH_CTRL_READ_ENABLE_MASK     0x00000001u
#define JH_CTRL_WRITE_ENABLE_SHIFT   1u
#define JH_CTRL_WRITE_ENABLE_MASK    0x00000002u
#define JH_CTRL_SOFT_RESET_SHIFT     2u
#define JH_CTRL_SOFT_RESET_MASK      0x00000004u
#define JH_CTRL_REARM_SHIFT          3u
#define JH_CTRL_REARM_MASK           0x00000008u
#define JH_CTRL_RELEASE_HELD_SHIFT   4u
#define JH_CTRL_RELEASE_HELD_MASK    0x00000010u

/* STATUS */
#define JH_STATUS_BUSY_SHIFT         0u
#define JH_STATUS_BUSY_MASK          0x00000001u
#define JH_STATUS_ARMED_SHIFT        1u
#define JH_STATUS_ARMED_MASK         0x00000002u
#define JH_STATUS_HELD_SHIFT         2u
#define JH_STATUS_HELD_MASK          0x00000004u
#define JH_STATUS_FLUSHING_SHIFT     3u
#define JH_STATUS_FLUSHING_MASK      0x00000008u

/* IRQ_STATUS and IRQ_ENABLE bits, one per event */
#define JH_EV_READ_DONE              0u
#define JH_EV_READ_FAILED            1u
#define JH_EV_OVERRUN                2u
#define JH_EV_SYNC_MISSED            3u
#define JH_EV_ASPERITY               4u
#define JH_EV_WRITE_DONE             5u
#define JH_EV_UNDERRUN               6u
#define JH_EV_WRITE_ERROR            7u
#define JH_EV_FLUSHED                8u
#define JH_EV_SECDED_SINGLE          9u
#define JH_EV_SECDED_DOUBLE          10u
#define JH_EV_GATE_ERROR             11u
#define JH_EV_FORCED_STOP            12u
#define JH_EV_STALLED                13u
#define JH_EV_CORRECTED              14u
#define JH_EV_COMMIT_DONE            15u
#define JH_EV_TIMING_LOST            16u
#define JH_IRQ_MASK                  0x0001FFFFu
#define JH_IRQ_BIT(ev)               (1u << (ev))

/* FLUSH_RANGE */
#define JH_FLUSH_RANGE_FIRST_SHIFT   0u
#define JH_FLUSH_RANGE_FIRST_MASK    0x000000FFu
#define JH_FLUSH_RANGE_LAST_SHIFT    8u
#define JH_FLUSH_RANGE_LAST_MASK     0x0000FF00u
#define JH_FLUSH_RANGE_VALID_SHIFT   31u
#define JH_FLUSH_RANGE_VALID_MASK    0x80000000u

/* COMMIT */
#define JH_COMMIT_SET_SHIFT(s)       (s)
#define JH_COMMIT_MASK               0x0000000Fu

/* Parameter set word 0 */
#define JH_PSET_W0                   0u
#define JH_PSET_PREAMBLE_BITS_SHIFT  0u
#define JH_PSET_PREAMBLE_BITS_MASK   0x00000FFFu
#define JH_PSET_SPLIT_PREAMBLE_BITS_SHIFT 16u
#define JH_PSET_SPLIT_PREAMBLE_BITS_MASK  0x00FF0000u
#define JH_PSET_POSTAMBLE_BITS_SHIFT 24u
#define JH_PSET_POSTAMBLE_BITS_MASK  0xFF000000u

/* Parameter set word 1 */
#define JH_PSET_W1                   1u
#define JH_PSET_MARK_PRIMARY_SHIFT   0u
#define JH_PSET_MARK_PRIMARY_MASK    0x00FFFFFFu
#define JH_PSET_MARK_LEN_SHIFT       24u
#define JH_PSET_MARK_LEN_MASK        0x1F000000u

/* Parameter set word 2 */
#define JH_PSET_W2                   2u
#define JH_PSET_MARK_SECONDARY_SHIFT 0u
#define JH_PSET_MARK_SECONDARY_MASK  0x00FFFFFFu
#define JH_PSET_MARK_TOLERANCE_SHIFT 24u
#define JH_PSET_MARK_TOLERANCE_MASK  0x07000000u

/* Parameter set word 3 */
#define JH_PSET_W3                   3u
#define JH_PSET_SECONDARY_OFFSET_SHIFT 0u
#define JH_PSET_SECONDARY_OFFSET_MASK  0x0000FFFFu
#define JH_PSET_SEARCH_WINDOW_SHIFT  16u
#define JH_PSET_SEARCH_WINDOW_MASK   0x0FFF0000u

/* Parameter set word 4, target taps 0 to 3 */
#define JH_PSET_W4                   4u
#define JH_PSET_TARGET_SHIFT(i)      (8u * (i))
#define JH_PSET_TARGET_MASK(i)       (0x7Fu << (8u * (i)))

/* Parameter set word 5 */
#define JH_PSET_W5                   5u
#define JH_PSET_TARGET4_SHIFT        0u
#define JH_PSET_TARGET4_MASK         0x0000007Fu
#define JH_PSET_LMS_SHIFT_SHIFT      8u
#define JH_PSET_LMS_SHIFT_MASK       0x00000F00u
#define JH_PSET_GAIN_SHIFT_SHIFT     12u
#define JH_PSET_GAIN_SHIFT_MASK      0x0000F000u
#define JH_PSET_BASELINE_SHIFT_SHIFT 16u
#define JH_PSET_BASELINE_SHIFT_MASK  0x000F0000u
#define JH_PSET_PLANT_DELAY_SHIFT    20u
#define JH_PSET_PLANT_DELAY_MASK     0x00700000u
#define JH_PSET_TA_THRESHOLD_SHIFT   24u
#define JH_PSET_TA_THRESHOLD_MASK    0x3F000000u

/* Parameter set word 6 */
#define JH_PSET_W6                   6u
#define JH_PSET_TA_HOLD_SHIFT        0u
#define JH_PSET_TA_HOLD_MASK         0x000000FFu
#define JH_PSET_TIMING_KP_ACQ_SHIFT  8u
#define JH_PSET_TIMING_KP_ACQ_MASK   0x00000F00u
#define JH_PSET_TIMING_KI_ACQ_SHIFT  12u
#define JH_PSET_TIMING_KI_ACQ_MASK   0x0000F000u
#define JH_PSET_TIMING_KP_TRACK_SHIFT 16u
#define JH_PSET_TIMING_KP_TRACK_MASK  0x000F0000u
#define JH_PSET_TIMING_KI_TRACK_SHIFT 20u
#define JH_PSET_TIMING_KI_TRACK_MASK  0x00F00000u
#define JH_PSET_TA_RUN_SHIFT         24u
#define JH_PSET_TA_RUN_MASK          0x03000000u

/* Parameter set word 7 */
#define JH_PSET_W7                   7u
#define JH_PSET_VIT_A_SHIFT          0u
#define JH_PSET_VIT_A_MASK           0x0000000Fu
#define JH_PSET_VIT_B_SHIFT          4u
#define JH_PSET_VIT_B_MASK           0x000000F0u
#define JH_PSET_LONG_FILTER_OFF_SHIFT 12u
#define JH_PSET_LONG_FILTER_OFF_MASK  0x0000F000u
#define JH_PSET_MIN_SUM_OFFSET_SHIFT 16u
#define JH_PSET_MIN_SUM_OFFSET_MASK  0x00070000u
#define JH_PSET_MAX_ITERATIONS_SHIFT 20u
#define JH_PSET_MAX_ITERATIONS_MASK  0x00F00000u
#define JH_PSET_STALL_ITERATIONS_SHIFT 24u
#define JH_PSET_STALL_ITERATIONS_MASK  0x0F000000u

/* Parameter set word 8 */
#define JH_PSET_W8                   8u
#define JH_PSET_EVENT_ENABLE_SHIFT   0u
#define JH_PSET_EVENT_ENABLE_MASK    0x000000FFu
#define JH_PSET_RS_PARITY_SHIFT      8u
#define JH_PSET_RS_PARITY_MASK       0x00007F00u
#define JH_PSET_ERASE_POLICY_SHIFT   16u
#define JH_PSET_ERASE_POLICY_MASK    0x00030000u
#define JH_PSET_ERASE_CAP_SHIFT      24u
#define JH_PSET_ERASE_CAP_MASK       0x7F000000u
#define JH_ERASE_OFF                 0u
#define JH_ERASE_CHECKS              1u
#define JH_ERASE_ASPERITY            2u
#define JH_ERASE_BOTH                3u

/* Parameter set word 9, event filter biases 0 to 7 */
#define JH_PSET_W9                   9u
#define JH_PSET_EVENT_BIAS_SHIFT(i)  (4u * (i))
#define JH_PSET_EVENT_BIAS_MASK(i)   (0xFu << (4u * (i)))

/* Parameter set words 10 to 17, FIR initial taps */
#define JH_PSET_FIR_WORD(tap)        (10u + (tap) / 2u)
#define JH_PSET_FIR_SHIFT(tap)       (16u * ((tap) % 2u))
#define JH_PSET_FIR_MASK(tap)        (0x3FFu << (16u * ((tap) % 2u)))

/* Parameter set word 18, timing lock */
#define JH_PSET_W18                  18u
#define JH_PSET_TIMING_FREQ_LIMIT_SHIFT     0u
#define JH_PSET_TIMING_FREQ_LIMIT_MASK      0x00000FFFu
#define JH_PSET_TIMING_LOCK_THRESHOLD_SHIFT 16u
#define JH_PSET_TIMING_LOCK_THRESHOLD_MASK  0x00FF0000u
#define JH_PSET_TIMING_LOCK_WINDOW_SHIFT    24u
#define JH_PSET_TIMING_LOCK_WINDOW_MASK     0x0F000000u

/* Field access */
#define JH_FIELD_GET(value, name)    (((value) & name##_MASK) >> name##_SHIFT)
#define JH_FIELD_SET(value, name, field) \
  (((value) & ~name##_MASK) | (((uint32_t)(field) << name##_SHIFT) & name##_MASK))

#endif
