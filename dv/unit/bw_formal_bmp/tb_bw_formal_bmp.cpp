// Bitmap proof harness in simulation

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>

#include "Vbw_formal_bmp.h"
#include "bw_tb.h"

namespace {

constexpr int kRows = 32;
constexpr int kWordBits = 64;

struct Case {
  const char *name;
  int cycles;
  int engine_percent;
  int set_percent;
  int walk_percent;
  int continue_percent;
  int scan_percent;
  int low_percent;
  bool edges;
  bool reset_midway;
};

struct Counts {
  long changes = 0;
  long fills = 0;
  long searches = 0;
  long continued = 0;
  long answers = 0;
  long fast = 0;
  long crossed = 0;
  long scans = 0;
};

class Bench {
 public:
  Bench(VerilatedContext *ctx, Vbw_formal_bmp *top, uint64_t seed)
      : ctx_(ctx), top_(top), clock_(top, ctx), rng_(seed) {}

  bool run(const Case &c) {
    printf("%s: start\n", c.name);
    fflush(stdout);
    errors_ = 0;
    counts_ = Counts();
    reset();
    for (int cycle = 0; cycle < c.cycles && errors_ == 0; cycle++) {
      if (c.reset_midway && cycle == c.cycles / 2) {
        printf("%s: reset under traffic\n", c.name);
        reset();
      }
      step(c);
    }
    quiet();
    if (counts_.changes == 0 || counts_.fills == 0) fail("no change or no fill with a write-back", counts_.fills);
    if (counts_.answers == 0 || counts_.continued == 0) fail("no continued search", counts_.continued);
    if (counts_.fast == 0 || counts_.crossed == 0) fail("no fast answer or no row crossing", counts_.crossed);
    if (c.scan_percent > 0 && counts_.scans == 0) fail("no scan answer", 0);
    printf("%s: %ld changes, %ld fills with a write-back, %ld searches, %ld continued, %ld answers, %ld next-cycle, "
           "%ld crossing a row, %ld scan rows, %d errors\n",
           c.name, counts_.changes, counts_.fills, counts_.searches, counts_.continued, counts_.answers, counts_.fast,
           counts_.crossed, counts_.scans, errors_);
    return errors_ == 0;
  }

 private:
  int roll() { return int(rng_() % 100); }

  void fail(const char *what, long value) {
    if (errors_ < 10) printf("  cycle %llu: %s (%ld)\n", (unsigned long long)clock_.cycle(), what, value);
    errors_++;
  }

  void tick() {
    clock_.Rise();
    if (bw_tb::TakeAssertion(ctx_)) fail("assertion failed", 0);
    clock_.Fall();
  }

  void idle() {
    top_->eng_request = 0;
    top_->scan_request = 0;
    top_->buy_request = 0;
    top_->sell_request = 0;
  }

  void reset() {
    top_->rst_n = 0;
    idle();
    for (int i = 0; i < 4; i++) tick();
    top_->rst_n = 1;
    for (int i = 0; i < 8 && !top_->init_done; i++) tick();
    if (!top_->init_done) fail("initialization did not finish", 0);
  }

  // Pick a tick: near the ends of a few rows, or anywhere in them
  int pick_tick(const Case &c) {
    static const int kEdgeRows[] = {0, 1, 2, 3, 15, 16, 29, 30, 31};
    static const int kEdgeBits[] = {0, 1, 2, 61, 62, 63};
    int row = kEdgeRows[rng_() % 9];
    if (!c.edges && roll() < 30) row = int(rng_() % kRows);
    int bit = (c.edges || roll() < 50) ? kEdgeBits[rng_() % 6] : int(rng_() % kWordBits);
    return row * kWordBits + bit;
  }

  void present(const Case &c) {
    top_->eng_request = roll() < c.engine_percent;
    top_->eng_set = roll() < c.set_percent;
    top_->eng_instrument = roll() < 80 ? 0 : 1;
    top_->eng_side = rng_() & 1;
    top_->eng_io = roll() < 25;
    top_->eng_tick = pick_tick(c);
    top_->sum_instrument = rng_() & 1;
    top_->scan_request = roll() < c.scan_percent;
    top_->scan_low = roll() < c.low_percent;
    top_->scan_instrument = roll() < 80 ? 0 : 1;
    top_->scan_row = pick_tick(c) / kWordBits;
    top_->buy_request = roll() < c.walk_percent;
    top_->buy_continue = roll() < c.continue_percent;
    top_->buy_instrument = roll() < 80 ? 0 : 1;
    top_->buy_side = roll() < 80 ? 0 : 1;
    top_->buy_io = roll() < 25;
    top_->buy_tick = pick_tick(c);
    top_->buy_down = roll() < 70;
    top_->sell_request = roll() < c.walk_percent;
    top_->sell_continue = roll() < c.continue_percent;
    top_->sell_instrument = roll() < 80 ? 0 : 1;
    top_->sell_side = roll() < 80 ? 1 : 0;
    top_->sell_io = roll() < 25;
    top_->sell_tick = pick_tick(c);
    top_->sell_down = roll() < 30;
  }

  void count() {
    counts_.changes += top_->eng_fire;
    counts_.fills += top_->eng_fill_writeback;
    counts_.searches += top_->buy_fire + top_->sell_fire;
    counts_.continued += top_->buy_fire_continued + top_->sell_fire_continued;
    counts_.answers += top_->buy_answer + top_->sell_answer;
    counts_.fast += top_->buy_answer_fast + top_->sell_answer_fast;
    counts_.crossed += top_->buy_answer_crossed + top_->sell_answer_crossed;
    counts_.scans += top_->scan_answer;
  }

  void step(const Case &c) {
    present(c);
    top_->eval();
    count();
    tick();
  }

  // Let every open search and scan finish
  void quiet() {
    idle();
    for (int i = 0; i < 32; i++) {
      top_->eval();
      count();
      tick();
    }
  }

  VerilatedContext *ctx_;
  Vbw_formal_bmp *top_;
  bw_tb::Clock<Vbw_formal_bmp> clock_;
  std::mt19937_64 rng_;
  Counts counts_;
  int errors_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("bitmap proof harness", seed);

  auto top = std::make_unique<Vbw_formal_bmp>(ctx.get());
  Bench bench(ctx.get(), top.get(), seed);
  const Case cases[] = {
      {"busy rows", 40000, 40, 60, 50, 60, 10, 50, false, false},
      {"row edges", 40000, 30, 55, 60, 85, 5, 50, true, false},
      {"no scan", 40000, 40, 50, 60, 80, 0, 0, true, false},
      {"low scans", 40000, 25, 60, 30, 70, 40, 90, false, false},
      {"reset under traffic", 20000, 40, 60, 50, 70, 10, 50, false, true},
  };
  bw_tb::Tally tally;
  for (const Case &c : cases) tally.Record(c.name, bench.run(c));
  top->final();
  return tally.Finish(ctx.get());
}
