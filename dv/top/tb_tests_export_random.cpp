// Residual export rate over drawn book shapes
#include <algorithm>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "tb_export.h"
#include "tb_harness.h"

namespace tb {

namespace {

using namespace exports;

constexpr int kDrawnBooks = 48;
constexpr int kMixedBooks = 24;
constexpr int kMaxLevels = 250;
constexpr int kRowIndices = 64;
constexpr int kTopIndex = bw::kBandTicks - 1;
// Stay below the order store of the layout size, whose handles every book frees again
constexpr size_t kMaxOrders = 2000;
// Export messages a drawn book needs to be measured over its middle 80%
constexpr size_t kLeastMessages = 24;
constexpr size_t kLongGapsShown = 8;

// One side of a book: its in-band levels from the best price, each level's orders in
// arrival order, and its market, through and outside queues
struct SideShape {
  std::vector<std::vector<Order>> levels;
  std::vector<Order> market;
  std::vector<Order> through;
  std::vector<Order> outside;
};

// How the orders of a book arrive
enum Arrival { LEVELS_ALTERNATE, SIDES_IN_TURN, SHUFFLED };

Order order_at(int side, int index, int order_class, bool iceberg) {
  Order o;
  o.side = side;
  o.index = index;
  o.order_class = order_class;
  if (iceberg) o.disp = kDisplayed;
  return o;
}

// Levels of a given order count a fixed distance apart, away from the best price
std::vector<std::vector<Order>> spaced_levels(int side, int first, int step, int count, int per_level,
                                              int order_class = bw::CLASS_REGULAR, bool iceberg = false) {
  std::vector<std::vector<Order>> levels;
  for (int level = 0; level < count; ++level) {
    const int index = side == kBuy ? first - step * level : first + step * level;
    levels.push_back(std::vector<Order>(size_t(per_level), order_at(side, index, order_class, iceberg)));
  }
  return levels;
}

// Orders of a queue: market orders, or limits through or outside the band
std::vector<Order> queue_of(int side, int count, bool market, bool through, int order_class = bw::CLASS_REGULAR) {
  std::vector<Order> orders;
  for (int k = 0; k < count; ++k) {
    Order o = order_at(side, 0, order_class, false);
    o.market = market;
    const bool above = (side == kBuy) == through;
    o.index = market ? bw::kRefIndex : (above ? kAboveBand : kBelowBand);
    orders.push_back(o);
  }
  return orders;
}

// Put the orders of both sides in arrival order
Book assemble(const std::string& name, int kind, const SideShape sides[2], Arrival arrival, std::mt19937_64* rng) {
  Book book;
  book.name = name;
  book.kind = kind;
  size_t most = std::max(sides[kBuy].levels.size(), sides[kSell].levels.size());
  if (arrival == SIDES_IN_TURN) {
    for (int side = kBuy; side <= kSell; ++side)
      for (const auto& level : sides[side].levels) book.orders.insert(book.orders.end(), level.begin(), level.end());
  } else {
    for (size_t level = 0; level < most; ++level)
      for (int side = kBuy; side <= kSell; ++side)
        if (level < sides[side].levels.size())
          book.orders.insert(book.orders.end(), sides[side].levels[level].begin(), sides[side].levels[level].end());
  }

  // Let the queue orders arrive among the levels, each queue in its own order
  for (int side = kBuy; side <= kSell; ++side) {
    for (const std::vector<Order>* queue : {&sides[side].market, &sides[side].through, &sides[side].outside}) {
      size_t floor = 0;
      for (const Order& o : *queue) {
        size_t at = book.orders.size();
        if (rng) at = floor + size_t((*rng)() % (book.orders.size() - floor + 1));
        book.orders.insert(book.orders.begin() + long(at), o);
        floor = at + 1;
      }
    }
  }
  if (arrival == SHUFFLED && rng) std::shuffle(book.orders.begin(), book.orders.end(), *rng);
  return book;
}

Book fixed_book(const std::string& name, int kind, const SideShape& buys, const SideShape& sells) {
  const SideShape sides[2] = {buys, sells};
  return assemble(name, kind, sides, LEVELS_ALTERNATE, nullptr);
}

// Books of the shapes that the book-shape test lacks: every queue of a side in turn
// and the turn to the sells after an outside queue, icebergs and expiries alone on
// levels 64 apart, and a side of exactly one level
std::vector<Book> first_books() {
  std::vector<Book> books;
  const int opening = bw::AUCTION_OPENING;
  const int closing = bw::AUCTION_CLOSING;
  auto queues = [](int side, int count, SideShape shape) {
    shape.market = queue_of(side, count, true, false);
    shape.through = queue_of(side, count, false, true);
    shape.outside = queue_of(side, count, false, false);
    return shape;
  };
  SideShape none;

  // Market, through, level and outside queues of a side, the other side empty
  SideShape buy_levels{spaced_levels(kBuy, kBuyTop, 1, 60, 1)};
  SideShape sell_levels{spaced_levels(kSell, kSellBottom, 1, 60, 1)};
  books.push_back(fixed_book("buys alone: 20 market, 20 through, 60 lone levels, 20 outside", opening,
                             queues(kBuy, 20, buy_levels), none));
  books.push_back(fixed_book("sells alone: 20 market, 20 through, 60 lone levels, 20 outside", opening, none,
                             queues(kSell, 20, sell_levels)));
  books.push_back(fixed_book("buys alone: 1 market, 1 through, 60 lone levels, 1 outside", opening,
                             queues(kBuy, 1, buy_levels), none));
  books.push_back(fixed_book("sells alone: 1 market, 1 through, 60 lone levels, 1 outside", opening, none,
                             queues(kSell, 1, sell_levels)));

  // The same against IO levels of the other side, which take no part in the price
  SideShape buy_mixed = queues(kBuy, 20, SideShape{spaced_levels(kBuy, kBuyTop, 2, 50, 1)});
  for (auto& level : spaced_levels(kBuy, kBuyTop - 1, 2, 50, 1, bw::CLASS_IO)) buy_mixed.levels.push_back(level);
  SideShape sell_mixed = queues(kSell, 20, SideShape{spaced_levels(kSell, kSellBottom, 2, 50, 1)});
  for (auto& level : spaced_levels(kSell, kSellBottom + 1, 2, 50, 1, bw::CLASS_IO)) sell_mixed.levels.push_back(level);
  books.push_back(fixed_book(
      "opening, buys: 20 market, 20 through, 50 regular and 50 IO lone levels, 20 outside; sells: 50 lone IO levels",
      opening, buy_mixed, SideShape{spaced_levels(kSell, kSellBottom, 1, 50, 1, bw::CLASS_IO)}));
  books.push_back(fixed_book(
      "opening, buys: 50 lone IO levels; sells: 20 market, 20 through, 50 regular and 50 IO lone levels, 20 outside",
      opening, SideShape{spaced_levels(kBuy, kBuyTop, 1, 50, 1, bw::CLASS_IO)}, sell_mixed));

  // The turn from the buy outside queue to the sell levels
  SideShape buy_outside = buy_levels;
  buy_outside.outside = queue_of(kBuy, 20, false, false);
  SideShape sell_outside = sell_levels;
  sell_outside.outside = queue_of(kSell, 20, false, false);
  books.push_back(fixed_book("60 lone levels and 20 outside orders a side", opening, buy_outside, sell_outside));
  buy_outside.outside = queue_of(kBuy, 1, false, false);
  books.push_back(fixed_book("60 lone levels a side, one buy outside", opening, buy_outside, sell_levels));

  // Icebergs alone on levels 64 apart
  const int below_reference = bw::kRefIndex - 1;
  const int above_reference = bw::kRefIndex + 1;
  books.push_back(fixed_book("icebergs alone from 2047 down, levels 64 apart", opening,
                             SideShape{spaced_levels(kBuy, kTopIndex, 64, 32, 1, bw::CLASS_REGULAR, true)}, none));
  books.push_back(fixed_book("icebergs alone from 0 up, levels 64 apart", opening, none,
                             SideShape{spaced_levels(kSell, 0, 64, 32, 1, bw::CLASS_REGULAR, true)}));
  books.push_back(fixed_book("icebergs alone from 1023 down and 1025 up, levels 64 apart", opening,
                             SideShape{spaced_levels(kBuy, below_reference, 64, 16, 1, bw::CLASS_REGULAR, true)},
                             SideShape{spaced_levels(kSell, above_reference, 64, 16, 1, bw::CLASS_REGULAR, true)}));

  // Expiries alone on levels 64 apart on both sides
  books.push_back(fixed_book("opening, IO orders alone from 1023 down and 1025 up, levels 64 apart", opening,
                             SideShape{spaced_levels(kBuy, below_reference, 64, 16, 1, bw::CLASS_IO)},
                             SideShape{spaced_levels(kSell, above_reference, 64, 16, 1, bw::CLASS_IO)}));
  books.push_back(fixed_book("closing, CO orders alone from 1023 down and 1025 up, levels 64 apart", closing,
                             SideShape{spaced_levels(kBuy, below_reference, 64, 16, 1, bw::CLASS_CO)},
                             SideShape{spaced_levels(kSell, above_reference, 64, 16, 1, bw::CLASS_CO)}));
  books.push_back(fixed_book("closing, CO icebergs alone from 1023 down and 1025 up, levels 64 apart", closing,
                             SideShape{spaced_levels(kBuy, below_reference, 64, 16, 1, bw::CLASS_CO, true)},
                             SideShape{spaced_levels(kSell, above_reference, 64, 16, 1, bw::CLASS_CO, true)}));

  // A side of exactly one level
  books.push_back(fixed_book("one buy level of one order, 100 lone sell levels", opening,
                             SideShape{spaced_levels(kBuy, kBuyTop, 1, 1, 1)},
                             SideShape{spaced_levels(kSell, kSellBottom, 1, 100, 1)}));
  books.push_back(fixed_book("100 lone buy levels, one sell level of one order", opening,
                             SideShape{spaced_levels(kBuy, kBuyTop, 1, 100, 1)},
                             SideShape{spaced_levels(kSell, kSellBottom, 1, 1, 1)}));
  books.push_back(fixed_book("one buy level of three orders, 100 lone sell levels", opening,
                             SideShape{spaced_levels(kBuy, kBuyTop, 1, 1, 3)},
                             SideShape{spaced_levels(kSell, kSellBottom, 1, 100, 1)}));
  books.push_back(fixed_book("100 lone buy levels, one sell level of three orders", opening,
                             SideShape{spaced_levels(kBuy, kBuyTop, 1, 100, 1)},
                             SideShape{spaced_levels(kSell, kSellBottom, 1, 1, 3)}));
  books.push_back(fixed_book("one level of 12 orders a side", opening,
                             SideShape{spaced_levels(kBuy, kBuyTop, 1, 1, 12)},
                             SideShape{spaced_levels(kSell, kSellBottom, 1, 1, 12)}));
  return books;
}

// Draws of one side: level count, spacing and orders a level
struct SideDraw {
  int levels = 0;
  int spacing = 0;
  int depth = 0;
  std::vector<int> gaps;
  int extent = 0;
};

const char* const kSpacingNames[] = {"1", "1..5", "63", "64", "65", "1..200"};
const char* const kDepthNames[] = {"1", "2", "3", "1..4"};
const char* const kPlaceNames[] = {"adjacent", "adjacent at a row boundary", "in adjacent rows", "far apart"};
const char* const kArrivalNames[] = {"level by level", "side by side", "shuffled"};
const char* const kKindNames[] = {"opening", "closing", "volatility"};

class Drawer {
 public:
  explicit Drawer(uint64_t seed) : rng_(seed) {}

