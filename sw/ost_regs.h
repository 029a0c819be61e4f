#ifndef OST_REGS_H
#define OST_REGS_H

#include <stdint.h>

/* register offsets */
#define OST_ID                 0x000u
#define OST_PARAMS             0x004u
#define OST_CTRL               0x008u
#define OST_LANE_MASK          0x00Cu
#define OST_RECORD_LOG2        0x010u
#define OST_LFSR_SEED          0x014u
#define OST_ORDER_PENDING0     0x018u
#define OST_ORDER_PENDING1     0x01Cu
#define OST_ORDER_ACTIVE0      0x020u
#define OST_ORDER_ACTIVE1      0x024u
#define OST_OVR_CTRL           0x028u
#define OST_BOUNDARY_TIMEOUT   0x02Cu
#define OST_ACK_TIMEOUT        0x030u
#define OST_LIM_CLIP           0x040u
#define OST_LIM_MIN_SPAN       0x044u
#define OST_LIM_DIST           0x048u
#define OST_LIM_MIN_BIN        0x04Cu
#define OST_LIM_INL            0x050u
#define OST_LIM_CLAMP          0x054u
#define OST_LIM_TAIL           0x058u
#define OST_LIM_END            0x05Cu
#define OST_CMD                0x060u
#define OST_CMD_STATUS         0x064u
#define OST_STATUS             0x070u
#define OST_FRONT_END          0x074u
#define OST_MAP(r)             (0x080u + 4u * (uint32_t)(r))
#define OST_GENERATION         0x090u
#define OST_LANE_GEN(r)        (0x0A0u + 4u * (uint32_t)(r))
#define OST_COMMIT_INDEX_LO    0x0C0u
#define OST_COMMIT_INDEX_HI    0x0C4u
#define OST_WORD_INDEX_LO      0x0C8u
#define OST_WORD_INDEX_HI      0x0CCu
#define OST_RECORD_INDEX_LO    0x0D0u
#define OST_RECORD_INDEX_HI    0x0D4u
#define OST_ACCEPTED_LO        0x0D8u
#define OST_ACCEPTED_HI        0x0DCu
#define OST_ELIGIBLE_LO        0x0E0u
#define OST_ELIGIBLE_HI        0x0E4u
#define OST_OVERRANGE_LO       0x0E8u
#define OST_OVERRANGE_HI       0x0ECu
#define OST_IRQ_STATUS         0x0F0u
#define OST_IRQ_ENABLE         0x0F4u
#define OST_IRQ_RAW            0x0F8u
#define OST_HIST_SEL           0x100u
#define OST_TABLE_SEL          0x104u

/* windows */
#define OST_HIST_WINDOW        0x4000u
#define OST_HIST_BIN(b)        (OST_HIST_WINDOW + 4u * (uint32_t)(b))
#define OST_HIST_BINS          4096u
#define OST_TABLE_WINDOW       0x8000u
#define OST_TABLE_WORD(m)      (OST_TABLE_WINDOW + 4u * (uint32_t)(m))
#define OST_TABLE_WORDS        2048u

/* reset values */
#define OST_ID_VALUE                 0x4F535443u
#define OST_LANE_MASK_RESET          0xFFFFu
#define OST_RECORD_LOG2_RESET        32u
#define OST_LFSR_SEED_RESET          0xACE1u
#define OST_ORDER_PENDING0_RESET     0x76543210u
#define OST_ORDER_PENDING1_RESET     0xFEDCBA98u
#define OST_ACK_TIMEOUT_RESET        0x01000000u
#define OST_LIM_CLIP_RESET           0x0010u
#define OST_LIM_MIN_SPAN_RESET       256u
#define OST_LIM_DIST_RESET           0x0800u
#define OST_LIM_MIN_BIN_RESET        1u
#define OST_LIM_INL_RESET            0x0080u
#define OST_LIM_CLAMP_RESET          0x0004u
#define OST_LIM_TAIL_RESET           0x0040u
#define OST_LIM_END_RESET            0x0140u

