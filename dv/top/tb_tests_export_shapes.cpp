// Residual export rate over book shapes
#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "tb_export.h"
#include "tb_harness.h"

namespace tb {

namespace {

using namespace exports;

constexpr size_t kLongGapsListed = 40;
constexpr int kBothSides = 2;
// Price levels and order handles of the layout size
constexpr int kLayoutLevels = 1024;
constexpr int kLayoutOrders = 2048;

// Levels of one side and class plane: the first band index, the step to the next
// level, the order count of each level, and classes given level by level in rotation
struct Plane {
  int side = kBuy;
  int first = 0;
  int step = 1;
  std::vector<int> sizes;
  std::vector<int> classes = {bw::CLASS_REGULAR};
  std::vector<int> strides;  // distances to the next level in rotation, in place of the step
};

std::vector<int> repeat(int levels, int size) { return std::vector<int>(size_t(levels), size); }

// Step away from the best price on a side
int away(int side, int distance) { return side == kBuy ? -distance : distance; }

// Band index of a level of a plane
int index_of(const Plane& p, size_t level) {
  if (p.strides.empty()) return p.first + p.step * int(level);
  int index = p.first;
  for (size_t k = 0; k < level; ++k) index += away(p.side, p.strides[k % p.strides.size()]);
  return index;
}

// Levels that fit from a first index to the band's edge at strides in rotation
int levels_to_edge(int side, int first, const std::vector<int>& strides, int low, int high) {
  int count = 0;
  for (int index = first; index >= low && index <= high; ++count)
    index += away(side, strides[size_t(count) % strides.size()]);
  return count;
}

// A book of the given planes, added level by level with the planes in rotation
Book shape_book(const std::string& name, int kind, const std::vector<Plane>& planes) {
  Book book;
  book.name = name;
  book.kind = kind;
  size_t most = 0;
  for (const Plane& p : planes) most = std::max(most, p.sizes.size());
  for (size_t level = 0; level < most; ++level) {
    for (const Plane& p : planes) {
      if (level >= p.sizes.size()) continue;
      for (int k = 0; k < p.sizes[level]; ++k) {
        Order o;
        o.side = p.side;
        o.index = index_of(p, level);
        o.order_class = p.classes[level % p.classes.size()];
        book.orders.push_back(o);
      }
    }
  }
  return book;
}

// Orders alone on their levels, buys from 900 down and sells from 1,100 up
Book alone_book(const std::string& name, int buys, int sells, int step) {
  Plane buy{kBuy, kBuyTop, away(kBuy, step), repeat(buys, 1)};
  Plane sell{kSell, kSellBottom, away(kSell, step), repeat(sells, 1)};
  return shape_book(name, bw::AUCTION_OPENING, {buy, sell});
}

// Levels of one order a fixed distance apart over the whole collar: one side alone
// from its far edge, or both sides from next to the reference index outwards
Book spaced_book(int distance, int sides, int low, int high) {
  std::vector<Plane> planes;
  std::string where;
  if (sides == kBothSides) {
    planes.push_back({kBuy, bw::kRefIndex - 1, -distance, repeat((bw::kRefIndex - 1 - low) / distance + 1, 1)});
    planes.push_back({kSell, bw::kRefIndex + 1, distance, repeat((high - bw::kRefIndex - 1) / distance + 1, 1)});
    where = "buys from " + std::to_string(bw::kRefIndex - 1) + " down and sells from " +
            std::to_string(bw::kRefIndex + 1) + " up";
  } else if (sides == kBuy) {
    planes.push_back({kBuy, high, -distance, repeat((high - low) / distance + 1, 1)});
    where = "buys alone from " + std::to_string(high) + " down";
  } else {
    planes.push_back({kSell, low, distance, repeat((high - low) / distance + 1, 1)});
    where = "sells alone from " + std::to_string(low) + " up";
  }
  return shape_book(where + ", one order a level, levels " + std::to_string(distance) + " apart",
                    bw::AUCTION_OPENING, planes);
}

// Levels of the given sizes, buys from 900 down and sells from 1,100 up
Book turn_book(const std::string& name, const std::vector<int>& buys, const std::vector<int>& sells) {
  Plane buy{kBuy, kBuyTop, -1, buys};
  Plane sell{kSell, kSellBottom, 1, sells};
  return shape_book(name, bw::AUCTION_OPENING, {buy, sell});
}

std::vector<int> with_last(std::vector<int> sizes, int last) {
  sizes.back() = last;
  return sizes;
}

std::vector<int> with_first(std::vector<int> sizes, int first) {
  sizes.front() = first;
  return sizes;
}

// Level sizes of a pattern repeated over the levels
std::vector<int> cycle(int levels, const std::vector<int>& pattern) {
  std::vector<int> sizes;
  for (int level = 0; level < levels; ++level) sizes.push_back(pattern[size_t(level) % pattern.size()]);
  return sizes;
}

Order order_of(int side, int index, int order_class = bw::CLASS_REGULAR) {
  Order o;
  o.side = side;
  o.index = index;
  o.order_class = order_class;
  return o;
}

Order market_order(int side, int order_class = bw::CLASS_REGULAR) {
  Order o = order_of(side, bw::kRefIndex, order_class);
  o.market = true;
  return o;
}

// Append a queue of market, through or outside orders
void add_queue(Book& book, int side, int count, int place, const std::vector<int>& classes) {
  for (int k = 0; k < count; ++k) {
    const int order_class = classes[size_t(k) % classes.size()];
    if (place == bw::PLACE_MARKET)
      book.orders.push_back(market_order(side, order_class));
    else if (place == bw::PLACE_THROUGH)
      book.orders.push_back(order_of(side, side == kBuy ? kAboveBand + k : kBelowBand - k, order_class));
    else
      book.orders.push_back(order_of(side, side == kBuy ? kBelowBand - k : kAboveBand + k, order_class));
  }
}

// Twelve market, through and outside buys and outside sells, then on each of 60
// indices a side a buy and a sell of one class and a second buy of the other, IO for
// the pair on every third index. The market and through buys trade 240 against the
// lowest 24 regular sells, so 180 messages are exported.
Book queues_then_thirds(const std::string& name, int kind) {
  Book book;
  book.name = name;
  book.kind = kind;
  book.outcome = TRADE;
  book.messages = 180;
  const bool closing = kind == bw::AUCTION_CLOSING;
  const int co_or_regular = closing ? bw::CLASS_CO : bw::CLASS_REGULAR;
  for (int k = 0; k < 12; ++k) {
    book.orders.push_back(market_order(kBuy, k % 2 == 1 ? co_or_regular : bw::CLASS_REGULAR));
    book.orders.push_back(order_of(kBuy, kAboveBand + k));
    book.orders.push_back(order_of(kBuy, kBelowBand - k, k % 3 == 1 ? co_or_regular : bw::CLASS_REGULAR));
    book.orders.push_back(order_of(kSell, kAboveBand + 10 + k, k % 3 == 1 ? co_or_regular : bw::CLASS_REGULAR));
  }
  for (int k = 0; k < 60; ++k) {
    const bool io_pair = k % 3 == 2;
    const int pair_class = io_pair ? bw::CLASS_IO : (k % 3 == 1 ? co_or_regular : bw::CLASS_REGULAR);
    book.orders.push_back(order_of(kBuy, kBuyTop - k, pair_class));
    book.orders.push_back(order_of(kSell, kSellBottom + k, pair_class));
    book.orders.push_back(order_of(kBuy, kBuyTop - k, io_pair ? bw::CLASS_REGULAR : bw::CLASS_IO));
  }
  return book;
}

// Market and through queues of 20 on one side and 10 on the other, lone levels of 60
// and 15 behind them and 20 outside orders a side. The heavy side's market and
// through orders reach the whole other side, so the book breaches the band on the
// heavy side and, with no extension, is handed off with no trade.
Book breach_book(const std::string& name, int heavy, int kind, const std::vector<int>& classes) {
  Book book;
  book.name = name;
  book.kind = kind;
  const int light = 1 - heavy;
  for (int side : {heavy, light}) {
    const int queue = side == heavy ? 20 : 10;
    add_queue(book, side, queue, bw::PLACE_MARKET, classes);
    add_queue(book, side, queue, bw::PLACE_THROUGH, classes);
  }
  for (int side : {heavy, light}) {
    const int levels = side == heavy ? 60 : 15;
    const int best = side == kBuy ? kBuyTop : kSellBottom;
    for (int level = 0; level < levels; ++level)
      book.orders.push_back(order_of(side, best + away(side, level), classes[size_t(level) % classes.size()]));
  }
  for (int side : {heavy, light}) add_queue(book, side, 20, bw::PLACE_OUTSIDE, classes);
  return book;
}

// Forty market buys against ten lone sells, so that the trade leaves 30 market buys
// ahead of 60 lone buy levels and 20 outside buys
Book market_residual_book(const std::string& name, int kind, const std::vector<int>& classes) {
  Book book;
  book.name = name;
  book.kind = kind;
  book.outcome = TRADE;
  book.messages = 110;
  add_queue(book, kBuy, 40, bw::PLACE_MARKET, classes);
  for (int level = 0; level < 60; ++level)
    book.orders.push_back(order_of(kBuy, kBuyTop - level, classes[size_t(level) % classes.size()]));
  for (int level = 0; level < 10; ++level) book.orders.push_back(order_of(kSell, kSellBottom + level));
  add_queue(book, kBuy, 20, bw::PLACE_OUTSIDE, classes);
  return book;
}

void test_export_shapes(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  GapReport report;
  report.always = true;
  report.long_shown = kLongGapsListed;
  std::vector<std::pair<std::string, Figures>> results;
  auto measure = [&](const Book& book) {
    if (h.aborted()) return;
    results.push_back({book.name, run_book(h, book, report)});
  };

  // Take the band and the collar that the books are opened with
  const bw::InstrSetup setup = bw::default_setup(kReference);
  const int low = std::max(0, setup.collar_low);
  const int high = std::min(bw::kBandTicks - 1, setup.collar_high);
  std::printf("band of %d indices, collar %d to %d\n", bw::kBandTicks, low, high);

  // Orders alone on their levels, sides of different lengths
  measure(alone_book("200 buys and 40 sells alone on their levels", 200, 40, 1));
  measure(alone_book("40 buys and 200 sells alone on their levels", 40, 200, 1));
  measure(alone_book("200 buys and 40 sells alone on every third band index", 200, 40, 3));
  measure(alone_book("40 buys and 200 sells alone on every third band index", 40, 200, 3));

  // One level in each 64-index row of the bitmap, and one row more or less apart
  for (int distance : {64, 63, 65}) {
    measure(spaced_book(distance, kBuy, low, high));
    measure(spaced_book(distance, kSell, low, high));
    measure(spaced_book(distance, kBothSides, low, high));
  }

  // Two orders a level on every second band index
  measure(shape_book("two orders a level, levels 2 apart", bw::AUCTION_OPENING,
                     {{kBuy, kBuyTop, -2, repeat(100, 2)}, {kSell, kSellBottom, 2, repeat(100, 2)}}));

  // Expiries alone on their levels
  Book io = level_book("opening auction, IO orders alone on their levels", 240, 1);
  rotate_classes(io, {bw::CLASS_IO});
  measure(io);
  Book co = level_book("closing auction, CO orders alone on their levels", 240, 1, bw::AUCTION_CLOSING);
  rotate_classes(co, {bw::CLASS_CO});
  measure(co);
  const std::vector<int> alternate = {bw::CLASS_REGULAR, bw::CLASS_CO};
  measure(shape_book("closing auction, regular and CO orders alone on alternate levels", bw::AUCTION_CLOSING,
                     {{kBuy, kBuyTop, -1, repeat(120, 1), alternate},
                      {kSell, kSellBottom, 1, repeat(120, 1), alternate}}));

  // Icebergs alone on their levels, exported and expired
  Book icebergs = level_book("icebergs alone on their levels, 4 of 10 displayed", 240, 1);
  make_icebergs(icebergs, 1);
  measure(icebergs);
  Book expiring = level_book("closing auction, CO icebergs alone on their levels", 240, 1, bw::AUCTION_CLOSING);
  rotate_classes(expiring, {bw::CLASS_CO});
  make_icebergs(expiring, 1);
  measure(expiring);

  // IO levels after the regular levels of the same side
  const std::vector<int> io_class = {bw::CLASS_IO};
  measure(shape_book("opening auction, regular then IO orders alone on the same 60 indices a side",
                     bw::AUCTION_OPENING,
                     {{kBuy, kBuyTop, -1, repeat(60, 1)},
                      {kSell, kSellBottom, 1, repeat(60, 1)},
                      {kBuy, kBuyTop, -1, repeat(60, 1), io_class},
                      {kSell, kSellBottom, 1, repeat(60, 1), io_class}}));
  measure(shape_book("opening auction, regular then IO orders alone on alternate indices", bw::AUCTION_OPENING,
                     {{kBuy, kBuyTop, -2, repeat(60, 1)},
                      {kSell, kSellBottom, 2, repeat(60, 1)},
                      {kBuy, kBuyTop - 1, -2, repeat(60, 1), io_class},
                      {kSell, kSellBottom + 1, 2, repeat(60, 1), io_class}}));

  // The turn from the buy side to the sell side
  measure(turn_book("three orders a level, one order on the last buy level", with_last(repeat(40, 3), 1),
                    repeat(40, 3)));
  measure(turn_book("three orders a level, one order on the first sell level", repeat(40, 3),
                    with_first(repeat(40, 3), 1)));
  measure(turn_book("one order a buy level, three a sell level", repeat(60, 1), repeat(40, 3)));
  measure(turn_book("three orders a buy level, one a sell level", repeat(40, 3), repeat(60, 1)));

  // Queues of market, through and outside orders, then regular and IO orders in threes
  measure(queues_then_thirds("opening auction, 12 market, through and outside buys and outside sells, then a buy and "
                             "a sell of one class and a buy of the other on 60 indices a side",
                             bw::AUCTION_OPENING));
  measure(queues_then_thirds("closing auction, the same book with CO pairs, every other market buy and a third of the "
                             "outside orders CO",
                             bw::AUCTION_CLOSING));

  // Levels of two to twelve orders among lone orders on both sides
  const std::vector<int> io_third = {bw::CLASS_REGULAR, bw::CLASS_REGULAR, bw::CLASS_IO};
  const std::vector<int> io_first = {bw::CLASS_IO, bw::CLASS_REGULAR, bw::CLASS_REGULAR};
  measure(turn_book("levels of 1, 2, 1, 3, 1, 4, 1 and 5 orders in rotation, 60 a side",
                    cycle(60, {1, 2, 1, 3, 1, 4, 1, 5}), cycle(60, {1, 2, 1, 3, 1, 4, 1, 5})));
  measure(turn_book("buys of 5, 1, 4, 1, 3, 1, 2 and 1 orders a level, sells the reverse rotation",
                    cycle(60, {5, 1, 4, 1, 3, 1, 2, 1}), cycle(60, {1, 2, 1, 3, 1, 4, 1, 5})));
  measure(turn_book("levels of 1, 8, 1, 1 and 12 orders in rotation, 30 a side", cycle(30, {1, 8, 1, 1, 12}),
                    cycle(30, {1, 8, 1, 1, 12})));
  measure(shape_book("volatility auction, levels of 1 to 4 orders in rotation, 60 a side", bw::AUCTION_VOLATILITY,
                     {{kBuy, kBuyTop, -1, cycle(60, {1, 2, 3, 4})}, {kSell, kSellBottom, 1, cycle(60, {4, 1, 3, 2})}}));
  measure(shape_book("opening auction, levels of 1, 2, 3, 1, 4 and 5 orders, every third level IO",
                     bw::AUCTION_OPENING,
                     {{kBuy, kBuyTop, -1, cycle(60, {1, 2, 3, 1, 4, 5}), io_third},
                      {kSell, kSellBottom, 1, cycle(60, {1, 2, 3, 1, 4, 5}), io_first}}));

  // Icebergs among IO and CO orders
  Book io_icebergs = shape_book("opening auction, a regular and an IO level of 2 on 40 indices a side, every second "
                                "order an iceberg",
                                bw::AUCTION_OPENING,
                                {{kBuy, kBuyTop, -1, repeat(40, 2)},
                                 {kSell, kSellBottom, 1, repeat(40, 2)},
                                 {kBuy, kBuyTop, -1, repeat(40, 2), io_class},
                                 {kSell, kSellBottom, 1, repeat(40, 2), io_class}});
  make_icebergs(io_icebergs, 2);
  measure(io_icebergs);
  Book class_icebergs = shape_book("closing auction, levels of 1 to 4 orders, classes and every other order an "
                                   "iceberg in rotation",
                                   bw::AUCTION_CLOSING,
                                   {{kBuy, kBuyTop, -1, cycle(50, {1, 2, 3, 4})},
                                    {kSell, kSellBottom, 1, cycle(50, {4, 3, 2, 1})}});
  rotate_classes(class_icebergs, {bw::CLASS_REGULAR, bw::CLASS_CO, bw::CLASS_IO});
  make_icebergs(class_icebergs, 2);
  measure(class_icebergs);
  Book lone_icebergs = shape_book("closing auction, lone icebergs of the three classes in rotation, 80 a side",
                                  bw::AUCTION_CLOSING,
                                  {{kBuy, kBuyTop, -1, repeat(80, 1)}, {kSell, kSellBottom, 1, repeat(80, 1)}});
  rotate_classes(lone_icebergs, {bw::CLASS_REGULAR, bw::CLASS_REGULAR, bw::CLASS_CO, bw::CLASS_IO});
  make_icebergs(lone_icebergs, 1);
  measure(lone_icebergs);

  // Regular and IO levels of several orders at the same index
  measure(shape_book("opening auction, a regular and an IO level of 3 on the same 40 indices a side",
                     bw::AUCTION_OPENING,
                     {{kBuy, kBuyTop, -1, repeat(40, 3)},
                      {kSell, kSellBottom, 1, repeat(40, 3)},
                      {kBuy, kBuyTop, -1, repeat(40, 3), io_class},
                      {kSell, kSellBottom, 1, repeat(40, 3), io_class}}));
  measure(shape_book("opening auction, IO levels of 2 added before regular levels of 1 to 3 on the same indices",
                     bw::AUCTION_OPENING,
                     {{kBuy, kBuyTop, -1, repeat(50, 2), io_class},
                      {kSell, kSellBottom, 1, repeat(50, 2), io_class},
                      {kBuy, kBuyTop, -1, cycle(50, {1, 2, 3})},
                      {kSell, kSellBottom, 1, cycle(50, {3, 2, 1})}}));
  Book same_index = level_book("closing auction, regular and CO orders in levels of 4 beside IO levels of 2", 360, 6,
                               bw::AUCTION_CLOSING);
  rotate_classes(same_index, {bw::CLASS_REGULAR, bw::CLASS_IO, bw::CLASS_CO, bw::CLASS_REGULAR, bw::CLASS_IO,
                              bw::CLASS_CO});
  measure(same_index);

  // Sides of very different lengths
  measure(turn_book("300 buy levels of 1 to 3 orders against 4 lone sells", cycle(300, {1, 2, 3}), repeat(4, 1)));
  measure(shape_book("opening auction, 5 buy levels of 4 against 300 lone sells, every fourth sell level IO",
                     bw::AUCTION_OPENING,
                     {{kBuy, kBuyTop, -1, repeat(5, 4)},
                      {kSell, kSellBottom, 1, repeat(300, 1),
                       {bw::CLASS_REGULAR, bw::CLASS_REGULAR, bw::CLASS_REGULAR, bw::CLASS_IO}}}));
  measure(shape_book("opening auction, 200 lone IO buys against 10 sell levels of 3", bw::AUCTION_OPENING,
                     {{kBuy, kBuyTop, -1, repeat(200, 1), io_class}, {kSell, kSellBottom, 1, repeat(10, 3)}}));
  measure(turn_book("one buy level of 5 against 400 sell levels of 1 and 2", repeat(1, 5), cycle(400, {1, 2})));

  // Market, through and outside queues of several orders with levels behind them
  measure(market_residual_book("trade leaves 30 of 40 market buys ahead of 60 lone buy levels and 20 outside buys",
                               bw::AUCTION_OPENING, {bw::CLASS_REGULAR}));
  measure(market_residual_book("closing auction, the same with regular and CO orders in turn", bw::AUCTION_CLOSING,
                               {bw::CLASS_REGULAR, bw::CLASS_CO}));
  measure(breach_book("no trade beyond the band: buys of 20 market, 20 through, 60 lone levels and 20 outside, "
                      "sells of 10, 10, 15 and 20",
                      kBuy, bw::AUCTION_OPENING, {bw::CLASS_REGULAR}));
  measure(breach_book("no trade beyond the band: sells of 20 market, 20 through, 60 lone levels and 20 outside, "
                      "buys of 10, 10, 15 and 20",
                      kSell, bw::AUCTION_OPENING, {bw::CLASS_REGULAR}));
  measure(breach_book("closing auction, no trade beyond the band on the buy side, regular and CO orders in turn",
                      kBuy, bw::AUCTION_CLOSING, {bw::CLASS_REGULAR, bw::CLASS_CO}));

  // Levels across bitmap rows at strides of 1, 2, 63, 64 and 65 mixed
  const std::vector<int> strides = {1, 2, 63, 64, 65};
  const int below = bw::kRefIndex - 1;
  const int above = bw::kRefIndex + 1;
  const int buy_levels = levels_to_edge(kBuy, below, strides, low, high);
  const int sell_levels = levels_to_edge(kSell, above, strides, low, high);
  measure(shape_book("lone orders at strides of 1, 2, 63, 64 and 65 in rotation, from 1023 down and 1025 up",
                     bw::AUCTION_OPENING,
                     {{kBuy, below, 0, repeat(buy_levels, 1), {bw::CLASS_REGULAR}, strides},
                      {kSell, above, 0, repeat(sell_levels, 1), {bw::CLASS_REGULAR}, strides}}));
  const std::vector<int> mixed = {1, 1, 63, 2, 64, 1, 65, 2};
  const int buy_mixed = levels_to_edge(kBuy, below, mixed, low, high);
  const int sell_mixed = levels_to_edge(kSell, above, mixed, low, high);
  measure(shape_book("opening auction, levels of 1 to 3 at strides of 1, 1, 63, 2, 64, 1, 65 and 2, every third "
                     "level IO",
                     bw::AUCTION_OPENING,
                     {{kBuy, below, 0, cycle(buy_mixed, {1, 3, 1, 2}), io_third, mixed},
                      {kSell, above, 0, cycle(sell_mixed, {2, 1, 3, 1}), io_first, mixed}}));
  measure(shape_book("closing auction, a regular and a CO level at strides of 1, 2, 63, 64 and 65, an IO level of "
                     "2 at each",
                     bw::AUCTION_CLOSING,
                     {{kBuy, below, 0, repeat(buy_levels, 1), {bw::CLASS_REGULAR, bw::CLASS_CO}, strides},
                      {kSell, above, 0, repeat(sell_levels, 1), {bw::CLASS_CO, bw::CLASS_REGULAR}, strides},
                      {kBuy, below, 0, repeat(buy_levels, 2), io_class, strides},
                      {kSell, above, 0, repeat(sell_levels, 2), io_class, strides}}));

  // Books at the level table's and order store's limits of the layout size
  measure(shape_book("1,024 lone price levels, 512 a side from 1023 down and 1025 up", bw::AUCTION_OPENING,
                     {{kBuy, below, -1, repeat(kLayoutLevels / 2, 1)},
                      {kSell, above, 1, repeat(kLayoutLevels / 2, 1)}}));
  measure(shape_book("opening auction, a regular and an IO order on each of 1,024 price levels, 2,048 orders",
                     bw::AUCTION_OPENING,
                     {{kBuy, below, -1, repeat(kLayoutLevels / 2, 1)},
                      {kSell, above, 1, repeat(kLayoutLevels / 2, 1)},
                      {kBuy, below, -1, repeat(kLayoutLevels / 2, 1), io_class},
                      {kSell, above, 1, repeat(kLayoutLevels / 2, 1), io_class}}));
  measure(turn_book("2,048 orders, 8 a level on 128 price levels a side", repeat(kLayoutOrders / 16, 8),
                    repeat(kLayoutOrders / 16, 8)));

  // Check every book's figure, so that one miss does not hide the others
  std::string missed;
  std::printf("export rate by book shape (cycles per export message, target 2; middle span against owed):\n");
  for (auto& entry : results) {
    const Figures& f = entry.second;
    std::printf("  %-82s %7.3f %6llu/%-6llu%s\n", entry.first.c_str(), f.sustained, (unsigned long long)f.span,
                (unsigned long long)f.due, f.met ? "" : "  missed");
    if (!f.met) missed += "\n    " + entry.first;
  }
  std::fflush(stdout);
  h.check(missed.empty(), "export rate target missed by these book shapes:" + missed);
}

}  // namespace

void add_export_shapes_tests(std::map<std::string, TestFn>& registry) {
  registry["export_shapes"] = test_export_shapes;
}

}  // namespace tb
