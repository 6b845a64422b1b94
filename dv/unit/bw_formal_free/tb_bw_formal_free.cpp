// Free list proof harness in simulation

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <set>
#include <string>

#include "Vbw_formal_free.h"
#include "bw_tb.h"

namespace {

constexpr int kOrders = 16;
constexpr uint64_t kWatchdog = 400000;

struct Case {
  const char *name;
  int take_percent;
  int give_percent;
  int cycles;
  bool reset_midway;
};

class Bench {
 public:
  Bench(VerilatedContext *ctx, Vbw_formal_free *top, uint64_t seed)
      : ctx_(ctx), top_(top), clock_(top, ctx), rng_(seed) {}

  // Run one case from reset; every check counts against it
  bool run(const Case &c) {
    printf("%s: start\n", c.name);
    fflush(stdout);
    errors_ = 0;
    takes_ = 0;
    gives_ = 0;
    empties_ = 0;
    reset(4 + int(rng_() % 4));
    for (int i = 0; i < c.cycles; i++) {
      if (c.reset_midway && i == c.cycles / 2) {
        printf("%s: reset with %zu handles live\n", c.name, live_.size());
        reset(1 + int(rng_() % 3));
      }
      step(pick(c.take_percent), pick(c.give_percent), int(rng_() % kOrders));
      if (watchdog_.Expired(cycle_)) {
        printf("%s: watchdog at cycle %llu\n", c.name, (unsigned long long)cycle_);
        errors_++;
        break;
      }
    }
    if (takes_ == 0 || gives_ == 0) {
      printf("%s: no traffic (%d takes, %d gives)\n", c.name, takes_, gives_);
      errors_++;
    }
    if (c.take_percent > c.give_percent && empties_ == 0) {
      printf("%s: the list never ran empty\n", c.name);
      errors_++;
    }
    printf("%s: %d takes, %d gives, empty %d times, %d errors\n", c.name, takes_, gives_, empties_, errors_);
    return errors_ == 0;
  }

 private:
  bool pick(int percent) { return int(rng_() % 100) < percent; }

  void reset(int cycles) {
    top_->rst_n = 0;
    for (int i = 0; i < cycles; i++) tick();
    top_->rst_n = 1;
    live_.clear();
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

  // Check the list against the live set before the edge, then apply the handshakes
  void step(bool take_request, bool give_request, int give_pick) {
    top_->take_request = take_request;
    top_->give_request = give_request;
    top_->give_pick = give_pick;
    top_->clk = 0;
    top_->eval();

    int free_expected = kOrders - int(live_.size());
    if (int(top_->free_count) != free_expected) fail("free count differs from the reference", top_->free_count);
    if (top_->ready && bool(top_->available) != (free_expected != 0)) fail("available differs", top_->available);
    if (top_->take) {
      int handle = int(top_->take_handle);
      if (handle >= kOrders) fail("handle out of range", handle);
      if (live_.count(handle)) fail("handle handed out twice", handle);
    }
    if (top_->give && !live_.count(give_pick)) fail("harness gave back a free handle", give_pick);
    if (live_.size() == size_t(kOrders)) empties_ += !top_->take_request ? 0 : 1;

    bool take = top_->take;
    int handle = int(top_->take_handle);
    bool give = top_->give;
    tick();
    if (take) {
      live_.insert(handle);
      takes_++;
    }
    if (give) {
      live_.erase(give_pick);
      gives_++;
    }
  }

  VerilatedContext *ctx_;
  Vbw_formal_free *top_;
  bw_tb::Clock<Vbw_formal_free> clock_;
  bw_tb::Watchdog watchdog_{kWatchdog};
  std::mt19937_64 rng_;
  std::set<int> live_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int takes_ = 0;
  int gives_ = 0;
  int empties_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("free list proof harness", seed);

  auto top = std::make_unique<Vbw_formal_free>(ctx.get());
  Bench bench(ctx.get(), top.get(), seed);
  const Case cases[] = {
      {"fill and drain", 70, 30, 20000, false},
      {"balanced", 50, 50, 20000, false},
      {"return heavy", 30, 70, 20000, false},
      {"bursts of takes", 90, 20, 20000, false},
      {"reset under traffic", 60, 40, 20000, true},
  };
  bw_tb::Tally tally;
  for (const Case &c : cases) tally.Record(c.name, bench.run(c));
  top->final();
  return tally.Finish(ctx.get());
}