/* PARAMS */
#define OST_PARAMS_LANES_SHIFT       0u
#define OST_PARAMS_LANES_MASK        0x000000FFu
#define OST_PARAMS_CODE_W_SHIFT      8u
#define OST_PARAMS_CODE_W_MASK       0x0000FF00u
#define OST_PARAMS_TABLES_SHIFT      16u
#define OST_PARAMS_TABLES_MASK       0x00FF0000u
#define OST_PARAMS_BIN_W_SHIFT       24u
#define OST_PARAMS_BIN_W_MASK        0x3F000000u

/* CTRL */
#define OST_CTRL_START               (1u << 0)
#define OST_CTRL_STOP                (1u << 1)
#define OST_CTRL_CONTINUOUS          (1u << 2)
#define OST_CTRL_CAL_RESET           (1u << 3)
#define OST_CTRL_MODE                (1u << 4)
#define OST_CTRL_COMMIT_POLICY       (1u << 8)

#define OST_MODE_RELATIVE            0u
#define OST_MODE_ABSOLUTE            1u
#define OST_POLICY_IMMEDIATE         0u
#define OST_POLICY_BOUNDARY          1u

/* limits on writable fields */
#define OST_RECORD_LOG2_MASK         0x3Fu
#define OST_RECORD_LOG2_MIN          10u
#define OST_RECORD_LOG2_MAX          32u
#define OST_LIM_MIN_SPAN_MASK        0x1FFFu
#define OST_TABLE_SEL_MASK           0x1Fu
#define OST_TABLE_SEL_MAX            16u
#define OST_HIST_SEL_TARGET          0u
#define OST_HIST_SEL_REFERENCE       1u

/* ORDER_PENDING and ORDER_ACTIVE, slot s in register s / 8 */
#define OST_ORDER_SHIFT(s)           (4u * ((uint32_t)(s) % 8u))
#define OST_ORDER_MASK(s)            (0xFu << OST_ORDER_SHIFT(s))

/* OVR_CTRL */
#define OST_OVR_CTRL_MODE            (1u << 0)

/* CMD */
#define OST_CMD_ORDER_APPLY          (1u << 0)
#define OST_CMD_COMMIT               (1u << 1)
#define OST_CMD_REVERT               (1u << 2)
#define OST_CMD_CANCEL               (1u << 3)
#define OST_CMD_CLAIM                (1u << 4)
#define OST_CMD_RELEASE              (1u << 5)
#define OST_CMD_DISCARD              (1u << 6)
#define OST_CMD_CURVE_CLEAR          (1u << 7)
#define OST_CMD_LANE_SHIFT           8u
#define OST_CMD_LANE_MASK            0x00000F00u
#define OST_CMD_LANE(l)              (((uint32_t)(l) << OST_CMD_LANE_SHIFT) & OST_CMD_LANE_MASK)

/* CMD_STATUS */
#define OST_CMD_STATUS_CODE_MASK     0x0000000Fu
#define OST_CMD_STATUS_REFUSED       (1u << 8)

enum ost_command_status {
  OST_COMMAND_OK = 0,
  OST_COMMAND_NOT_ALLOWED = 1,
  OST_COMMAND_BUSY = 2,
  OST_COMMAND_NOT_PERMUTATION = 3,
  OST_COMMAND_MULTIPLE = 4
};

