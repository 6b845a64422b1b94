// Residual export rate
#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "tb_harness.h"

namespace tb {

namespace {

using bw::RecordFields;

constexpr int kInstrument = 0;
constexpr uint32_t kNoIndicatives = 0xFFFFFFFFu;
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
constexpr size_t kGapsShown = 40;
constexpr size_t kLongGapsShown = 12;
constexpr uint64_t kWaitLimit = 2000000;

int instrument_of(const bw::Msg& m) { return m[4] | (m[5] << 8); }

int64_t price_of(int index) { return kReference + int64_t(index - bw::kRefIndex) * kTick; }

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
};

bool is_iceberg(const Order& o) { return o.disp != 0 && o.disp < o.qty; }

// Export messages the whole book gives when nothing trades
size_t export_messages(const Book& book) {
  size_t count = 0;
  for (const Order& o : book.orders)
    count += o.order_class == bw::CLASS_REGULAR && is_iceberg(o) ? 2 : 1;
  return count;
}

bool is_export(const bw::Msg& m) {
  return m[0] == bw::MSG_RESIDUAL || (m[0] == bw::MSG_PURGE && m[2] == bw::kPurgeExpiry);
}

// Egress cycles that the specification allows a message of the export. An order
// costs 2, an iceberg 4 over its two residual messages, and an expiry 2 also for an
// iceberg, so every export message owes the cycles of its two beats.
uint64_t owed_cycles(const bw::Msg& m) { return is_export(m) ? kMessageCycles : 0; }

// Orders of this many a level, buys from 900 down and sells from 1,100 up, added
// level by level with the two sides alternating
Book level_book(const std::string& name, int orders, int per_level, int kind = bw::AUCTION_OPENING) {
  Book book;
  book.name = name;
  book.kind = kind;
  const int levels = orders / (2 * per_level);
  for (int level = 0; level < levels; ++level) {
    for (int side = kBuy; side <= kSell; ++side) {
      for (int k = 0; k < per_level; ++k) {
        Order o;
        o.side = side;
        o.index = side == kBuy ? kBuyTop - level : kSellBottom + level;
        book.orders.push_back(o);
      }
    }
  }
  return book;
}

// Orders alone on their levels on one side only, a given number of band indices apart
Book side_book(const std::string& name, int side, int orders, int step) {
  Book book;
  book.name = name;
  for (int k = 0; k < orders; ++k) {
    Order o;
    o.side = side;
    o.index = side == kBuy ? kBuyTop - step * k : kSellBottom + step * k;
    book.orders.push_back(o);
  }
  return book;
}

// Icebergs of a displayed quantity of 4 among the orders
void make_icebergs(Book& book, int every) {
  for (size_t k = 0; k < book.orders.size(); ++k)
    if (k % size_t(every) == 0) book.orders[k].disp = kDisplayed;
}

// Give the orders of each level the classes in rotation
void rotate_classes(Book& book, const std::vector<int>& classes) {
  for (size_t k = 0; k < book.orders.size(); ++k) book.orders[k].order_class = classes[k % classes.size()];
}

// A book whose sides overlap from 1,025 to 1,030, so that it trades and leaves four
// orders on most levels of both sides
Book trading_book() {
  Book book;
  book.name = "trade, then a residual of four orders a level";
  book.outcome = TRADE;
  for (int level = 0; level < 40; ++level) {
    for (int side = kBuy; side <= kSell; ++side) {
      for (int k = 0; k < 4; ++k) {
        Order o;
        o.side = side;
        o.index = side == kBuy ? 1030 - level : 1025 + level;
        book.orders.push_back(o);
      }
    }
  }
  return book;
}

// Orders beyond the band on the side where they never execute, around a book of
// two orders a level, so that each side exports its outside queue after its levels
Book outside_book() {
  Book book = level_book("two orders a level, then 60 outside orders a side", 240, 2);
  for (int k = 0; k < 120; ++k) {
    Order o;
    o.side = k % 2;
    o.index = o.side == kBuy ? kBelowBand : kAboveBand;
    book.orders.push_back(o);
  }
  return book;
}

// Market buys that outnumber the sells, so that the buy side exports 80 market
// orders ahead of its levels after the trade
Book market_book() {
  Book book = level_book("trade, then 80 market buys ahead of two orders a level", 200, 2);
  for (auto it = book.orders.begin(); it != book.orders.end();)
    it = it->side == kSell && it->index >= kSellBottom + 10 ? book.orders.erase(it) : it + 1;
  for (int k = 0; k < 100; ++k) {
    Order o;
    o.side = kBuy;
    o.market = true;
    book.orders.push_back(o);
  }
  book.outcome = TRADE;
  return book;
}

// A book drawn from the seed: auction kind, level count and depth, gaps between
// levels, quantities, icebergs, classes, a few market, through and outside orders,
// and arrival order. The two sides may cross.
Book random_book(Harness& h) {
  Book book;
  book.kind = int(h.below(3));
  book.outcome = EITHER;
  const int buy_top = 990 + int(h.below(40));
  const int sell_bottom = 1010 + int(h.below(40));
  for (int side = kBuy; side <= kSell; ++side) {
    const int levels = 20 + int(h.below(30));
    int index = side == kBuy ? buy_top : sell_bottom;
    for (int level = 0; level < levels; ++level) {
      const int depth = 1 + int(h.below(12));
      for (int k = 0; k < depth; ++k) {
        Order o;
        o.side = side;
        o.index = index;
        o.qty = 1 + uint32_t(h.below(50));
        if (o.qty > 1 && h.uniform() < 0.2) o.disp = 1 + uint32_t(h.below(o.qty - 1));
        double u = h.uniform();
        if (book.kind == bw::AUCTION_CLOSING) o.order_class = u < 0.25 ? bw::CLASS_CO : (u < 0.5 ? bw::CLASS_IO : bw::CLASS_REGULAR);
        if (book.kind == bw::AUCTION_OPENING && u < 0.3) o.order_class = bw::CLASS_IO;
        // Place a few regular and CO orders in the market, through and outside queues
        double place = h.uniform();
        if (o.order_class != bw::CLASS_IO && place < 0.03) {
          o.market = true;
          o.disp = 0;
        } else if (o.order_class != bw::CLASS_IO && place < 0.06) {
          o.index = side == kBuy ? kAboveBand : kBelowBand;
        } else if (o.order_class != bw::CLASS_IO && place < 0.09) {
          o.index = side == kBuy ? kBelowBand : kAboveBand;
        }
        book.orders.push_back(o);
      }
      index += side == kBuy ? -1 - int(h.below(3)) : 1 + int(h.below(3));
    }
  }
  std::shuffle(book.orders.begin(), book.orders.end(), h.rng());
  static const char* const kinds[] = {"opening", "closing", "volatility"};
  book.name = std::string("random ") + kinds[book.kind] + " book of " + std::to_string(book.orders.size()) +
              " orders";
  return book;
}

// Figures of one book's export
struct Figures {
  size_t messages = 0;
  size_t orders = 0;
  size_t icebergs = 0;
  size_t expiries = 0;
  size_t fills = 0;
  double sustained = 0.0;
  bool met = false;
};

// Open the instrument for a book: configure it from closed, or reopen it after its
// last hand-off
void open_for(Harness& h, const Book& book, uint64_t end) {
  bw::InstrSetup s = bw::default_setup(kReference);
  s.ext_max = 0;
  s.auction_kind = book.kind;
  s.end = end;
  h.stage(s);
  if (h.model().phase(kInstrument) == bw::PH_CLOSED) {
    h.apb_write(bw::REG_IND_INTERVAL, kNoIndicatives);
    h.command(kInstrument, bw::CMD_CONFIGURE);
  }
  h.command(kInstrument, bw::CMD_OPEN);
  h.check(h.model().phase(kInstrument) == bw::PH_CALL, book.name + ": instrument in call");
}

// Export message as a short label: kind, side and band index
std::string label_of(const bw::Msg& m) {
  std::string text = m[0] == bw::MSG_PURGE ? "expiry" : (m[2] == 0 ? "residual" : "iceberg second");
  text += (m[3] & 1) ? " sell" : " buy";
  int64_t price = int64_t(bw::msg_u64(m, 24));
  if (m[0] == bw::MSG_RESIDUAL && m[2] == 1) return text;
  if (price == 0) return text + " market";
  return text + " at " + std::to_string((price - kReference) / kTick + bw::kRefIndex);
}

// Print the first gaps of the window, a count of each gap length, and where the
// first gaps longer than a message's cycles fall
void print_gaps(Harness& h, const std::vector<Harness::Seen>& sent, size_t low, size_t high) {
  std::string pattern;
  std::string long_gaps;
  size_t long_count = 0;
  std::map<uint64_t, size_t> histogram;
  for (size_t k = low + 1; k <= high; ++k) {
    uint64_t gap = sent[k].cycle - sent[k - 1].cycle;
    ++histogram[gap];
    if (k - low <= kGapsShown) pattern += " " + std::to_string(gap);
    if (gap > kMessageCycles && ++long_count <= kLongGapsShown)
      long_gaps += "\n    message " + std::to_string(k) + ", gap " + std::to_string(gap) + ": " +
                   label_of(sent[k - 1].msg) + ", then " + label_of(sent[k].msg);
  }
  std::string counts;
  for (auto& entry : histogram)
    counts += " " + std::to_string(entry.first) + ":" + std::to_string(entry.second);
  h.note("  gaps from message " + std::to_string(low) + ":" + pattern + " ...");
  h.note("  gap counts (cycles:messages):" + counts);
  h.note("  first long gaps:" + long_gaps);
}

Figures run_book(Harness& h, const Book& book) {
  Figures f;
  std::printf("book: %s, %zu orders\n", book.name.c_str(), book.orders.size());
  std::fflush(stdout);
  const uint64_t end = h.now() + (uint64_t(book.orders.size()) * 16 + 6000) * h.tod_step();
  open_for(h, book, end);

  // Send the book, sessions in rotation
  for (size_t k = 0; k < book.orders.size(); ++k) {
    const Order& o = book.orders[k];
    RecordFields r = add_order(h, kInstrument, int(k % bw::kSessions), o.side, price_of(o.index), o.qty, o.market,
                               o.disp);
    r.order_class = o.order_class;
    h.send_record(r);
  }
  h.drain();
  h.check(h.model().orders_live() == int(book.orders.size()), book.name + ": every order rests");
  h.check(h.now() < end, book.name + ": book built before the end");

  // Run to the hand-off
  h.clear_seen();
  const uint64_t uncrosses = h.model().uncrosses_done() + 1;
  const uint64_t start = h.cycle();
  while ((h.model().uncrosses_done() < uncrosses || h.model().pending() > 0) && !h.aborted()) {
    h.tick();
    if (h.cycle() - start > kWaitLimit) {
      h.error(book.name + ": no hand-off after " + std::to_string(kWaitLimit) + " cycles: " +
              h.model().pending_summary());
      return f;
    }
  }
  h.drain();
  h.check(h.model().phase(kInstrument) == bw::PH_HANDED_OFF, book.name + ": handed off");
  h.check(h.model().orders_live() == 0, book.name + ": handed off with an empty book");

  // Collect the export messages
  std::vector<Harness::Seen> sent;
  std::vector<uint64_t> owed;
  for (auto& s : h.seen()) {
    if (instrument_of(s.msg) != kInstrument) continue;
    if (s.msg[0] == bw::MSG_EXEC) ++f.fills;
    if (!is_export(s.msg)) continue;
    sent.push_back(s);
    owed.push_back(owed_cycles(s.msg));
    if (s.msg[0] == bw::MSG_RESIDUAL && s.msg[2] == 0) ++f.orders;
    if (s.msg[0] == bw::MSG_RESIDUAL && s.msg[2] == 1) ++f.icebergs;
    if (s.msg[0] == bw::MSG_PURGE) ++f.expiries;
  }
  f.messages = sent.size();
  if (book.outcome == NO_CROSS) h.check(f.fills == 0, book.name + ": the book does not cross");
  if (book.outcome == TRADE) h.check(f.fills > 0, book.name + ": the book trades");
  if (f.fills == 0)
    h.check(f.messages == export_messages(book), book.name + ": " + std::to_string(f.messages) +
                                                     " export messages, expected " +
                                                     std::to_string(export_messages(book)));
  if (f.messages <= 10) {
    h.error(book.name + ": too few export messages to measure (" + std::to_string(f.messages) + ")");
    return f;
  }

  // Measure over the middle 80% of the messages against the cycles they owe
  size_t low = f.messages / 10;
  size_t high = f.messages - 1 - f.messages / 10;
  uint64_t span = sent[high].cycle - sent[low].cycle;
  uint64_t due = 0;
  for (size_t k = low + 1; k <= high; ++k) due += owed[k];
  f.sustained = double(span) / double(high - low);
  double overall = double(sent.back().cycle - sent.front().cycle) / double(f.messages - 1);
  f.met = span <= due;
  char text[400];
  std::snprintf(text, sizeof text,
                "%s: %zu fills; %zu residual orders, %zu iceberg second messages, %zu expiries; one export message "
                "every %.3f cycles sustained, %.3f overall (target 2); middle span %llu cycles against %llu owed",
                book.name.c_str(), f.fills, f.orders, f.icebergs, f.expiries, f.sustained, overall,
                (unsigned long long)span, (unsigned long long)due);
  h.note(text);
  if (!f.met) {
    h.note(book.name + ": export rate target missed");
    print_gaps(h, sent, low, high);
  }
  return f;
}

void test_export_rate(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  std::vector<std::pair<std::string, Figures>> results;
  auto measure = [&](const Book& book) {
    if (h.aborted()) return;
    results.push_back({book.name, run_book(h, book)});
  };

  // Plain books of one to twelve orders a level
  measure(level_book("two orders a level", 240, 2));
  measure(level_book("one order a level", 240, 1));
  measure(level_book("three orders a level", 240, 3));
  measure(level_book("four orders a level", 240, 4));
  measure(level_book("twelve orders a level", 240, 12));

  measure(side_book("240 buys alone on their levels, no sells", kBuy, 240, 1));
  measure(side_book("240 sells alone on their levels, no buys", kSell, 240, 1));
  measure(side_book("240 buys alone on every third band index, no sells", kBuy, 240, 3));

  // Expiries alone, then expiries between residual orders
  Book io = level_book("opening auction, four IO orders a level", 240, 4);
  rotate_classes(io, {bw::CLASS_IO});
  measure(io);
  Book io_pairs = level_book("opening auction, two IO orders a level", 240, 2);
  rotate_classes(io_pairs, {bw::CLASS_IO});
  measure(io_pairs);
  Book mixed = level_book("closing auction, 600 regular, CO and IO orders on 50 prices a side", 600, 6,
                          bw::AUCTION_CLOSING);
  rotate_classes(mixed, {bw::CLASS_REGULAR, bw::CLASS_CO, bw::CLASS_IO});
  measure(mixed);

  // Icebergs, as residual orders and as expiries
  Book icebergs = level_book("two orders a level, every second one an iceberg", 240, 2);
  make_icebergs(icebergs, 2);
  measure(icebergs);
  Book expiring = level_book("closing auction, three classes a level, every second order an iceberg", 240, 3,
                             bw::AUCTION_CLOSING);
  rotate_classes(expiring, {bw::CLASS_REGULAR, bw::CLASS_CO, bw::CLASS_IO});
  make_icebergs(expiring, 2);
  measure(expiring);

  // The export part of an uncross that trades
  measure(trading_book());

  // Outside and market queues
  measure(outside_book());
  measure(market_book());

  // Books on the handles that the exports above freed, and a book drawn from the seed
  measure(level_book("two orders a level again, on freed handles", 240, 2));
  measure(level_book("twelve orders a level again, on freed handles", 240, 12));
  measure(random_book(h));

  // Check every book's figure, so that one miss does not hide the others
  std::string missed;
  std::printf("export rate by book (cycles per export message, target 2):\n");
  for (auto& entry : results) {
    std::printf("  %-78s %7.3f%s\n", entry.first.c_str(), entry.second.sustained, entry.second.met ? "" : "  missed");
    if (!entry.second.met) missed += "\n    " + entry.first;
  }
  std::fflush(stdout);
  h.check(missed.empty(), "export rate target missed by these books:" + missed);
}

}  // namespace

void add_export_rate_tests(std::map<std::string, TestFn>& registry) { registry["export_rate"] = test_export_rate; }

}  // namespace tb
