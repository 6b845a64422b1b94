// Phase control bus fields

#pragma once

#include <cstdint>

struct Field {
  int lsb;
  int width;
};

// Record path token
namespace tok {
constexpr Field KIND{0, 3};
constexpr Field REASON{3, 8};
constexpr Field CHANNEL{11, 5};
constexpr Field SESSION{16, 4};
constexpr Field SEQ{20, 32};
constexpr Field INSTR{52, 7};
constexpr Field SIDE{59, 1};
constexpr Field OTYPE{60, 1};
constexpr Field COID{61, 64};
constexpr Field PRICE{125, 64};
constexpr Field QTY{189, 32};
constexpr Field DISP{221, 32};
constexpr Field STAMP{253, 64};
constexpr Field PLACE{317, 2};
constexpr Field TICK{319, 11};
constexpr Field IS_CMD{330, 1};
constexpr Field CMD{331, 2};
constexpr Field CMD_RES{333, 2};
constexpr Field INSTR_RAW{335, 16};
constexpr Field KIND_RAW{351, 8};
constexpr Field SIDE_RAW{359, 1};
constexpr Field OTYPE_RAW{360, 1};
constexpr Field CLASS{361, 2};
constexpr int WORDS = 12;
}  // namespace tok

// Engine op
namespace op {
constexpr Field CODE{0, 4};
constexpr Field INSTR{4, 7};
constexpr Field SESSION{11, 4};
constexpr Field SIDE{15, 1};
constexpr Field OTYPE{16, 1};
constexpr Field PLACE{17, 2};
constexpr Field TICK{19, 11};
constexpr Field SEQ{30, 32};
constexpr Field COID{62, 64};
constexpr Field PRICE{126, 64};
constexpr Field QTY{190, 32};
constexpr Field DISP{222, 32};
constexpr Field REASON{254, 8};
constexpr Field CHANNEL{262, 5};
constexpr Field KIND{267, 3};
constexpr Field AUX{365, 64};
constexpr Field FLAGS{429, 8};
constexpr Field PHASE{437, 3};
constexpr Field CLASS{448, 2};
constexpr Field AUCTION_KIND{450, 2};
constexpr int WORDS = 15;
}  // namespace op

// Commit notice
namespace commit {
constexpr Field CODE{0, 4};
constexpr Field INSTR{4, 7};
constexpr Field FLAGS{14, 8};
constexpr Field AUX{22, 64};
constexpr int WORDS = 5;
}  // namespace commit

// Auxiliary words
namespace aux {
constexpr Field COLLAR_LO{0, 11};
constexpr Field COLLAR_HI{11, 11};
constexpr Field EXT_COUNT{22, 8};
constexpr Field EXT_MAX{30, 8};
constexpr Field EXT_STEP{38, 11};
constexpr Field INSTR_RAW{0, 16};
constexpr Field KIND_RAW{16, 8};
}  // namespace aux

enum Phase { PH_CLOSED = 0, PH_CALL = 1, PH_UNCROSS = 2, PH_EXT = 3, PH_HANDED = 4, PH_CLOSING = 5 };
enum Kind { K_ADD = 1, K_CANCEL = 2, K_MODIFY = 3, K_RESYNC = 4 };
enum Cmd { CMD_CONFIGURE = 1, CMD_OPEN = 2, CMD_CLOSE = 3 };
enum CmdRes { RES_OK = 0, RES_BAD_STATE = 1, RES_BAD_CONFIG = 2 };
enum OpCode {
  OP_ADD = 1,
  OP_CANCEL = 2,
  OP_MODIFY = 3,
  OP_REJECT = 4,
  OP_ACK = 5,
  OP_UNCROSS = 6,
  OP_DONE = 12,
  OP_STATE = 14
};
enum Reason {
  RSN_KIND = 5,
  RSN_INSTR_STATE = 15,
  RSN_HOLD_FULL = 16,
  RSN_CO_AUCTION = 23,
  RSN_IO_AUCTION = 24,
  RSN_IO_PLACE = 25
};
enum OrderClass { CLASS_REGULAR = 0, CLASS_CO = 1, CLASS_IO = 2 };
enum AuctionKind { AUCTION_OPENING = 0, AUCTION_CLOSING = 1, AUCTION_VOLATILITY = 2 };
enum Place { PLACE_IN_BAND = 0, PLACE_THROUGH = 1, PLACE_OUTSIDE = 2, PLACE_MARKET = 3 };
enum DoneFlag { DONE_PURGE = 0, DONE_EXTEND = 1 };

template <int N>
struct Bits {
  uint32_t w[N] = {};
  void set(Field f, uint64_t v) {
    for (int i = 0; i < f.width; i++) {
      int b = f.lsb + i;
      uint32_t m = 1u << (b % 32);
      if ((v >> i) & 1) w[b / 32] |= m;
      else w[b / 32] &= ~m;
    }
  }
  uint64_t get(Field f) const {
    uint64_t v = 0;
    for (int i = 0; i < f.width; i++) {
      int b = f.lsb + i;
      if ((w[b / 32] >> (b % 32)) & 1) v |= 1ull << i;
    }
    return v;
  }
  bool operator==(const Bits& o) const {
    for (int i = 0; i < N; i++)
      if (w[i] != o.w[i]) return false;
    return true;
  }
};

using OpBits = Bits<op::WORDS>;
