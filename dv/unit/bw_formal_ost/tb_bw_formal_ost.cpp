// Order store proof harness in simulation

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>

#include "Vbw_formal_ost.h"
#include "bw_tb.h"

namespace {

constexpr int kOrders = 8;
constexpr int kKeys = 16;
constexpr int kQtyMax = 7;
constexpr uint64_t kWatchdog = 2000000;
constexpr int kInitLimit = 200;
constexpr int kEvents = 7;
constexpr int kKinds = 8;
const char *const kKindNames[kKinds] = {"add",  "cancel", "modify kept or rejected", "modify moved",
                                        "fill", "purge",  "export",                  "first export"};
const char *const kEventNames[kEvents] = {"adds",           "cancels",        "fills and purges",
                                          "modifies kept",  "modifies moved", "moves back to their level",
                                          "exports"};

struct Case {
  const char *name;
  int record_percent;
  int add_percent;
  int cancel_percent;
  int fill_percent;
  int market_percent;
  int band_percent;
  int ready_percent;
  int cycles;
  bool reset_midway;
  // Send one op at a time from a quiet engine and time it to the next quiet cycle
  bool single;
};

class Bench {
 public:
  Bench(VerilatedContext *ctx, Vbw_formal_ost *top, uint64_t seed)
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
    if (quiet_points_ == 0 || runs_ == 0) fail("no quiet point or no run", quiet_points_);
    if (full_points_ == 0) fail("the book never held every handle", full_points_);
    printf("%s: %d quiet points, %d with every handle live, %d runs of fills, %d errors\n", c.name,
           quiet_points_, full_points_, runs_, errors_);
    return errors_ == 0;
  }

  // Longest single op of each kind, in cycles from the quiet cycle that sends it to
  // the next quiet cycle, as the step proofs count them
  void report_lengths() {
    for (int k = 0; k < kKinds; k++) {
      printf("single %s: %llu ops, longest %d cycles\n", kKindNames[k], (unsigned long long)timed_[k],
             longest_[k]);
    }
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
    // Limit prices 1 and 2 are the two in-band ticks, 0 and 3 lie through or outside the band
    top_->rec_price = top_->rec_market ? 0 : (pick(c.band_percent) ? 1 + (rng_() & 1) : (rng_() & 1 ? 3 : 0));
    top_->rec_key = rng_() % kKeys;
    top_->rec_qty = 1 + rng_() % kQtyMax;
    top_->rec_disp = pick(20) ? rng_() % (kQtyMax + 1) : 0;
    top_->fill_request = pause_ > 0 && pick(c.fill_percent);
    top_->fill_handle = rng_() % kOrders;
    top_->fill_any = pick(20);
    top_->fill_length = rng_() % kOrders;
    top_->fill_last_qty = rng_() % (kQtyMax + 1);
    // Fill, purge, export, or the first export of an iceberg
    top_->fill_kind = pick(60) ? 0 : 1 + rng_() % 3;
    top_->fill_tick = rng_() & 1;
    top_->msg_ready = pick(c.ready_percent);
    if (c.single) single_inputs();
    top_->clk = 0;
    top_->eval();
    if (c.single) single_time();

    if (top_->quiet) {
      quiet_points_++;
      if (top_->orders_live == kOrders) full_points_++;
      if (!top_->shadow_ok) fail("the reference book lost its shape", 0);
      if (!top_->free_ok) fail("free list or live count disagrees with the reference", 0);
      if (!top_->orders_ok) fail("an order's fields, quantities or links disagree", 0);
      if (!top_->levels_ok) fail("level entries disagree with the reference", 0);
      if (!top_->specials_ok) fail("special queues or side totals disagree", 0);
      if (!top_->hash_ok) fail("order-ID entries disagree with the live orders", 0);
      if (!top_->cache_ok) fail("a cached level or total disagrees with its table", 0);
    }
    bool was_run = top_->fill_run;
    for (int e = 0; e < kEvents; e++) events_[e] += (top_->events >> e) & 1;
    tick();
    if (!was_run && top_->fill_run) runs_++;
  }

  // Hold requests while an op is timed, take one of record or fill at a quiet cycle,
  // and keep egress ready low for at most one cycle at a time
  void single_inputs() {
    if (!ready_last_) top_->msg_ready = 1;
    ready_last_ = top_->msg_ready;
    top_->fill_any = 1;
    if (timing_) {
      top_->rec_request = 0;
      top_->fill_request = 0;
    } else if (pick(50)) {
      top_->rec_request = pick(60);
      top_->fill_request = !top_->rec_request;
    } else {
      top_->rec_request = 0;
      top_->fill_request = 0;
    }
  }

  void single_time() {
    if (timing_) {
      op_events_ |= top_->events;
      if (top_->quiet) {
        timing_ = false;
        int kind = op_kind_;
        if (kind == 2 && (op_events_ & (1 << 4))) kind = 3;
        // A fill, purge or export of a handle that is not live sends nothing
        if (op_events_ != 0 || kind < 4) {
          timed_[kind]++;
          if (int(cycle_ - op_start_) > longest_[kind]) longest_[kind] = int(cycle_ - op_start_);
        }
      }
    }
    if (!timing_ && top_->quiet && (top_->rec_request || top_->fill_request)) {
      timing_ = true;
      op_start_ = cycle_;
      op_events_ = 0;
      if (top_->rec_request) {
        op_kind_ = (top_->rec_kind == 1) ? 1 : ((top_->rec_kind == 2) ? 2 : 0);
      } else {
        op_kind_ = 4 + (top_->fill_kind > 2 ? 3 : top_->fill_kind);
      }
    }
  }

  VerilatedContext *ctx_;
  Vbw_formal_ost *top_;
  bw_tb::Clock<Vbw_formal_ost> clock_;
  bw_tb::Watchdog watchdog_{kWatchdog};
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int quiet_points_ = 0;
  int full_points_ = 0;
  int runs_ = 0;
  int pause_ = 0;
  uint64_t events_[kEvents] = {};
  bool timing_ = false;
  bool ready_last_ = true;
  int op_kind_ = 0;
  uint64_t op_start_ = 0;
  unsigned op_events_ = 0;
  uint64_t timed_[kKinds] = {};
  int longest_[kKinds] = {};
};

}  // namespace

int main(int argc, char **argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("order store proof harness", seed);

  auto top = std::make_unique<Vbw_formal_ost>(ctx.get());
  Bench bench(ctx.get(), top.get(), seed);
  const Case cases[] = {
      {"adds and cancels", 40, 60, 70, 5, 15, 70, 100, 40000, false, false},
      {"modify heavy", 40, 40, 20, 5, 15, 70, 100, 40000, false, false},
      {"fill heavy", 30, 70, 30, 30, 20, 70, 100, 40000, false, false},
      {"egress backpressure", 50, 55, 40, 10, 15, 70, 40, 40000, false, false},
      {"back to back", 95, 60, 40, 3, 15, 70, 100, 40000, false, false},
      {"reset mid traffic", 40, 55, 40, 10, 15, 70, 80, 40000, true, false},
      {"single ops", 100, 50, 40, 100, 15, 70, 60, 40000, false, true},
  };
  bw_tb::Tally tally;
  for (const Case &c : cases) tally.Record(c.name, bench.run(c));
  tally.Record("every kind of commit", bench.tally_events());
  bench.report_lengths();
  return tally.Finish(ctx.get());
}
