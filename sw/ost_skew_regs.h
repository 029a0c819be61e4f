#ifndef OST_SKEW_REGS_H
#define OST_SKEW_REGS_H

#include <stdint.h>

/* register offsets */
#define OST_SKEW_ID                  0x000u
#define OST_SKEW_CTRL                0x004u
#define OST_SKEW_BOUNDARY_TIMEOUT    0x008u
#define OST_SKEW_BLOCK_LOG2          0x00Cu
#define OST_SKEW_LOOP_GAIN           0x010u
#define OST_SKEW_ACQ_BLOCKS          0x014u
#define OST_SKEW_CLIP_LEVELS         0x018u
#define OST_SKEW_OVR_CTRL            0x01Cu
#define OST_SKEW_LIM_CLIP            0x020u
#define OST_SKEW_LIM_ACTIVITY        0x024u
#define OST_SKEW_LIM_LOCKED          0x028u
#define OST_SKEW_LIM_NARROW          0x02Cu
#define OST_SKEW_LIM_CONVERGED       0x030u
#define OST_SKEW_CLAMP_GAIN          0x034u
#define OST_SKEW_CLAMP_DELAY         0x038u
#define OST_SKEW_CLAMP_BW            0x03Cu
#define OST_SKEW_CMD                 0x040u
#define OST_SKEW_STATUS              0x044u
#define OST_SKEW_GENERATION          0x048u
#define OST_SKEW_COMMIT_INDEX_LO     0x050u
#define OST_SKEW_COMMIT_INDEX_HI     0x054u
#define OST_SKEW_BLOCK_COUNT         0x058u
#define OST_SKEW_UPDATE_COUNT        0x05Cu
#define OST_SKEW_DISCARD_COUNT       0x060u
#define OST_SKEW_HOLD_COUNT          0x064u
#define OST_SKEW_IRQ_STATUS          0x070u
#define OST_SKEW_IRQ_ENABLE          0x074u
#define OST_SKEW_IRQ_RAW             0x078u

/* parameter set windows: gain, delay and bandwidth of slot s */
#define OST_SKEW_LIVE_WINDOW         0x400u
#define OST_SKEW_PENDING_WINDOW      0x500u
#define OST_SKEW_PREVIOUS_WINDOW     0x600u
#define OST_SKEW_GAIN(w, s)          ((w) + 0x00u + 4u * (uint32_t)(s))
#define OST_SKEW_DELAY(w, s)         ((w) + 0x40u + 4u * (uint32_t)(s))
#define OST_SKEW_BW(w, s)            ((w) + 0x80u + 4u * (uint32_t)(s))
#define OST_SKEW_PARAM_MASK          0x0000FFFFu

/* statistics window, each value 64 bits, low word first */
#define OST_SKEW_STATS_WINDOW        0x800u
#define OST_SKEW_STATS_LAG(l, s)     (OST_SKEW_STATS_WINDOW + 0x080u * (uint32_t)(l) + 8u * (uint32_t)(s))
#define OST_SKEW_STATS_SUM(s)        (OST_SKEW_STATS_WINDOW + 0x180u + 8u * (uint32_t)(s))
#define OST_SKEW_STATS_PARITY(s)     (OST_SKEW_STATS_WINDOW + 0x200u + 8u * (uint32_t)(s))
#define OST_SKEW_STATS_SENS(k)       (OST_SKEW_STATS_WINDOW + 0x280u + 8u * (uint32_t)(k))
#define OST_SKEW_STATS_CLIP_COUNT    (OST_SKEW_STATS_WINDOW + 0x2C0u)
#define OST_SKEW_STATS_WORDS         (OST_SKEW_STATS_WINDOW + 0x2C8u)
#define OST_SKEW_STATS_LAGS          3u
#define OST_SKEW_STATS_SENS_KINDS    8u

/* reset values */
#define OST_SKEW_ID_VALUE                0x4F534B57u
#define OST_SKEW_BLOCK_LOG2_RESET        16u
#define OST_SKEW_LOOP_GAIN_RESET         0x00020280u
#define OST_SKEW_ACQ_BLOCKS_RESET        64u
#define OST_SKEW_CLIP_LEVELS_RESET       0xFFF0000Fu
#define OST_SKEW_LIM_CLIP_RESET          0x0010u
#define OST_SKEW_LIM_ACTIVITY_RESET      256u
#define OST_SKEW_LIM_LOCKED_RESET        0x0500u
#define OST_SKEW_LIM_NARROW_RESET        0x051F0100u
#define OST_SKEW_LIM_CONVERGED_RESET     0x00080100u
#define OST_SKEW_CLAMP_RESET             0x7FFFu

/* CTRL */
#define OST_SKEW_CTRL_ADAPT              (1u << 0)
#define OST_SKEW_CTRL_BYPASS             (1u << 1)
#define OST_SKEW_CTRL_RESTART            (1u << 2)
#define OST_SKEW_CTRL_POLICY             (1u << 8)

#define OST_SKEW_POLICY_IMMEDIATE        0u
#define OST_SKEW_POLICY_BOUNDARY         1u

/* BLOCK_LOG2, other values are refused */
#define OST_SKEW_BLOCK_LOG2_MIN          12u
#define OST_SKEW_BLOCK_LOG2_MAX          24u

