// Residual export books and their measurement
#include "tb_export.h"

#include <cstdio>
#include <map>
#include <string>
#include <vector>

namespace tb {
namespace exports {

namespace {

using bw::RecordFields;

constexpr uint32_t kNoIndicatives = 0xFFFFFFFFu;
constexpr size_t kGapsShown = 40;
constexpr uint64_t kWaitLimit = 2000000;

int instrument_of(const bw::Msg& m) { return m[4] | (m[5] << 8); }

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
void print_gaps(Harness& h, const std::vector<Harness::Seen>& sent, size_t low, size_t high,
                size_t long_shown) {
  std::string pattern;
  std::string long_gaps;
  size_t long_count = 0;
  std::map<uint64_t, size_t> histogram;
  for (size_t k = low + 1; k <= high; ++k) {
    uint64_t gap = sent[k].cycle - sent[k - 1].cycle;
    ++histogram[gap];
    if (k - low <= kGapsShown) pattern += " " + std::to_string(gap);
    if (gap > kMessageCycles && ++long_count <= long_shown)
      long_gaps += "\n    message " + std::to_string(k) + ", gap " + std::to_string(gap) + ": " +
                   label_of(sent[k - 1].msg) + ", then " + label_of(sent[k].msg);
  }
  std::string counts;
  for (auto& entry : histogram)
    counts += " " + std::to_string(entry.first) + ":" + std::to_string(entry.second);
  h.note("  gaps from message " + std::to_string(low) + ":" + pattern + " ...");
  h.note("  gap counts (cycles:messages):" + counts);
  h.note("  first long gaps:" + (long_gaps.empty() ? std::string(" none") : long_gaps));
}

}  // namespace

bool is_iceberg(const Order& o) { return o.disp != 0 && o.disp < o.qty; }

// Orders of this many a level, buys from 900 down and sells from 1,100 up, added
// level by level with the two sides alternating
Book level_book(const std::string& name, int orders, int per_level, int kind) {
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

// Give the orders of the book the classes in rotation
void rotate_classes(Book& book, const std::vector<int>& classes) {
  for (size_t k = 0; k < book.orders.size(); ++k) book.orders[k].order_class = classes[k % classes.size()];
}

Figures run_book(Harness& h, const Book& book, const GapReport& report) {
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
  if (f.fills > 0 && book.messages > 0)
    h.check(f.messages == book.messages, book.name + ": " + std::to_string(f.messages) +
                                             " export messages, expected " + std::to_string(book.messages));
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
  f.span = span;
  f.due = due;
  f.met = span <= due;
  char text[400];
  std::snprintf(text, sizeof text,
                "%s: %zu fills; %zu residual orders, %zu iceberg second messages, %zu expiries; one export message "
                "every %.3f cycles sustained, %.3f overall (target 2); middle span %llu cycles against %llu owed",
                book.name.c_str(), f.fills, f.orders, f.icebergs, f.expiries, f.sustained, overall,
                (unsigned long long)span, (unsigned long long)due);
  h.note(text);
  if (!f.met) h.note(book.name + ": export rate target missed");
  if (!f.met || report.always) print_gaps(h, sent, low, high, report.long_shown);
  return f;
}

}  // namespace exports
}  // namespace tb