/* STATUS */
#define OST_STATUS_SEQ_STATE_SHIFT   0u
#define OST_STATUS_SEQ_STATE_MASK    0x0000000Fu
#define OST_STATUS_LANE_SHIFT        4u
#define OST_STATUS_LANE_MASK         0x000000F0u
#define OST_STATUS_RESULT_SHIFT      8u
#define OST_STATUS_RESULT_MASK       0x00000F00u
#define OST_STATUS_SPARE_STATE_SHIFT 12u
#define OST_STATUS_SPARE_STATE_MASK  0x00007000u
#define OST_STATUS_SPARE_TABLE_SHIFT 16u
#define OST_STATUS_SPARE_TABLE_MASK  0x001F0000u
#define OST_STATUS_SPARE_LANE_SHIFT  24u
#define OST_STATUS_SPARE_LANE_MASK   0x0F000000u
#define OST_STATUS_ARMED             (1u << 28)
#define OST_STATUS_CURVE_VALID       (1u << 29)
#define OST_STATUS_INIT_BUSY         (1u << 30)
#define OST_STATUS_BUSY              (1u << 31)

enum ost_seq_state {
  OST_SEQ_IDLE = 0,
  OST_SEQ_CLEAR = 1,
  OST_SEQ_ACCUMULATE = 2,
  OST_SEQ_STATS = 3,
  OST_SEQ_CLAIM = 4,
  OST_SEQ_SOLVE = 5,
  OST_SEQ_WAIT_COMMIT = 6,
  OST_SEQ_CURVE = 7
};

enum ost_result {
  OST_RESULT_OK = 0,
  OST_RESULT_RESET_ABORT = 1,
  OST_RESULT_ACK_TIMEOUT = 2,
  OST_RESULT_CLIPPING = 3,
  OST_RESULT_AMPLITUDE_LOW = 4,
  OST_RESULT_TONE_LOCKED = 5,
  OST_RESULT_MISSING_CODE = 6,
  OST_RESULT_LOW_BIN_COUNT = 7,
  OST_RESULT_SPARE_BUSY = 8,
  OST_RESULT_NON_MONOTONIC = 9,
  OST_RESULT_INL_LIMIT = 10,
  OST_RESULT_CANCELLED = 11
};

enum ost_spare_state {
  OST_SPARE_FREE = 0,
  OST_SPARE_PREVIOUS = 1,
  OST_SPARE_BUILD = 2,
  OST_SPARE_HOST = 3,
  OST_SPARE_READY = 4,
  OST_SPARE_ARMED = 5
};

/* FRONT_END */
#define OST_FRONT_END_CAL_REQ        (1u << 0)
#define OST_FRONT_END_CAL_ACK        (1u << 1)

/* MAPr holds sub-ADC 4r + j in bits 8j + 4 to 8j */
#define OST_MAP_SHIFT(l)             (8u * ((uint32_t)(l) % 4u))
#define OST_MAP_MASK(l)              (0x1Fu << OST_MAP_SHIFT(l))

/* LANE_GENr holds sub-ADC 2r in bits 15:0 and 2r + 1 in bits 31:16 */
#define OST_LANE_GEN_SHIFT(l)        (16u * ((uint32_t)(l) % 2u))
#define OST_LANE_GEN_MASK(l)         (0xFFFFu << OST_LANE_GEN_SHIFT(l))

/* high halves */
#define OST_INDEX_HI_MASK            0x0000FFFFu
#define OST_COUNT_HI_MASK            0x00000001u

/* IRQ_STATUS, IRQ_ENABLE and IRQ_RAW */
#define OST_IRQ_CAL_DONE             (1u << 0)
#define OST_IRQ_CAL_REFUSED          (1u << 1)
#define OST_IRQ_COMMIT               (1u << 2)
#define OST_IRQ_BOUNDARY_TIMEOUT     (1u << 3)
#define OST_IRQ_CMD_REFUSED          (1u << 4)
#define OST_IRQ_ROUND_DONE           (1u << 5)
#define OST_IRQ_ALL                  0x0000003Fu

/* table words carry entry 2m in bits 15:0 and entry 2m + 1 in bits 31:16, unsigned 12.4 */
#define OST_TABLE_ENTRY_LOW(w)       ((uint16_t)((w) & 0xFFFFu))
#define OST_TABLE_ENTRY_HIGH(w)      ((uint16_t)((w) >> 16))
#define OST_ENTRY_FRACTION_BITS      4u

#endif
