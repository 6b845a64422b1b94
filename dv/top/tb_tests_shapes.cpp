// Allocation rate over book shapes
#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "tb_harness.h"
#include "tb_monitor.h"

namespace tb {

namespace {

using bw::RecordFields;

constexpr int kBuy = 0;
constexpr int kSell = 1;
constexpr int kRegular = bw::CLASS_REGULAR;
constexpr int kIo = bw::CLASS_IO;
constexpr int64_t kReference = 1000 * bw::kPriceScale;
constexpr uint32_t kQty = 10;

// Limit price of a band index around the reference of 1,000.00
int64_t price_of(int index) { return kReference + int64_t(index - bw::kRefIndex) * kTick; }

int instrument_of(const bw::Msg& m) { return m[4] | (m[5] << 8); }

// Time to build a book of this many records before its end
uint64_t build_time(Harness& h, size_t records) { return (uint64_t(records) * 16 + 8000) * h.tod_step() + 40000; }

struct Order {
  int side = kBuy;
  int index = 0;
  uint32_t qty = kQty;
  uint32_t disp = 0;
  int order_class = kRegular;
};

// A book in the order its adds are sent, and its execution reports worked by hand
struct Book {
  std::string name;
  std::vector<Order> orders;
  int kind = bw::AUCTION_OPENING;
  size_t reports = 0;
  bool whole = true;
};

// Levels of the given sizes on one side, from a first band index by a fixed step
std::vector<std::vector<Order>> levels(int side, int first, int step, const std::vector<int>& sizes,
                                       int order_class = kRegular) {
  std::vector<std::vector<Order>> out;
  int index = first;
  for (int size : sizes) {
    std::vector<Order> level;
    for (int k = 0; k < size; ++k) {
      Order o;
      o.side = side;
      o.index = index;
      o.order_class = order_class;
      level.push_back(o);
    }
    out.push_back(level);
    index += step;
  }
  return out;
}

// Sizes that split a side of this many orders into levels of a repeating pattern
std::vector<int> sizes_of(int orders, const std::vector<int>& pattern) {
  std::vector<int> sizes;
  int left = orders;
  for (size_t k = 0; left > 0; ++k) {
    int size = std::min(left, pattern[k % pattern.size()]);
    sizes.push_back(size);
    left -= size;
  }
  return sizes;
}

// Send the two sides level by level, a buy level and then a sell level
void interleave(Book& book, const std::vector<std::vector<Order>>& buys, const std::vector<std::vector<Order>>& sells) {
  for (size_t k = 0; k < std::max(buys.size(), sells.size()); ++k) {
    if (k < buys.size()) book.orders.insert(book.orders.end(), buys[k].begin(), buys[k].end());
    if (k < sells.size()) book.orders.insert(book.orders.end(), sells[k].begin(), sells[k].end());
  }
}

// A book of 120 orders of 10 a side in levels of the two patterns, buys from 1,100
// down and sells from 1,000 up, that trades whole
Book paired(const std::string& name, const std::vector<int>& buy_pattern, const std::vector<int>& sell_pattern) {
  const int per_side = 120;
  Book book;
  book.name = name;
  interleave(book, levels(kBuy, 1100, -1, sizes_of(per_side, buy_pattern)),
             levels(kSell, 1000, 1, sizes_of(per_side, sell_pattern)));
  book.reports = 2 * per_side;
  return book;
}

void open_instrument(Harness& h, int instrument, int kind, uint64_t end) {
  bw::InstrSetup s = bw::default_setup(kReference);
  s.ext_max = 0;
  s.auction_kind = kind;
  s.end = end;
  if (h.model().phase(instrument) == bw::PH_HANDED_OFF) {
    h.stage(s);
    h.command(instrument, bw::CMD_OPEN);
  } else {
    h.configure_open(instrument, s);
  }
}

// Run until the model has finished one more uncross and every message has left
void wait_uncross(Harness& h, const std::string& what) {
  const uint64_t done = h.model().uncrosses_done();
  const uint64_t start = h.cycle();
  while ((h.model().uncrosses_done() == done || h.model().pending() > 0) && !h.aborted()) {
    h.tick();
    if (h.cycle() - start > 4000000) {
      h.error(what + ": uncross did not finish: " + h.model().pending_summary());
      return;
    }
  }
  h.drain();
}

// Orders of the book by client order ID
using Placed = std::map<uint64_t, Order>;

// Open, build and end one book, leaving its messages in the egress log
Placed build_and_end(Harness& h, int instrument, const Book& book) {
  Placed placed;
  const uint64_t end = h.now() + build_time(h, book.orders.size());
  open_instrument(h, instrument, book.kind, end);
  for (const Order& o : book.orders) {
    RecordFields f = add_order(h, instrument, 1 + o.side + (o.order_class == kIo ? 2 : 0), o.side,
                               price_of(o.index), o.qty, false, o.disp);
    f.order_class = o.order_class;
    placed[f.coid] = o;
    h.send_record(f);
  }
  h.drain();
  h.check(h.now() + 1000 < end, book.name + ": book built before the end");
  h.clear_seen();
  wait_uncross(h, book.name);
  return placed;
}

// The filled order of a report as its side, band index and rank in its level
std::string order_text(const bw::Msg& report, const Placed& placed) {
  auto it = placed.find(bw::msg_u64(report, 16));
  if (it == placed.end()) return "an order not of this book";
  const Order& o = it->second;
  int rank = 0;
  for (auto& kv : placed)
    if (kv.first < it->first && kv.second.side == o.side && kv.second.index == o.index &&
        kv.second.order_class == o.order_class)
      ++rank;
  char text[80];
  std::snprintf(text, sizeof text, "%s%s %d #%d", o.order_class == kIo ? "IO " : "", o.side == kBuy ? "buy" : "sell",
                o.index, rank + 1);
  return text;
}

// Gaps between reports as text, with a count of each gap and the first long ones
std::string gaps_text(const std::vector<uint64_t>& cycles, const std::vector<const bw::Msg*>& reports,
                      const Placed& placed, size_t low, size_t high) {
  std::map<uint64_t, size_t> counts;
  for (size_t k = low; k < high; ++k) ++counts[cycles[k + 1] - cycles[k]];
  std::string text = "gaps in the middle 80%:";
  for (auto& kv : counts)
    text += " " + std::to_string(kv.first) + " cycles x" + std::to_string(kv.second) + ",";
  text += "\n      first gaps:";
  for (size_t k = low; k < high && k < low + 24; ++k) text += " " + std::to_string(cycles[k + 1] - cycles[k]);
  text += "\n      first long gaps (report number, then the filled order's side, band index and rank in its level):";
  int shown = 0;
  for (size_t k = low; k < high && shown < 8; ++k) {
    uint64_t gap = cycles[k + 1] - cycles[k];
    if (gap <= 2) continue;
    char line[200];
    std::string before = order_text(*reports[k], placed);
    std::string after = order_text(*reports[k + 1], placed);
    std::snprintf(line, sizeof line, "\n        %llu cycles between reports %zu and %zu: %s then %s",
                  (unsigned long long)gap, k + 1, k + 2, before.c_str(), after.c_str());
    text += line;
    ++shown;
  }
  return text;
}

// Cycles per execution report over the middle 80%, checked against one every 2
double measure(Harness& h, int instrument, const Book& book, const Placed& placed) {
  std::vector<uint64_t> cycles;
  std::vector<const bw::Msg*> reports;
  for (auto& s : h.seen())
    if (s.msg[0] == bw::MSG_EXEC && instrument_of(s.msg) == instrument) {
      cycles.push_back(s.cycle);
      reports.push_back(&s.msg);
    }
  h.check(cycles.size() == book.reports, book.name + ": " + std::to_string(cycles.size()) +
                                             " execution reports, expected " + std::to_string(book.reports));
  if (book.whole) {
    bool empty = true;
    for (int side = 0; side < 2; ++side) {
      bw::Model::SideView v = h.model().side_view(instrument, side);
      empty = empty && v.in_band == 0 && v.io_in_band == 0;
    }
    h.check(empty && h.model().phase(instrument) == bw::PH_HANDED_OFF,
            book.name + ": the whole book traded and the instrument was handed off");
  }
  if (cycles.size() <= 10) {
    h.error(book.name + ": too few execution reports to measure a rate");
    return 0.0;
  }
  size_t low = cycles.size() / 10;
  size_t high = cycles.size() - 1 - cycles.size() / 10;
  double interval = double(cycles[high] - cycles[low]) / double(high - low);
  double overall = double(cycles.back() - cycles.front()) / double(cycles.size() - 1);
  char text[300];
  std::snprintf(text, sizeof text,
                "%s: %zu execution reports, one every %.3f cycles sustained, %.3f overall (target 2)",
                book.name.c_str(), cycles.size(), interval, overall);
  h.note(text);
  if (interval > 2.0) {
    h.note("  " + gaps_text(cycles, reports, placed, low, high));
    h.error(std::string("allocation rate target missed, ") + text);
  }
  return interval;
}

// A book that does not cross and is exported whole, so that its handles are freed
void export_earlier(Harness& h, int instrument) {
  Book earlier;
  earlier.name = "earlier book of instrument " + std::to_string(instrument);
  interleave(earlier, levels(kBuy, 900, -1, sizes_of(210, {2})), levels(kSell, 1100, 1, sizes_of(210, {2})));
  build_and_end(h, instrument, earlier);
  size_t exported = 0;
  for (auto& s : h.seen())
    if (s.msg[0] == bw::MSG_RESIDUAL && s.msg[2] == 0 && instrument_of(s.msg) == instrument) ++exported;
  h.check(exported == earlier.orders.size() && h.model().phase(instrument) == bw::PH_HANDED_OFF,
          earlier.name + ": " + std::to_string(exported) + " orders exported and handed off");
  h.note(earlier.name + ": " + std::to_string(exported) + " orders exported, their handles freed");
}

struct Result {
  std::string name;
  double interval;
};

void run_book(Harness& h, int instrument, const Book& book, std::vector<Result>& results) {
  h.note("book " + book.name + ": " + std::to_string(book.orders.size()) + " orders on instrument " +
         std::to_string(instrument));
  Placed placed = build_and_end(h, instrument, book);
  results.push_back(Result{book.name, measure(h, instrument, book, placed)});
}

// Case A: both walkers reach a new level after the same fill
Book case_a() { return paired("A, 40 levels of 3 a side, walkers together", {3}, {3}); }

// Case B: 200 buys alone on every other index against 220 sells on one level; the
// buys from 1,300 down to 1,000 fill, 1,510 against 1,510 at 1,000
Book case_b() {
  Book book;
  book.name = "B, buys alone on every other index against one sell level, after an export";
  for (auto& level : levels(kBuy, 1300, -2, sizes_of(200, {1})))
    book.orders.insert(book.orders.end(), level.begin(), level.end());
  for (auto& level : levels(kSell, 1000, 0, {220})) book.orders.insert(book.orders.end(), level.begin(), level.end());
  book.reports = 151 + 151;
  book.whole = false;
  return book;
}

void test_alloc_shapes(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int instruments = h.params().num_instruments;
  int next = 0;
  auto take = [&]() { return next++ % instruments; };
  std::vector<Result> results;

  // Run the two books of fixed shape
  run_book(h, take(), case_a(), results);
  int reused = take();
  export_earlier(h, reused);
  run_book(h, reused, case_b(), results);

  // List every book's rate
  h.note("rates of the books, cycles per execution report over the middle 80%:");
  for (const Result& r : results) {
    char line[200];
    std::snprintf(line, sizeof line, "  %6.3f  %s%s", r.interval, r.name.c_str(), r.interval > 2.0 ? "  MISSED" : "");
    h.note(line);
  }
}

}  // namespace

void add_shapes_tests(std::map<std::string, TestFn>& registry) { registry["alloc_shapes"] = test_alloc_shapes; }

}  // namespace tb