/* LOOP_GAIN, units of 1/256 */
#define OST_SKEW_LOOP_GAIN_MU_ACQ_SHIFT    0u
#define OST_SKEW_LOOP_GAIN_MU_ACQ_MASK     0x000000FFu
#define OST_SKEW_LOOP_GAIN_MU_TRACK_SHIFT  8u
#define OST_SKEW_LOOP_GAIN_MU_TRACK_MASK   0x0000FF00u
#define OST_SKEW_LOOP_GAIN_MU_BW_SHIFT     16u
#define OST_SKEW_LOOP_GAIN_MU_BW_MASK      0x00FF0000u

/* ACQ_BLOCKS */
#define OST_SKEW_ACQ_BLOCKS_MASK           0x0000FFFFu

/* CLIP_LEVELS, 12.4 */
#define OST_SKEW_CLIP_LO_SHIFT             0u
#define OST_SKEW_CLIP_LO_MASK              0x0000FFFFu
#define OST_SKEW_CLIP_HI_SHIFT             16u
#define OST_SKEW_CLIP_HI_MASK              0xFFFF0000u

/* OVR_CTRL */
#define OST_SKEW_OVR_CTRL_POSITION_SHIFT   0u
#define OST_SKEW_OVR_CTRL_POSITION_MASK    0x000000FFu
#define OST_SKEW_OVR_CTRL_ENABLE           (1u << 8)

/* LIM_CLIP (units of 2^-16), LIM_LOCKED and LIM_NARROW */
#define OST_SKEW_LIM_MASK                  0x0000FFFFu

/* LIM_NARROW, both fields in units of 2^-16 */
#define OST_SKEW_LIM_NARROW_LIMIT_SHIFT    0u
#define OST_SKEW_LIM_NARROW_LIMIT_MASK     0x0000FFFFu
#define OST_SKEW_LIM_NARROW_REGULAR_SHIFT  16u
#define OST_SKEW_LIM_NARROW_REGULAR_MASK   0xFFFF0000u

/* LIM_CONVERGED */
#define OST_SKEW_LIM_CONVERGED_LIMIT_SHIFT  0u
#define OST_SKEW_LIM_CONVERGED_LIMIT_MASK   0x0000FFFFu
#define OST_SKEW_LIM_CONVERGED_BLOCKS_SHIFT 16u
#define OST_SKEW_LIM_CONVERGED_BLOCKS_MASK  0x00FF0000u

/* CLAMP_GAIN, CLAMP_DELAY and CLAMP_BW */
#define OST_SKEW_CLAMP_MASK                0x0000FFFFu

/* CMD, one bit a write */
#define OST_SKEW_CMD_COMMIT                (1u << 0)
#define OST_SKEW_CMD_REVERT                (1u << 1)
#define OST_SKEW_CMD_CANCEL                (1u << 2)

/* STATUS */
#define OST_SKEW_STATUS_ADAPTING           (1u << 0)
#define OST_SKEW_STATUS_ARMED              (1u << 1)
#define OST_SKEW_STATUS_UPDATE_BUSY        (1u << 2)
#define OST_SKEW_STATUS_CONVERGED          (1u << 3)
#define OST_SKEW_STATUS_CLAMPED            (1u << 4)
#define OST_SKEW_STATUS_ACQUISITION        (1u << 5)
#define OST_SKEW_STATUS_LAST_CODE_SHIFT    8u
#define OST_SKEW_STATUS_LAST_CODE_MASK     0x00000700u
#define OST_SKEW_STATUS_CMD_CODE_SHIFT     12u
#define OST_SKEW_STATUS_CMD_CODE_MASK      0x00003000u

enum ost_skew_block_code {
  OST_SKEW_CODE_NONE = 0,
  OST_SKEW_CODE_UPDATED = 1,
  OST_SKEW_CODE_NARROWBAND = 2,
  OST_SKEW_CODE_DISCARDED = 3,
  OST_SKEW_CODE_CLIPPING = 4,
  OST_SKEW_CODE_LOW_ACTIVITY = 5,
  OST_SKEW_CODE_LOCKED = 6
};

enum ost_skew_cmd_code {
  OST_SKEW_CMD_OK = 0,
  OST_SKEW_CMD_ARMED = 1,
  OST_SKEW_CMD_NOT_ARMED = 2,
  OST_SKEW_CMD_MULTIPLE = 3
};

/* GENERATION and COMMIT_INDEX_HI */
#define OST_SKEW_GENERATION_MASK           0x0000FFFFu
#define OST_SKEW_COMMIT_INDEX_HI_MASK      0x0000FFFFu

/* IRQ_STATUS, IRQ_ENABLE and IRQ_RAW */
#define OST_SKEW_IRQ_BLOCK_DONE            (1u << 0)
#define OST_SKEW_IRQ_UPDATE                (1u << 1)
#define OST_SKEW_IRQ_COMMIT                (1u << 2)
#define OST_SKEW_IRQ_BOUNDARY_TIMEOUT      (1u << 3)
#define OST_SKEW_IRQ_CMD_REFUSED           (1u << 4)
#define OST_SKEW_IRQ_HOLD                  (1u << 5)
#define OST_SKEW_IRQ_CONVERGED             (1u << 6)
#define OST_SKEW_IRQ_CLAMP                 (1u << 7)
#define OST_SKEW_IRQ_ALL                   0x000000FFu

#endif
