// Order store queue proof harness from reset in simulation

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>

#include "Vbw_formal_ost_queue.h"
#include "bw_tb.h"

namespace {

constexpr int kOrders = 8;
constexpr int kQueues = 30;
constexpr uint64_t kWatchdog = 2000000;
constexpr int kInitLimit = 200;
constexpr int kEvents = 6;
const char *const kEventNames[kEvents] = {"adds",           "cancels",      "fills and purges",
                                          "modifies kept", "modifies moved", "moves back to their level"};

struct Case {
  const char *name;
  int record_percent;
  int add_percent;
  int cancel_percent;
  int fill_percent;
  int market_percent;
  int ready_percent;
  int cycles;
  bool reset_midway;
};

class Bench {
 public:
  Bench(VerilatedContext *ctx, Vbw_formal_ost_queue *top, uint64_t seed)
      : ctx_(ctx), top_(top), clock_(top, ctx), rng_(seed) {}

  // Run one case from reset; the harness checks the book at every quiet point
  bool run(const Case &c) {
    printf("%s: start\n", c.name);
    fflush(stdout);
    errors_ = 0;
    quiet_points_ = runs_ = full_points_ = 0;
    reset(4 + int(rng_() % 4));
    for (int i = 0; i < c.cycles && errors_ == 0; i++) {
      if (c.reset_midway && i == c.cycles / 2) {
        printf("%s: reset with %d orders live\n", c.name, int(top_->orders_live));
        reset(1 + int(rng_() % 3));
      }
      step(c);
      if (watchdog_.Expired(cycle_)) {
        fail("watchdog", 0);
        break;
      }
    }
    if (quiet_points_ == 0 || runs_ == 0) fail("no quiet point or no run of fills", quiet_points_);
    if (full_points_ == 0) fail("the book never held every handle", full_points_);
    printf("%s: %d quiet points, %d with every handle live, %d runs of fills, %d errors\n", c.name,
           quiet_points_, full_points_, runs_, errors_);
    return errors_ == 0;
  }

  // Every kind of commit must have been seen over all cases
  bool tally_events() {
    bool all = true;
    for (int e = 0; e < kEvents; e++) {
      printf("committed %s: %llu\n", kEventNames[e], (unsigned long long)events_[e]);
      if (events_[e] == 0) all = false;
    }
    return all;
  }

 private:
  bool pick(int percent) { return int(rng_() % 100) < percent; }

  void reset(int cycles) {
    top_->rst_n = 0;
    top_->rec_request = 0;
    top_->fill_request = 0;
    for (int i = 0; i < cycles; i++) tick();
    top_->rst_n = 1;
    int wait = 0;
    while (!top_->init_done) {
      tick();
      if (++wait > kInitLimit) {
        fail("init_done never rose", wait);
        return;
      }
    }
  }

  void tick() {
    clock_.Cycle();
    cycle_++;
    if (bw_tb::TakeAssertion(ctx_)) {
      printf("assertion failed at cycle %llu\n", (unsigned long long)cycle_);
      errors_++;
    }
  }

  void fail(const char *what, int value) {
    if (errors_ < 10) printf("  cycle %llu: %s (%d)\n", (unsigned long long)cycle_, what, value);
    errors_++;
  }

  // Draw the free inputs, check the book at a quiet point, then clock
  void step(const Case &c) {
    int kind = pick(c.add_percent) ? 0 : (pick(c.cancel_percent) ? 1 : 2);
    // Send records in bursts with pauses between them, so the engine falls quiet
    if (pause_ > 0) {
      pause_--;
    } else if (pick(c.record_percent / 8 + 1)) {
      pause_ = 20 + int(rng_() % 30);
    }
    top_->rec_request = pause_ == 0 && pick(c.record_percent);
    top_->rec_kind = kind == 0 ? (rng_() & 1 ? 0 : 3) : kind;
    top_->rec_side = rng_() & 1;
    top_->rec_market = pick(c.market_percent);
    top_->rec_tick = rng_() & 1;
    top_->rec_key = rng_() % 16;
    top_->rec_qty = rng_() & 3;
    top_->rec_disp = pick(20);
    top_->fill_request = pause_ > 0 && pick(c.fill_percent);
    top_->fill_queue = rng_() % kQueues;
    top_->fill_length = rng_() % kOrders;
    top_->fill_last_qty = rng_() & 3;
    top_->fill_purge = pick(15);
    top_->msg_ready = pick(c.ready_percent);
    top_->clk = 0;
    top_->eval();

    if (top_->quiet) {
      quiet_points_++;
      if (top_->orders_live == kOrders) full_points_++;
      if (!top_->links_ok) fail("queue links broken", 0);
      if (!top_->orders_ok) fail("an order disagrees with its queue", 0);
      if (!top_->once_ok) fail("a live handle is not in exactly one queue", 0);
      if (!top_->levels_ok) fail("level entries inconsistent", 0);
      if (!top_->hash_ok) fail("order-ID entries disagree with the live handles", 0);
      if (!top_->count_ok) fail("counts or totals disagree", 0);
      if (!top_->state_ok) fail("free list, level placement or caches disagree with the tables", 0);
    }
    bool was_run = top_->fill_run;
    for (int e = 0; e < kEvents; e++) events_[e] += (top_->events >> e) & 1;
    tick();
    if (!was_run && top_->fill_run) runs_++;
  }

  VerilatedContext *ctx_;
  Vbw_formal_ost_queue *top_;
  bw_tb::Clock<Vbw_formal_ost_queue> clock_;
  bw_tb::Watchdog watchdog_{kWatchdog};
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int quiet_points_ = 0;
  int full_points_ = 0;
  int runs_ = 0;
  int pause_ = 0;
  uint64_t events_[kEvents] = {};
};

}  // namespace

int main(int argc, char **argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("order store queue proof harness", seed);

  auto top = std::make_unique<Vbw_formal_ost_queue>(ctx.get());
  Bench bench(ctx.get(), top.get(), seed);
  const Case cases[] = {
      {"adds and cancels", 40, 60, 70, 5, 15, 100, 40000, false},
      {"modify heavy", 40, 40, 20, 5, 15, 100, 40000, false},
      {"fill heavy", 30, 70, 30, 30, 20, 100, 40000, false},
      {"egress backpressure", 50, 55, 40, 10, 15, 40, 40000, false},
      {"back to back", 95, 60, 40, 3, 15, 100, 40000, false},
      {"reset mid traffic", 40, 55, 40, 10, 15, 80, 40000, true},
  };
  bw_tb::Tally tally;
  for (const Case &c : cases) tally.Record(c.name, bench.run(c));
  tally.Record("every kind of commit", bench.tally_events());
  return tally.Finish(ctx.get());
}
