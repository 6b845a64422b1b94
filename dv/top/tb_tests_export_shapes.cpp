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

// Levels of one side and class plane: the first band index, the step to the next
// level, the order count of each level, and classes given level by level in rotation
struct Plane {
  int side = kBuy;
  int first = 0;
  int step = 1;
  std::vector<int> sizes;
  std::vector<int> classes = {bw::CLASS_REGULAR};
};

std::vector<int> repeat(int levels, int size) { return std::vector<int>(size_t(levels), size); }

// Step away from the best price on a side
int away(int side, int distance) { return side == kBuy ? -distance : distance; }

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
        o.index = p.first + p.step * int(level);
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
