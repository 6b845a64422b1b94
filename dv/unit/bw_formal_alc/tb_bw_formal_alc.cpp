// Allocation proof harness in simulation

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <vector>

#include "Vbw_formal_alc.h"
#include "bw_tb.h"

#ifndef BW_TB_ORDERS
#define BW_TB_ORDERS 2
#endif
#ifndef BW_TB_IO_ORDERS
#define BW_TB_IO_ORDERS 2
#endif

namespace {

constexpr int kOrders = BW_TB_ORDERS;
constexpr int kIoOrders = BW_TB_IO_ORDERS;
constexpr int kSlots = kOrders + kIoOrders;
constexpr int kSides = 2;
constexpr int kSellBase = 4;
constexpr int kTickW = 11;
constexpr int kBound = 96;
constexpr int kStepBound = 42;
constexpr int kCases = 400;
constexpr int kWatchdog = 400;

// Op codes and outcomes
constexpr int kCodeFence = 7;
constexpr int kCodeAuction = 8;
constexpr int kCodeFill = 9;
constexpr int kCodeExport = 11;
constexpr int kCodeDone = 12;
constexpr int kCodeExtension = 13;
constexpr int kTrade = 0;
constexpr int kExtend = 2;

// Place one order's quantity in a packed port of any width
void set_word(uint32_t &port, int index, uint32_t value) {
  if (index == 0) port = value;
}
void set_word(uint64_t &port, int index, uint32_t value) {
  port = (port & ~(uint64_t(0xffffffffu) << (32 * index))) | (uint64_t(value) << (32 * index));
}
template <std::size_t N>
void set_word(VlWide<N> &port, int index, uint32_t value) {
  port[index] = value;
}

struct Order {
  bool live;
  bool market;
  bool io;
  int tick;
  uint32_t qty;
};

struct Fill {
  int handle;
  uint32_t qty;
};

struct Book {
  Order order[kSides][kSlots];
  int outcome;
  int tick;
  bool use_ref;
  bool beyond;
};

class Bench {
 public:
  Bench(VerilatedContext *ctx, Vbw_formal_alc *top, uint64_t seed)
      : ctx_(ctx), top_(top), clock_(top, ctx), rng_(seed) {}

  int worst_latency() const { return worst_; }
  int io_trades() const { return io_trades_; }
  int worst_step() const { return worst_step_; }

