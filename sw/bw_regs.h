/* Bellwort-AUE register map */

#ifndef BW_REGS_H
#define BW_REGS_H

#include <stdint.h>

/* Register offsets */
#define BW_REG_ID 0x000u
#define BW_REG_VERSION 0x004u
#define BW_REG_GEOMETRY 0x008u
#define BW_REG_STATUS 0x00Cu
#define BW_REG_IRQ_RAW 0x010u
#define BW_REG_IRQ_ENABLE 0x014u
#define BW_REG_IRQ_STATUS 0x018u
#define BW_REG_STASH_THRESHOLD 0x01Cu
#define BW_REG_MAX_QUANTITY 0x020u
#define BW_REG_ORDERS_LIVE 0x024u
#define BW_REG_LEVELS_LIVE 0x028u
#define BW_REG_STASH_USE 0x02Cu
#define BW_REG_HOLD_USE 0x030u
#define BW_REG_QUARANTINE 0x034u
#define BW_REG_IND_PUBLISHED 0x038u
#define BW_REG_IND_ABANDONED 0x03Cu
#define BW_REG_CMD 0x040u
#define BW_REG_CMD_STATUS 0x044u
#define BW_REG_PHASE_SELECT 0x048u
#define BW_REG_PHASE 0x04Cu
#define BW_REG_TIER_COUNT 0x080u
#define BW_REG_LOT_SIZE 0x084u
#define BW_REG_LOT_RECIP_LO 0x088u
#define BW_REG_LOT_RECIP_HI 0x08Cu
#define BW_REG_REF_PRICE_LO 0x090u
#define BW_REG_REF_PRICE_HI 0x094u
#define BW_REG_MAX_PRICE_LO 0x098u
#define BW_REG_MAX_PRICE_HI 0x09Cu
#define BW_REG_COLLAR 0x0A0u
#define BW_REG_EXTENSION 0x0A4u
#define BW_REG_EXT_DURATION_LO 0x0A8u
#define BW_REG_EXT_DURATION_HI 0x0ACu
#define BW_REG_END_LO 0x0B0u
#define BW_REG_END_HI 0x0B4u
#define BW_REG_RANDOM_WINDOW_LO 0x0B8u
#define BW_REG_RANDOM_WINDOW_HI 0x0BCu
#define BW_REG_RANDOM_SEED 0x0C0u
#define BW_REG_IND_INTERVAL 0x0C4u
#define BW_REG_AUCTION_KIND 0x0C8u

/* Tier t registers */
#define BW_TIERS 4u
#define BW_REG_TIER_STRIDE 0x20u
#define BW_REG_TIER_LOWER_LO(t) (0x100u + BW_REG_TIER_STRIDE * (t))
#define BW_REG_TIER_LOWER_HI(t) (0x104u + BW_REG_TIER_STRIDE * (t))
#define BW_REG_TIER_TICK_SIZE(t) (0x108u + BW_REG_TIER_STRIDE * (t))
#define BW_REG_TIER_RECIP_LO(t) (0x10Cu + BW_REG_TIER_STRIDE * (t))
#define BW_REG_TIER_RECIP_HI(t) (0x110u + BW_REG_TIER_STRIDE * (t))
#define BW_REG_TIER_BASE_LO(t) (0x114u + BW_REG_TIER_STRIDE * (t))
#define BW_REG_TIER_BASE_HI(t) (0x118u + BW_REG_TIER_STRIDE * (t))

/* Reject counter of reason r, 1 to 25 */
#define BW_REG_REJECT_COUNT(r) (0x200u + 4u * (r))

/* Fixed values */
#define BW_ID_VALUE 0x42574155u
#define BW_VERSION_VALUE 0x00010004u

/* VERSION fields */
#define BW_VERSION_MINOR_SHIFT 0u
#define BW_VERSION_MINOR_MASK 0x0000FFFFu
#define BW_VERSION_MAJOR_SHIFT 16u
#define BW_VERSION_MAJOR_MASK 0xFFFF0000u

/* GEOMETRY fields */
#define BW_GEOMETRY_INSTRUMENTS_SHIFT 0u
#define BW_GEOMETRY_INSTRUMENTS_MASK 0x0000FFFFu
#define BW_GEOMETRY_ORDERS_LOG2_SHIFT 16u
#define BW_GEOMETRY_ORDERS_LOG2_MASK 0x00FF0000u
#define BW_GEOMETRY_LEVELS_LOG2_SHIFT 24u
#define BW_GEOMETRY_LEVELS_LOG2_MASK 0xFF000000u

