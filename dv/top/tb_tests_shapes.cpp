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
uint64_t build_time(Harness& h, size_t records) { return (uint64_t(records) * 16 + 4000) * h.tod_step(); }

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

// Send two lists of levels in turn, a level of the first and then one of the second
void interleave(Book& book, const std::vector<std::vector<Order>>& first,
                const std::vector<std::vector<Order>>& second) {
  for (size_t k = 0; k < std::max(first.size(), second.size()); ++k) {
    if (k < first.size()) book.orders.insert(book.orders.end(), first[k].begin(), first[k].end());
    if (k < second.size()) book.orders.insert(book.orders.end(), second[k].begin(), second[k].end());
  }
}

// A book of 120 orders of 10 a side in levels of the two patterns on adjacent indices,
// buys down from the first buy index and sells up from the first sell index. Buys from
// 1,200 down stay above sells from 900 up at any pattern, so the book trades whole
Book paired(const std::string& name, const std::vector<int>& buy_pattern, const std::vector<int>& sell_pattern,
            int first_buy = 1200, int first_sell = 900) {
  const int per_side = 120;
  Book book;
  book.name = name;
  interleave(book, levels(kBuy, first_buy, -1, sizes_of(per_side, buy_pattern)),
             levels(kSell, first_sell, 1, sizes_of(per_side, sell_pattern)));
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

// Levels of the book in sending order, as band index, order count and marks for
// icebergs (i), IO levels (IO) and orders of another quantity than 10 (q)
std::string shape_text(const Book& book) {
  std::string text[2];
  size_t k = 0;
  while (k < book.orders.size()) {
    const Order& first = book.orders[k];
    size_t count = 0;
    bool iceberg = false;
    bool other_qty = false;
    for (; k < book.orders.size(); ++k) {
      const Order& o = book.orders[k];
      if (o.side != first.side || o.index != first.index || o.order_class != first.order_class) break;
      ++count;
      iceberg = iceberg || o.disp != 0;
      other_qty = other_qty || o.qty != kQty;
    }
    text[first.side] += " " + std::to_string(first.index) + "x" + std::to_string(count) + (iceberg ? "i" : "") +
                        (other_qty ? "q" : "") + (first.order_class == kIo ? "IO" : "");
  }
  return "book as sent, band index x orders:\n      buys" + text[kBuy] + "\n      sells" + text[kSell];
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
    h.note("  allocation rate target missed, " + gaps_text(cycles, reports, placed, low, high));
    h.note("  " + shape_text(book));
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
Book case_a() { return paired("A, 40 levels of 3 a side, walkers together", {3}, {3}, 1100, 1000); }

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

// Append levels to a book, one after the other
void append(Book& book, const std::vector<std::vector<Order>>& side_levels) {
  for (auto& level : side_levels) book.orders.insert(book.orders.end(), level.begin(), level.end());
}

// Buys alone on their levels from 1,100 down against 120 sells on one level at 980
Book buys_alone_sells_deep() {
  Book book;
  book.name = "buys alone on their levels against one sell level";
  append(book, levels(kBuy, 1100, -1, sizes_of(120, {1})));
  append(book, levels(kSell, 980, 0, {120}));
  book.reports = 240;
  return book;
}

// Sells alone on their levels from 1,000 up against 120 buys on one level at 1,120
Book sells_alone_buys_deep() {
  Book book;
  book.name = "sells alone on their levels against one buy level";
  append(book, levels(kBuy, 1120, 0, {120}));
  append(book, levels(kSell, 1000, 1, sizes_of(120, {1})));
  book.reports = 240;
  return book;
}

// Icebergs of 10 showing 4 on alternate ranks, offset between the sides
Book icebergs_in_levels() {
  Book book = paired("icebergs among levels of 3, walkers together", {3}, {3});
  std::map<std::pair<int, int>, int> rank;
  for (Order& o : book.orders) {
    int r = rank[{o.side, o.index}]++;
    if ((r + o.side) % 2 == 0) o.disp = 4;
  }
  return book;
}

// Iceberg buys of 10 showing 2 alone on their levels, and every third order of the deep
// sell level an iceberg showing 6
Book icebergs_alone() {
  Book book = buys_alone_sells_deep();
  book.name = "iceberg buys alone on their levels against one sell level of icebergs and plain orders";
  for (size_t k = 0; k < book.orders.size(); ++k) {
    Order& o = book.orders[k];
    if (o.side == kBuy || k % 3 == 0) o.disp = o.side == kBuy ? 2 : 6;
  }
  return book;
}

// Regular buys in levels of 3 on even indices from 1,100 down to 1,022, with an IO buy
// alone on each odd index from 1,101 down to 1,023 between them. Against 1,600 sells
// on one level at 1,000 every price from 1,000 to 1,022 trades 1,200 with a sell
// surplus of 400, which the 40 IO buys take whole
Book io_between_deep_sells() {
  Book book;
  book.name = "IO buys on the indices between regular buy levels of 3, one sell level";
  auto regular = levels(kBuy, 1100, -2, sizes_of(120, {3}));
  auto io = levels(kBuy, 1101, -2, sizes_of(40, {1}), kIo);
  interleave(book, io, regular);
  append(book, levels(kSell, 1000, 0, {160}));
  book.reports = 120 + 40 + 160;
  return book;
}

// The same buys against 126 sells in levels of 7 from 960 up to 977. Every price from
// 977 to 1,022 trades 1,200 with a sell surplus of 60, so the six IO buys from 1,101
// down fill and the other 34 expire
Book io_between_sell_levels() {
  Book book;
  book.name = "IO buys between regular buy levels of 3, sell levels of 7, six IO fills";
  auto regular = levels(kBuy, 1100, -2, sizes_of(120, {3}));
  auto io = levels(kBuy, 1101, -2, sizes_of(40, {1}), kIo);
  interleave(book, io, regular);
  append(book, levels(kSell, 960, 1, sizes_of(126, {7})));
  book.reports = 120 + 6 + 126;
  book.whole = false;
  return book;
}

// In a closing auction, an IO buy alone at each index of the regular buy levels of 3
// from 1,100 down to 1,061, against sells of 500 at 1,000, 500 at 1,001 and 600 at
// 1,002. Every price from 1,002 to 1,061 trades 1,200 with a sell surplus of 400, so
// every IO buy fills
Book io_beside_regular() {
  Book book;
  book.name = "IO buys at the indices of regular buy levels of 3, closing auction";
  book.kind = bw::AUCTION_CLOSING;
  auto regular = levels(kBuy, 1100, -1, sizes_of(120, {3}));
  auto io = levels(kBuy, 1100, -1, sizes_of(40, {1}), kIo);
  interleave(book, regular, io);
  append(book, levels(kSell, 1000, 1, {50, 50, 60}));
  book.reports = 120 + 40 + 160;
  return book;
}

// Case A with the last sell at 15, so that it fills 10 of 15
Book marginal_sell() {
  Book book = paired("marginal sell filled 10 of 15 at the end of levels of 3", {3}, {3}, 1100, 1000);
  for (size_t k = book.orders.size(); k-- > 0;)
    if (book.orders[k].side == kSell) {
      book.orders[k].qty = 15;
      break;
    }
  book.whole = false;
  return book;
}

// Case A with the second buy of the last buy level at 15, so that the third fills 5 of 10
Book marginal_buy() {
  Book book = paired("marginal buy filled 5 of 10 behind a buy of 15, levels of 3", {3}, {3}, 1100, 1000);
  int seen = 0;
  for (Order& o : book.orders)
    if (o.side == kBuy && o.index == 1061 && ++seen == 2) o.qty = 15;
  book.whole = false;
  return book;
}

// Levels of 1 to 8 orders of 5 to 40 a side, an index step of 1 to 3 and a seventh of
// the orders icebergs, drawn from the seed. Buys from 1,500 down stay above sells from
// 600 up, so the smaller side trades whole and the other fills in rank order
Book random_book(Harness& h) {
  Book book;
  book.name = "random shape drawn from the seed";
  const int per_side = 120;
  std::vector<std::vector<Order>> sides[2];
  uint64_t total[2] = {0, 0};
  for (int side = 0; side < 2; ++side) {
    std::vector<int> sizes;
    for (int left = per_side; left > 0;) {
      int size = std::min(left, 1 + int(h.below(8)));
      sizes.push_back(size);
      left -= size;
    }
    int index = side == kBuy ? 1500 : 600;
    for (int size : sizes) {
      sides[side].push_back(levels(side, index, 0, {size})[0]);
      index += (side == kBuy ? -1 : 1) * (1 + int(h.below(3)));
    }
    for (auto& level : sides[side])
      for (Order& o : level) {
        o.qty = 5 * uint32_t(1 + h.below(8));
        if (o.qty > 5 && h.below(7) == 0) o.disp = 5 * uint32_t(1 + h.below(o.qty / 5 - 1));
        total[side] += o.qty;
      }
  }
  interleave(book, sides[kBuy], sides[kSell]);

  // Count the fills of the larger side in rank order, the order in which it was sent
  int larger = total[kBuy] > total[kSell] ? kBuy : kSell;
  uint64_t volume = std::min(total[kBuy], total[kSell]);
  uint64_t filled = 0;
  size_t fills = 0;
  for (auto& level : sides[larger])
    for (Order& o : level)
      if (filled < volume) {
        filled += o.qty;
        ++fills;
      }
  book.reports = size_t(per_side) + fills;
  book.whole = total[kBuy] == total[kSell];
  char text[120];
  std::snprintf(text, sizeof text, " (%zu buy and %zu sell levels, %llu against %llu)", sides[kBuy].size(),
                sides[kSell].size(), (unsigned long long)total[kBuy], (unsigned long long)total[kSell]);
  book.name += text;
  return book;
}

// Case B with the sides swapped: 200 sells alone on every other index from 700 up
// against 220 buys on one level at 1,000, so the sells up to 1,000 fill
Book case_b_mirrored() {
  Book book;
  book.name = "sells alone on every other index against one buy level, after an export";
  append(book, levels(kSell, 700, 2, sizes_of(200, {1})));
  append(book, levels(kBuy, 1000, 0, {220}));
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

  // Run levels of one size on both sides, the walkers changing levels together
  for (int size : {2, 5, 8})
    run_book(h, take(), paired("levels of " + std::to_string(size) + " a side, walkers together", {size}, {size}),
             results);

  // Run levels of different sizes, the walkers out of step
  const int out_of_step[][2] = {{2, 3}, {3, 5}, {5, 8}, {8, 2}};
  for (auto& sizes : out_of_step)
    run_book(h, take(),
             paired("buy levels of " + std::to_string(sizes[0]) + ", sell levels of " + std::to_string(sizes[1]),
                    {sizes[0]}, {sizes[1]}),
             results);

  // Run one side deep against the other alone on its levels
  run_book(h, take(), buys_alone_sells_deep(), results);
  run_book(h, take(), sells_alone_buys_deep(), results);

  // Run alternating level sizes
  run_book(h, take(), paired("levels of 1 and 3 alternating on both sides", {1, 3}, {1, 3}), results);
  run_book(h, take(), paired("buy levels of 1 and 3 against sell levels of 3 and 1", {1, 3}, {3, 1}), results);

  // Run icebergs among the orders
  run_book(h, take(), icebergs_in_levels(), results);
  run_book(h, take(), icebergs_alone(), results);

  // Run regular and IO levels mixed
  run_book(h, take(), io_between_deep_sells(), results);
  run_book(h, take(), io_between_sell_levels(), results);
  run_book(h, take(), io_beside_regular(), results);

  // Run books built on handles that an export freed
  reused = take();
  export_earlier(h, reused);
  Book after_export = case_a();
  after_export.name = "A after an export";
  run_book(h, reused, after_export, results);
  reused = take();
  export_earlier(h, reused);
  run_book(h, reused, paired("buy levels of 5, sell levels of 3, after an export", {5}, {3}), results);
  reused = take();
  export_earlier(h, reused);
  run_book(h, reused, case_b_mirrored(), results);

  // Run a marginal order partly filled on either side
  run_book(h, take(), marginal_sell(), results);
  run_book(h, take(), marginal_buy(), results);

  // Run a shape drawn from the seed
  run_book(h, take(), random_book(h), results);

  // List every book's rate, and fail once for all the books that missed the target
  h.note("rates of the books, cycles per execution report over the middle 80%:");
  std::string missed;
  for (const Result& r : results) {
    char line[200];
    std::snprintf(line, sizeof line, "%6.3f  %s", r.interval, r.name.c_str());
    h.note(std::string("  ") + line + (r.interval > 2.0 ? "  MISSED" : ""));
    if (r.interval > 2.0) missed += std::string("\n    ") + line;
  }
  if (!missed.empty()) h.error("allocation rate target of one report every 2 cycles missed in these books:" + missed);
}

}  // namespace

void add_shapes_tests(std::map<std::string, TestFn>& registry) { registry["alloc_shapes"] = test_alloc_shapes; }

}  // namespace tb