  bool run(int index) {
    errors_ = 0;
    Book book = random_book();
    std::vector<Fill> expected[kSides];
    uint64_t extra = 0;
    int io_side = 0;
    uint64_t volume = reference(book, expected, extra, io_side);
    load(book);

    std::vector<Fill> seen[kSides];
    bool head_seen = false;
    bool fence_seen = false;
    int fences = 0;
    int fences_expected = book.outcome == kTrade ? 2 : (book.outcome == kExtend ? 0 : 1);
    std::vector<int> exported[kSides];
    bool done = false;
    int after_done = 0;
    int taken_at = -1;
    int stall_percent = int(rng_() % 80);
    bw_tb::Watchdog watchdog(kWatchdog - 1);
    watchdog.Start(clock_.cycle());
    for (int cycle = 0; !watchdog.Expired(clock_.cycle()) && after_done < 8; cycle++) {
      top_->op_ready_in = int(rng_() % 100) >= stall_percent;
      top_->port_ready_in = 0;
      for (int p = 0; p < 5; p++) top_->port_ready_in |= (int(rng_() % 100) >= stall_percent) << p;
      top_->clk = 0;
      top_->eval();
      if (taken_at < 0 && top_->decision_taken) taken_at = cycle;
      if (done) after_done++;
      if (top_->op_fire) {
        int code = top_->op_code;
        if (done) fail("op after the done op", code);
        if (code == kCodeAuction || code == kCodeExtension) {
          if (head_seen) fail("second auction op", code);
          if ((code == kCodeExtension) != (book.outcome == kExtend)) fail("wrong head op", code);
          head_seen = true;
        } else if (code == kCodeFill) {
          if (!head_seen || fence_seen) fail("fill outside the walk", code);
          int side = top_->op_side;
          seen[side].push_back({int(top_->op_handle), uint32_t(top_->op_fill_qty)});
        } else if (code == kCodeExport) {
          // The harness keeps its book, so the export names every live order once
          if (!head_seen || book.outcome == kExtend || (book.outcome == kTrade && fences != 1))
            fail("export outside the hand-off", code);
          exported[top_->op_side].push_back(int(top_->op_handle));
        } else if (code == kCodeFence) {
          if (!fence_seen) {
            int step = cycle - taken_at;
            worst_step_ = std::max(worst_step_, step);
            if (step > kStepBound) fail("first fence later than the step bound", step);
          }
          fence_seen = true;
          ++fences;
        } else if (code == kCodeDone) {
          if (!head_seen || fences != fences_expected) fail("done out of sequence", code);
          done = true;
          int latency = cycle - taken_at;
          if (!fence_seen) {
            worst_step_ = std::max(worst_step_, latency);
            if (latency > kStepBound) fail("extension's done op later than the step bound", latency);
          }
          worst_ = std::max(worst_, latency);
          if (latency > kBound) fail("done op later than the bound", latency);
        } else {
          fail("unexpected op", code);
        }
      }
      clock_.Rise();
      if (bw_tb::TakeAssertion(ctx_)) fail("assertion failed", cycle);
    }
    if (!done) fail("no done op before the watchdog", kWatchdog);
    if (uint64_t(top_->volume) != volume) fail("harness volume differs from the reference", long(top_->volume));
    if (uint64_t(top_->extra) != extra) fail("harness extra volume differs from the reference", long(top_->extra));
    if (int(top_->io_side) != io_side) fail("harness IO side differs from the reference", int(top_->io_side));

    // Export each live order once, the buy side first
    for (int s = 0; s < kSides; s++) {
      size_t live = 0;
      for (int i = 0; i < kSlots; i++) live += book.order[s][i].live;
      if (book.outcome != kExtend && exported[s].size() != live) fail("export count differs", long(exported[s].size()));
      std::vector<int> sorted = exported[s];
      std::sort(sorted.begin(), sorted.end());
      if (std::unique(sorted.begin(), sorted.end()) != sorted.end()) fail("order exported twice", s);
    }

    // Compare each side's fills with priority order from the reference
    for (int s = 0; s < kSides; s++) {
      if (seen[s].size() != expected[s].size()) fail("fill count differs", long(seen[s].size()));
      for (size_t i = 0; i < std::min(seen[s].size(), expected[s].size()); i++) {
        if (seen[s][i].handle != expected[s][i].handle) fail("fill out of priority order", seen[s][i].handle);
        if (seen[s][i].qty != expected[s][i].qty) fail("fill quantity differs", long(seen[s][i].qty));
      }
    }
    bool pass = errors_ == 0;
    if (book.outcome == kTrade && extra != 0) io_trades_++;
    if (!pass || index % 50 == 0)
      printf("case %d: %s, outcome %d, volume %llu, extra %llu, %zu buy and %zu sell fills\n", index,
             pass ? "PASS" : "FAIL", book.outcome, (unsigned long long)volume, (unsigned long long)extra,
             seen[0].size(), seen[1].size());
    return pass;
  }

 private:
  void fail(const char *what, long value) {
    if (errors_ < 10) printf("  %s (%ld)\n", what, value);
    errors_++;
  }

  Book random_book() {
    Book book{};
    int spread = 1 + int(rng_() % 8);
    for (int s = 0; s < kSides; s++) {
      for (int i = 0; i < kSlots; i++) {
        Order &o = book.order[s][i];
        o.io = i >= kOrders;
        o.live = rng_() % 5 != 0;
        o.market = !o.io && rng_() % 4 == 0;
        o.tick = 1000 + int(rng_() % spread);
        o.qty = 1 + uint32_t(rng_() % 15);
      }
    }
    int roll = int(rng_() % 10);
    book.outcome = roll < 7 ? kTrade : roll - 6;
    book.tick = 1000 + int(rng_() % spread);
    book.use_ref = rng_() % 2;
    book.beyond = rng_() % 2;
    return book;
  }