/* STATUS bits */
#define BW_STATUS_INIT_DONE 0x1u
#define BW_STATUS_CMD_IN_FLIGHT 0x2u

/* Interrupt bits of IRQ_RAW, IRQ_ENABLE and IRQ_STATUS */
#define BW_IRQ_HOLD_OVERFLOW (1u << 0)
#define BW_IRQ_STASH_HIGH (1u << 1)
#define BW_IRQ_TABLE_FULL (1u << 2)
#define BW_IRQ_QUARANTINE (1u << 3)
#define BW_IRQ_CONFIG_ERROR (1u << 4)
#define BW_IRQ_COUNTER_WRAP (1u << 5)
#define BW_IRQ_COMMAND_DONE (1u << 6)
#define BW_IRQ_ALL 0x7Fu

/* STASH_THRESHOLD and STASH_USE fields */
#define BW_STASH_THRESHOLD_MASK 0xFu
#define BW_STASH_THRESHOLD_RESET 6u
#define BW_STASH_USE_OID_SHIFT 0u
#define BW_STASH_USE_OID_MASK 0x0000000Fu
#define BW_STASH_USE_LVL_SHIFT 8u
#define BW_STASH_USE_LVL_MASK 0x00000F00u

/* MAX_QUANTITY reset value */
#define BW_MAX_QUANTITY_RESET 1000000000u

/* HOLD_USE fields */
#define BW_HOLD_USE_NOW_SHIFT 0u
#define BW_HOLD_USE_NOW_MASK 0x000001FFu
#define BW_HOLD_USE_HIGH_SHIFT 16u
#define BW_HOLD_USE_HIGH_MASK 0x01FF0000u

/* CMD fields */
#define BW_CMD_INSTRUMENT_SHIFT 0u
#define BW_CMD_INSTRUMENT_MASK 0x0000007Fu
#define BW_CMD_CODE_SHIFT 8u
#define BW_CMD_CODE_MASK 0x00000300u

/* Commands */
#define BW_CMD_CONFIGURE 1u
#define BW_CMD_OPEN 2u
#define BW_CMD_CLOSE 3u

/* CMD_STATUS fields and results */
#define BW_CMD_STATUS_RESULT_SHIFT 0u
#define BW_CMD_STATUS_RESULT_MASK 0x00000003u
#define BW_CMD_STATUS_INSTRUMENT_SHIFT 8u
#define BW_CMD_STATUS_INSTRUMENT_MASK 0x00007F00u
#define BW_CMD_STATUS_DONE_ONCE 0x00010000u
#define BW_CMD_RESULT_OK 0u
#define BW_CMD_RESULT_BAD_STATE 1u
#define BW_CMD_RESULT_BAD_CONFIG 2u

/* PHASE_SELECT and PHASE fields */
#define BW_PHASE_SELECT_MASK 0x7Fu
#define BW_PHASE_VALUE_SHIFT 0u
#define BW_PHASE_VALUE_MASK 0x00000007u
#define BW_PHASE_CMD_IN_FLIGHT 0x00000010u
#define BW_PHASE_EXT_COUNT_SHIFT 8u
#define BW_PHASE_EXT_COUNT_MASK 0x0000FF00u
#define BW_PHASE_KIND_SHIFT 16u
#define BW_PHASE_KIND_MASK 0x00030000u

/* Phases */
#define BW_PHASE_CLOSED 0u
#define BW_PHASE_CALL 1u
#define BW_PHASE_UNCROSS 2u
#define BW_PHASE_EXTENSION 3u
#define BW_PHASE_HANDED_OFF 4u
#define BW_PHASE_CLOSING 5u

/* AUCTION_KIND field and auction kinds, also in PHASE and byte 24 of a state message */
#define BW_AUCTION_KIND_MASK 0x3u
#define BW_AUCTION_OPENING 0u
#define BW_AUCTION_CLOSING 1u
#define BW_AUCTION_VOLATILITY 2u
#define BW_STATE_KIND_BYTE 24u

/* Staging fields */
#define BW_TIER_COUNT_MASK 0x7u
#define BW_LOT_RECIP_HI_MASK 0x1u
#define BW_TIER_RECIP_HI_MASK 0x1FFu
#define BW_TIER_BASE_HI_MASK 0x3FFu
#define BW_COLLAR_LOW_SHIFT 0u
#define BW_COLLAR_LOW_MASK 0x000007FFu
#define BW_COLLAR_HIGH_SHIFT 16u
#define BW_COLLAR_HIGH_MASK 0x07FF0000u
#define BW_EXTENSION_STEP_SHIFT 0u
#define BW_EXTENSION_STEP_MASK 0x000007FFu
#define BW_EXTENSION_MAX_SHIFT 16u
#define BW_EXTENSION_MAX_MASK 0x00FF0000u
#define BW_RANDOM_WINDOW_HI_MASK 0xFFu
#define BW_REF_INDEX 1024u
#define BW_TICK_RECIP_SHIFT 40u
#define BW_LOT_RECIP_SHIFT 32u

