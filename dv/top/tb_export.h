// Residual export books and their measurement
#pragma once
#include <cstdint>
#include <string>
#include <vector>

#include "tb_harness.h"

namespace tb {
namespace exports {

constexpr int kInstrument = 0;
constexpr int64_t kReference = 1000 * bw::kPriceScale;
constexpr int kBuy = 0;
constexpr int kSell = 1;
constexpr int kBuyTop = 900;
constexpr int kSellBottom = 1100;
constexpr uint32_t kQuantity = 10;
// Band indices of limit prices below and above the band
constexpr int kBelowBand = -60;
constexpr int kAboveBand = 2100;
constexpr uint32_t kDisplayed = 4;
// Every egress message is 32 bytes in two beats
constexpr uint64_t kMessageCycles = 2;

inline int64_t price_of(int index) { return kReference + int64_t(index - bw::kRefIndex) * kTick; }

// One order of a book, placed by band index
struct Order {
  int side = kBuy;
  int index = 0;
  uint32_t qty = kQuantity;
  uint32_t disp = 0;
  int order_class = bw::CLASS_REGULAR;
  bool market = false;
};

// Whether the book is built to trade, to stay uncrossed, or either
enum Outcome { NO_CROSS, TRADE, EITHER };

struct Book {
  std::string name;
  int kind = bw::AUCTION_OPENING;
  Outcome outcome = NO_CROSS;
  std::vector<Order> orders;
  size_t messages = 0;  // export messages of a book that trades, when its shape fixes them
};

// Figures of one book's export
struct Figures {
  size_t messages = 0;
  size_t orders = 0;
  size_t icebergs = 0;
  size_t expiries = 0;
  size_t fills = 0;
  double sustained = 0.0;
  uint64_t span = 0;
  uint64_t due = 0;
  bool met = false;
};

// How much of the gaps a run reports
struct GapReport {
  bool always = false;  // also for a book that meets the rate
  size_t long_shown = 12;
};

bool is_iceberg(const Order& o);

// Orders of this many a level, buys from 900 down and sells from 1,100 up, added
// level by level with the two sides alternating
Book level_book(const std::string& name, int orders, int per_level, int kind = bw::AUCTION_OPENING);

// Orders alone on their levels on one side only, a given number of band indices apart
Book side_book(const std::string& name, int side, int orders, int step);

// Icebergs of a displayed quantity of 4 among the orders
void make_icebergs(Book& book, int every);

// Give the orders of the book the classes in rotation
void rotate_classes(Book& book, const std::vector<int>& classes);

// Build the book, run its instrument to the hand-off and measure the export over the
// middle 80% of its messages against the cycles they owe
Figures run_book(Harness& h, const Book& book, const GapReport& report = GapReport());

}  // namespace exports
}  // namespace tb