  Book draw(int number);
  Book draw_mixed(int number);

 private:
  uint64_t below(uint64_t n) { return n ? rng_() % n : 0; }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  int gap_of(int spacing);
  void trim(SideDraw& draw) {
    --draw.levels;
    if (!draw.gaps.empty()) {
      draw.extent -= draw.gaps.back();
      draw.gaps.pop_back();
    }
  }

  std::mt19937_64 rng_;
};

int Drawer::gap_of(int spacing) {
  switch (spacing) {
    case 0: return 1;
    case 1: return 1 + int(below(5));
    case 2: return 63;
    case 3: return 64;
    case 4: return 65;
    default: return 1 + int(below(200));
  }
}

Book Drawer::draw(int number) {
  for (;;) {
    // Draw each side's levels, one side empty now and then
    SideDraw sides[2];
    for (SideDraw& s : sides) {
      const double u = uniform();
      s.levels = u < 0.15 ? 0 : (u < 0.22 ? 1 : 2 + int(below(kMaxLevels - 1)));
      s.spacing = int(below(6));
      s.depth = int(below(4));
      for (int level = 1; level < s.levels; ++level) {
        s.gaps.push_back(gap_of(s.spacing));
        s.extent += s.gaps.back();
      }
    }
    if (sides[kBuy].levels == 0 && sides[kSell].levels == 0) continue;

    // Fit both sides in the band, buys below sells, trimming the longer one
    while (sides[kBuy].extent + sides[kSell].extent + 1 > kTopIndex) {
      trim(sides[kBuy].extent >= sides[kSell].extent ? sides[kBuy] : sides[kSell]);
    }

    // Place the best prices
    const int slack = kTopIndex - sides[kBuy].extent - sides[kSell].extent;
    int place = int(below(4));
    int buy_top = 0;
    int sell_bottom = 0;
    auto place_apart = [&](int distance) {
      buy_top = sides[kBuy].extent + int(below(uint64_t(slack - distance + 1)));
      sell_bottom = buy_top + distance;
    };
    if (place == 3 && slack < 2) place = 0;
    place_apart(place == 3 ? 2 + int(below(uint64_t(slack - 1))) : 1);
    if (place == 1) {
      const int first_row = (sides[kBuy].extent + 1 + kRowIndices - 1) / kRowIndices;
      const int last_row = (kTopIndex - sides[kSell].extent) / kRowIndices;
      if (first_row > last_row) {
        place = 0;
      } else {
        sell_bottom = kRowIndices * (first_row + int(below(uint64_t(last_row - first_row + 1))));
        buy_top = sell_bottom - 1;
      }
    }
    if (place == 2) {
      const int row = buy_top / kRowIndices + 1;
      const int low = std::max(buy_top + 1, row * kRowIndices);
      const int high = std::min(row * kRowIndices + kRowIndices - 1, kTopIndex - sides[kSell].extent);
      if (low > high)
        place = 0;
      else
        sell_bottom = low + int(below(uint64_t(high - low + 1)));
    }

    // Draw the shares of icebergs and auction-only classes, and the auction kind
    static const double kShares[] = {0.0, 0.1, 0.5, 1.0};
    const double iceberg_share = kShares[below(4)];
    const int classes = int(below(4));  // regular only, CO, IO, both
    const double class_share = kShares[1 + below(3)];
    const double co_share = classes == 1 || classes == 3 ? class_share / (classes == 3 ? 2 : 1) : 0.0;
    const double io_share = classes == 2 || classes == 3 ? class_share / (classes == 3 ? 2 : 1) : 0.0;
    int kind = int(below(3));
    if (co_share > 0)
      kind = bw::AUCTION_CLOSING;
    else if (io_share > 0)
      kind = int(below(2));
    auto class_of = [&](bool in_band) {
      const double u = uniform();
      if (u < co_share) return int(bw::CLASS_CO);
      if (in_band && u < co_share + io_share) return int(bw::CLASS_IO);
      return int(bw::CLASS_REGULAR);
    };

    // Lay out the levels from each side's best price
    SideShape shapes[2];
    bool priced[2] = {false, false};  // a side with a regular or CO order in band
    for (int side = kBuy; side <= kSell; ++side) {
      int index = side == kBuy ? buy_top : sell_bottom;
      for (int level = 0; level < sides[side].levels; ++level) {
        const int gap = level > 0 ? sides[side].gaps[size_t(level - 1)] : 0;
        index += side == kBuy ? -gap : gap;
        const int depth = sides[side].depth == 3 ? 1 + int(below(4)) : sides[side].depth + 1;
        std::vector<Order> orders;
        for (int k = 0; k < depth; ++k) {
          orders.push_back(order_at(side, index, class_of(true), uniform() < iceberg_share));
          if (orders.back().order_class != bw::CLASS_IO) priced[side] = true;
        }
        shapes[side].levels.push_back(orders);
      }
    }

    // Add market and through orders to one side at most, and only where the other
    // side has no regular or CO order, so that the book does not cross; a sell
    // outside the band beside a market or through buy would be a breach, so the
    // other side then has no outside orders
    int aggressive = -1;
    for (int side = kBuy; side <= kSell && aggressive < 0; ++side)
      if (!priced[1 - side] && uniform() < 0.6) aggressive = side;
    auto extra = [&](int side, bool market, bool through) {
      Order o = order_at(side, 0, class_of(false), false);
      o.market = market;
      if (!market) o.disp = uniform() < iceberg_share ? kDisplayed : 0;
      const bool above = (side == kBuy) == through;
      o.index = market ? bw::kRefIndex : (above ? kAboveBand + int(below(200)) : kBelowBand - int(below(200)));
      return o;
    };
    int counts[2][3] = {{0, 0, 0}, {0, 0, 0}};
    for (int side = kBuy; side <= kSell; ++side) {
      if (side == aggressive) {
        if (uniform() < 0.7) counts[side][0] = 1 + int(below(20));
        if (uniform() < 0.7) counts[side][1] = 1 + int(below(20));
      }
      if (aggressive != 1 - side && uniform() < 0.4) counts[side][2] = 1 + int(below(20));
      for (int k = 0; k < counts[side][0]; ++k) shapes[side].market.push_back(extra(side, true, false));
      for (int k = 0; k < counts[side][1]; ++k) shapes[side].through.push_back(extra(side, false, true));
      for (int k = 0; k < counts[side][2]; ++k) shapes[side].outside.push_back(extra(side, false, false));
    }

    // Keep the book within the order store and long enough to measure
    size_t orders = 0;
    size_t messages = 0;
    for (const SideShape& s : shapes) {
      for (const auto& level : s.levels) {
        orders += level.size();
        for (const Order& o : level) messages += o.order_class == bw::CLASS_REGULAR && is_iceberg(o) ? 2 : 1;
      }
      for (const std::vector<Order>* queue : {&s.market, &s.through, &s.outside}) {
        orders += queue->size();
        for (const Order& o : *queue) messages += o.order_class == bw::CLASS_REGULAR && is_iceberg(o) ? 2 : 1;
      }
    }
    if (orders > kMaxOrders || messages < kLeastMessages) continue;

    // Name the shape
    const Arrival arrival = Arrival(below(3));
    std::string name = "random " + std::to_string(number) + ": " + kKindNames[kind];
    for (int side = kBuy; side <= kSell; ++side) {
      const SideDraw& s = sides[side];
      name += side == kBuy ? "; buys " : "; sells ";
      const std::string best = std::to_string(side == kBuy ? buy_top : sell_bottom);
      if (s.levels == 0)
        name += "no levels";
      else if (s.levels == 1)
        name += "1 level at " + best + ", " + kDepthNames[s.depth] + (s.depth == 0 ? " order" : " orders");
      else
        name += std::to_string(s.levels) + " levels " + kSpacingNames[s.spacing] + " apart from " + best +
                (side == kBuy ? " down, " : " up, ") + kDepthNames[s.depth] + " a level";
      static const char* const kQueueNames[] = {" market", " through", " outside"};
      for (int q = 0; q < 3; ++q)
        if (counts[side][q]) name += ", " + std::to_string(counts[side][q]) + kQueueNames[q];
    }
    char shares[120];
    std::snprintf(shares, sizeof shares, "; icebergs %.0f%%, CO %.0f%%, IO %.0f%%; ", 100 * iceberg_share,
                  100 * co_share, 100 * io_share);
    name += std::string(shares) + (sides[kBuy].levels && sides[kSell].levels ? kPlaceNames[place] : "one side") +
            ", " + kArrivalNames[arrival];
    return assemble(name, kind, shapes, arrival, &rng_);
  }
}

// Mixed books that may trade: 30 to 59 levels a side of 1 to 4 orders near 900 and
// 1,100 with IO and CO levels among them, and up to 9 orders in each queue, shuffled
Book Drawer::draw_mixed(int number) {
  const int kind = below(2) ? bw::AUCTION_CLOSING : bw::AUCTION_OPENING;
  const bool closing = kind == bw::AUCTION_CLOSING;
  const double co_share = closing ? 0.15 : 0.0;
  SideShape shapes[2];
  std::string name = "mixed " + std::to_string(number) + ": " + kKindNames[kind];
  for (int side = kBuy; side <= kSell; ++side) {
    const int best = side == kBuy ? kBuyTop - 5 + int(below(11)) : kSellBottom - 5 + int(below(11));
    const int levels = 30 + int(below(30));
    int index = best;
    int orders = 0;
    for (int level = 0; level < levels; ++level) {
      const double u = uniform();
      const int order_class = u < 0.25 ? bw::CLASS_IO : (u < 0.25 + co_share ? bw::CLASS_CO : bw::CLASS_REGULAR);
      const int depth = 1 + int(below(4));
      shapes[side].levels.push_back(std::vector<Order>(size_t(depth), order_at(side, index, order_class, false)));
      orders += depth;
      index += side == kBuy ? -1 - int(below(4)) : 1 + int(below(4));
    }
    int counts[3];
    for (int& count : counts) count = int(below(10));
    auto queue_class = [&]() { return uniform() < co_share ? int(bw::CLASS_CO) : int(bw::CLASS_REGULAR); };
    std::vector<Order>* queues[3] = {&shapes[side].market, &shapes[side].through, &shapes[side].outside};
    for (int q = 0; q < 3; ++q)
      for (int k = 0; k < counts[q]; ++k) queues[q]->push_back(queue_of(side, 1, q == 0, q == 1, queue_class())[0]);
    name += (side == kBuy ? "; buys " : "; sells ") + std::to_string(levels) + " levels from " +
            std::to_string(best) + " holding " + std::to_string(orders) + " orders, " + std::to_string(counts[0]) +
            " market, " + std::to_string(counts[1]) + " through, " + std::to_string(counts[2]) + " outside";
  }
  Book book = assemble(name + "; shuffled", kind, shapes, SHUFFLED, &rng_);
  book.outcome = EITHER;
  return book;
}

void test_export_random(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  GapReport report;
  report.always = true;
  report.long_shown = kLongGapsShown;

  // Draw every book before any traffic, so that the shapes depend on the seed alone
  std::vector<Book> books = first_books();
  const size_t fixed = books.size();
  Drawer drawer(h.rng()());
  for (int number = 1; number <= kDrawnBooks; ++number) books.push_back(drawer.draw(number));
  for (int number = 1; number <= kMixedBooks; ++number) books.push_back(drawer.draw_mixed(number));
  std::printf("%zu fixed books, %d drawn books and %d drawn mixed books\n", fixed, kDrawnBooks, kMixedBooks);

  std::vector<std::pair<std::string, Figures>> results;
  for (const Book& book : books) {
    if (h.aborted()) break;
    results.push_back({book.name, run_book(h, book, report)});
  }

  // Check every book's figure, so that one miss does not hide the others
  std::string missed;
  size_t missed_count = 0;
  std::printf("export rate by book (cycles per export message, target 2; middle span against owed):\n");
  for (auto& entry : results) {
    const Figures& f = entry.second;
    std::printf("  %7.3f %6llu/%-6llu%s %s\n", f.sustained, (unsigned long long)f.span, (unsigned long long)f.due,
                f.met ? "       " : " missed", entry.first.c_str());
    if (!f.met) {
      missed += "\n    " + entry.first;
      ++missed_count;
    }
  }
  std::printf("%zu of %zu books miss the rate\n", missed_count, results.size());
  std::fflush(stdout);
  h.check(results.size() == books.size(), "every book measured");
  h.check(missed.empty(), "export rate target missed by these books:" + missed);
}

}  // namespace

void add_export_random_tests(std::map<std::string, TestFn>& registry) {
  registry["export_random"] = test_export_random;
}

}  // namespace tb