/* Reject reasons */
#define BW_RSN_MAC_ERROR 1u
#define BW_RSN_FRAME_LENGTH 2u
#define BW_RSN_CRC 3u
#define BW_RSN_SESSION_RANGE 4u
#define BW_RSN_KIND 5u
#define BW_RSN_QUARANTINED 6u
#define BW_RSN_SEQ_GAP 7u
#define BW_RSN_SEQ_REPLAY 8u
#define BW_RSN_FIELD 9u
#define BW_RSN_INSTR_RANGE 10u
#define BW_RSN_QUANTITY 11u
#define BW_RSN_PRICE_RANGE 12u
#define BW_RSN_OFF_TICK 13u
#define BW_RSN_LOT_SIZE 14u
#define BW_RSN_INSTR_STATE 15u
#define BW_RSN_HOLD_FULL 16u
#define BW_RSN_MODIFY_CHANGE 17u
#define BW_RSN_DUPLICATE_ID 18u
#define BW_RSN_UNKNOWN_ID 19u
#define BW_RSN_STORE_FULL 20u
#define BW_RSN_ID_TABLE_FULL 21u
#define BW_RSN_LEVEL_TABLE_FULL 22u
#define BW_RSN_CO_AUCTION 23u
#define BW_RSN_IO_AUCTION 24u
#define BW_RSN_IO_PLACE 25u
#define BW_RSN_LAST 25u

/* Record kinds */
#define BW_KIND_ADD 1u
#define BW_KIND_CANCEL 2u
#define BW_KIND_MODIFY 3u
#define BW_KIND_RESYNC 4u

/* Order class in byte 6 of an add or modify */
#define BW_CLASS_BYTE 6u
#define BW_CLASS_REGULAR 0u
#define BW_CLASS_CO 1u
#define BW_CLASS_IO 2u

/* Egress message types */
#define BW_MSG_ACK 1u
#define BW_MSG_REJECT 2u
#define BW_MSG_EXEC 3u
#define BW_MSG_AUCTION 4u
#define BW_MSG_EXTENSION 5u
#define BW_MSG_STATE 6u
#define BW_MSG_PURGE 7u
#define BW_MSG_RESIDUAL 8u
#define BW_MSG_INDICATIVE 9u

/* Egress channels */
#define BW_CHANNEL_MARKET_DATA 16u
#define BW_CHANNEL_RESIDUAL 17u

/* Auction result flags */
#define BW_AUCTION_NO_CROSS (1u << 0)
#define BW_AUCTION_REF_PRICE (1u << 1)
#define BW_AUCTION_NO_TRADE (1u << 2)
#define BW_AUCTION_BEYOND (1u << 3)

/* Extension notice code bits */
#define BW_EXTENSION_HIGH_SIDE (1u << 0)
#define BW_EXTENSION_BEYOND (1u << 1)

/* Indicative flags */
#define BW_INDICATIVE_NO_CROSS (1u << 0)
#define BW_INDICATIVE_REF_PRICE (1u << 1)
#define BW_INDICATIVE_SELL (1u << 2)
#define BW_INDICATIVE_BEYOND (1u << 3)

/* Purge cancel codes */
#define BW_PURGE_CLOSE 0u
#define BW_PURGE_EXPIRE 1u

/* Residual order codes and the iceberg bit of byte 3 */
#define BW_RESIDUAL_ORDER 0u
#define BW_RESIDUAL_DISPLAY 1u
#define BW_RESIDUAL_ICEBERG (1u << 2)

/* Acknowledgement of a modify that kept its place: bit 0 of byte 28 */
#define BW_ACK_KEPT_PLACE 0x1u

/* Random end LFSR: Galois, shifting right */
#define BW_LFSR_MASK 0x80200003u
#define BW_LFSR_RESET 1u

/* Build a CMD word */
static inline uint32_t bw_cmd_word(uint32_t instrument, uint32_t command) {
  return ((instrument << BW_CMD_INSTRUMENT_SHIFT) & BW_CMD_INSTRUMENT_MASK) |
         ((command << BW_CMD_CODE_SHIFT) & BW_CMD_CODE_MASK);
}

#endif /* BW_REGS_H */
