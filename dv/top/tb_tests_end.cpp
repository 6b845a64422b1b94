// Random-end and end-meeting top-level tests
#include <cstdio>

#include "tb_harness.h"

namespace tb {

namespace {

constexpr uint64_t kMaxWindow = (uint64_t(1) << bw::kWindowBits) - 1;
constexpr int kWantDraws = 1000;

void write64(Harness& h, uint32_t addr, uint64_t value) {
  h.apb_write(addr, uint32_t(value));
  h.apb_write(addr + 4, uint32_t(value >> 32));
}

// Windows from 1 ns to the largest, spread over every power of two
uint64_t pick_window(Harness& h, int draw) {
  if (draw % 41 == 0) return 1;
  if (draw % 41 == 1) return kMaxWindow;
  int bits = 1 + int(h.below(bw::kWindowBits));
  uint64_t span = (uint64_t(1) << bits) - 1;
  return 1 + h.below(span);
}

// Every instrument draws once per round from a common scheduled end, with a fresh window
// and seed each round; the drawn ends that fall within the run uncross an empty book
void test_random_end(Harness& h) {
  const int instruments = h.params().num_instruments;
  const int rounds = (kWantDraws + instruments - 1) / instruments;
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  h.stage(bw::default_setup(100 * bw::kPriceScale));
  int draw = 0;
  uint64_t zero_seeds = 0;
  uint64_t fired = 0;
  for (int round = 0; round < rounds && !h.aborted(); ++round) {
    // Configure each instrument with its window and seed
    for (int i = 0; i < instruments; ++i, ++draw) {
      uint64_t window = pick_window(h, draw);
      uint32_t seed = h.below(16) == 0 ? 0u : uint32_t(h.rng()());
      if (!seed) ++zero_seeds;
      write64(h, bw::REG_RANDOM_WINDOW, window);
      h.apb_write(bw::REG_RANDOM_SEED, seed);
      h.command(i, bw::CMD_CONFIGURE);
    }

    // Open all with one scheduled end, so that every draw falls in one cycle
    uint64_t end = h.now() + (uint64_t(instruments) * 160 + 4000) * h.tod_step();
    write64(h, bw::REG_END, end);
    for (int i = 0; i < instruments; ++i) h.command(i, bw::CMD_OPEN);
    h.check(h.now() < end, "every instrument opened before the scheduled end");
    uint64_t uncrosses = h.model().uncrosses_done();
    while (h.now() < end + 10 * h.tod_step()) h.tick();
    h.drain();

    // Close what is still open; a drawn end that is due first is waited for
    for (int i = 0; i < instruments; ++i)
      if (h.model().phase(i) != bw::PH_CLOSED) h.command(i, bw::CMD_CLOSE);
    h.drain();
    fired += h.model().uncrosses_done() - uncrosses;
    std::printf("  round %d: %llu draws made, %llu matched exactly, %llu drawn ends fired so far\n", round,
                (unsigned long long)h.model().draws_made(), (unsigned long long)h.model().draws_matched(),
                (unsigned long long)fired);
    std::fflush(stdout);
  }
  char text[200];
  std::snprintf(text, sizeof text,
                "random end: %llu draws, %llu exact matches, %llu drawn ends fired, %llu zero seeds, step %llu ns",
                (unsigned long long)h.model().draws_made(), (unsigned long long)h.model().draws_matched(),
                (unsigned long long)fired, (unsigned long long)zero_seeds, (unsigned long long)h.tod_step());
  h.note(text);
  h.check(h.model().draws_made() >= uint64_t(kWantDraws), std::string("fewer than 1,000 draws: ") + text);
  h.check(h.model().draws_matched() == h.model().draws_made(), std::string("a draw differs: ") + text);
  h.check_registers();
}

}  // namespace

void add_end_tests(std::map<std::string, TestFn>& registry) { registry["random_end"] = test_random_end; }

}  // namespace tb
