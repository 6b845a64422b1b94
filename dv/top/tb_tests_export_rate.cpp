// Residual export rate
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

  // Mirror of the buys on every third band index, measured last so that the books
  // above keep their handles and seed draws
  measure(side_book("240 sells alone on every third band index, no buys", kSell, 240, 3));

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