  // Walk each side in priority order: market queue, then levels from the best price to the uncross
  // tick. The side opposite the surplus then fills the extra volume from its IO levels in the same
  // order.
  uint64_t reference(const Book &book, std::vector<Fill> expected[kSides], uint64_t &extra, int &io_side) {
    uint64_t offered[kSides] = {0, 0};
    uint64_t offered_io[kSides] = {0, 0};
    std::vector<int> order[kSides];
    for (int s = 0; s < kSides; s++) {
      for (int i = 0; i < kSlots; i++) {
        const Order &o = book.order[s][i];
        bool eligible = o.live && (o.market || (s == 0 ? o.tick >= book.tick : o.tick <= book.tick));
        if (!eligible) continue;
        (o.io ? offered_io[s] : offered[s]) += o.qty;
        order[s].push_back(i);
      }
      std::stable_sort(order[s].begin(), order[s].end(), [&](int a, int b) {
        const Order &x = book.order[s][a];
        const Order &y = book.order[s][b];
        if (x.io != y.io) return y.io;
        if (x.market != y.market) return x.market;
        if (x.market) return false;
        return s == 0 ? x.tick > y.tick : x.tick < y.tick;
      });
    }
    uint64_t regular = std::min(offered[0], offered[1]);
    io_side = offered[0] > offered[1] ? 1 : 0;
    uint64_t surplus = offered[0] > offered[1] ? offered[0] - offered[1] : offered[1] - offered[0];
    extra = (book.outcome == kTrade && regular != 0) ? std::min(surplus, offered_io[io_side]) : 0;
    uint64_t volume = regular + extra;
    if (book.outcome != kTrade) return volume;
    for (int s = 0; s < kSides; s++) {
      uint64_t left = volume;
      for (int i : order[s]) {
        if (left == 0) break;
        if (book.order[s][i].io && (s != io_side || extra == 0)) break;
        uint32_t qty = book.order[s][i].qty;
        uint32_t fill = uint32_t(std::min<uint64_t>(qty, left));
        expected[s].push_back({(s == 0 ? 0 : kSellBase) + i, fill});
        left -= fill;
      }
    }
    return volume;
  }

  // Hold the book on the harness inputs through reset
  void load(const Book &book) {
    uint32_t live[kSides] = {0, 0};
    uint32_t market[kSides] = {0, 0};
    uint64_t ticks[kSides] = {0, 0};
    uint32_t io_live[kSides] = {0, 0};
    uint64_t io_ticks[kSides] = {0, 0};
    for (int s = 0; s < kSides; s++) {
      for (int i = 0; i < kOrders; i++) {
        const Order &o = book.order[s][i];
        live[s] |= uint32_t(o.live) << i;
        market[s] |= uint32_t(o.market) << i;
        ticks[s] |= uint64_t(o.tick) << (i * kTickW);
      }
      for (int i = 0; i < kIoOrders; i++) {
        const Order &o = book.order[s][kOrders + i];
        io_live[s] |= uint32_t(o.live) << i;
        io_ticks[s] |= uint64_t(o.tick) << (i * kTickW);
      }
    }
    top_->book_live_buy = live[0];
    top_->book_live_sell = live[1];
    top_->book_market_buy = market[0];
    top_->book_market_sell = market[1];
    top_->book_tick_buy = ticks[0];
    top_->book_tick_sell = ticks[1];
    for (int i = 0; i < kOrders; i++) {
      set_word(top_->book_qty_buy, i, book.order[0][i].qty);
      set_word(top_->book_qty_sell, i, book.order[1][i].qty);
    }
    top_->book_io_live_buy = io_live[0];
    top_->book_io_live_sell = io_live[1];
    top_->book_io_tick_buy = io_ticks[0];
    top_->book_io_tick_sell = io_ticks[1];
    for (int i = 0; i < kIoOrders; i++) {
      set_word(top_->book_io_qty_buy, i, book.order[0][kOrders + i].qty);
      set_word(top_->book_io_qty_sell, i, book.order[1][kOrders + i].qty);
    }
    top_->dec_pick_outcome = book.outcome;
    top_->dec_pick_tick = book.tick;
    top_->dec_pick_use_ref = book.use_ref;
    top_->dec_pick_beyond = book.beyond;
    top_->rst_n = 0;
    for (int i = 0; i < 3; i++) {
      top_->clk = 0;
      top_->eval();
      clock_.Rise();
    }
    top_->rst_n = 1;
  }

  VerilatedContext *ctx_;
  Vbw_formal_alc *top_;
  bw_tb::Clock<Vbw_formal_alc> clock_;
  std::mt19937_64 rng_;
  int errors_ = 0;
  int worst_ = 0;
  int io_trades_ = 0;
  int worst_step_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("allocation proof harness", seed);

  auto top = std::make_unique<Vbw_formal_alc>(ctx.get());
  Bench bench(ctx.get(), top.get(), seed);
  bw_tb::Tally tally;
  for (int i = 0; i < kCases; i++) tally.Count(bench.run(i));
  top->final();
  printf("slowest done op %d cycles after the decision, bound %d\n", bench.worst_latency(), kBound);
  printf("slowest first fence %d cycles after the decision, bound %d\n", bench.worst_step(), kStepBound);
  printf("%d trades filled an extra volume from IO orders\n", bench.io_trades());
  if (bench.io_trades() == 0) {
    printf("FAIL: no trade filled IO orders\n");
    return 1;
  }
  return tally.Finish(ctx.get());
}
