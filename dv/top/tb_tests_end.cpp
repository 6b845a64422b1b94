// Random-end and end-meeting top-level tests
#include <algorithm>
#include <cstdio>
#include <cstdlib>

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

struct Resting {
  int instrument;
  int session;
  uint64_t coid;
  int side;
  bool market;
};

// Random traffic over the second release's book mechanisms: modifies of live orders that
// keep or lose their place and move between places, icebergs, through and outside orders
// that breach beyond the band, random ends and extensions, each auction exported
void test_mechanisms(Harness& h) {
  const int instruments = std::min(8, h.params().num_instruments);
  const int64_t tick = 1000000;
  uint64_t records = 20000;
  if (const char* arg = std::getenv("BW_RECORDS")) records = std::strtoull(arg, nullptr, 0);
  std::vector<Resting> live;
  // Mode per call: 0 and 1 as drawn, 2 and 3 drift out of the collar, 4 and 5 thin one side
  std::vector<int> mode(size_t(instruments), 0);
  auto ref = [](int i) { return int64_t(100 + i) * bw::kPriceScale; };

  auto setup = [&](int i) {
    bw::InstrSetup s = bw::default_setup(ref(i));
    if (i % 4 == 1) s.lot_size = 10;
    s.collar_low = 1004;
    s.collar_high = 1044;
    s.ext_step = 8;
    s.ext_max = 1;
    s.ext_duration = 4000;
    s.end = h.now() + 20000 + h.below(30000);
    return s;
  };
  for (int i = 0; i < instruments; ++i) {
    h.stage(setup(i));
    write64(h, bw::REG_RANDOM_WINDOW, i % 2 ? 1 + h.below(20000) : 0);
    h.apb_write(bw::REG_RANDOM_SEED, uint32_t(h.rng()()));
    h.command(i, bw::CMD_CONFIGURE);
    h.command(i, bw::CMD_OPEN);
  }

  auto pick_price = [&](int i, int side) {
    double u = h.uniform();
    int m = mode[size_t(i)];
    double through = (m == 4 && side == 0) || (m == 5 && side == 1) ? 0.3 : 0.05;
    int offset;
    if (u < through)
      offset = side == 0 ? 1030 + int(h.below(40)) : -1030 - int(h.below(40));
    else if (u < through + 0.03)
      offset = side == 0 ? -1030 - int(h.below(40)) : 1030 + int(h.below(40));
    else
      offset = int(h.below(40)) - 20 + (m == 2 ? 30 : 0) - (m == 3 ? 30 : 0);
    return ref(i) + int64_t(offset) * tick;
  };
  auto pick_side = [&](int i) {
    int m = mode[size_t(i)];
    if (m == 4) return h.uniform() < 0.85 ? 0 : 1;
    if (m == 5) return h.uniform() < 0.85 ? 1 : 0;
    return int(h.below(2));
  };

  uint64_t modifies = 0;
  for (uint64_t n = 0; n < records && !h.aborted(); ++n) {
    while (!h.ingress_idle()) h.tick();
    if (n % 3000 == 0) {
      h.set_egress(n % 6000 ? EGRESS_RANDOM : EGRESS_READY, 0.7);
      h.set_ingress(h.uniform() < 0.5 ? 0.0 : 0.05, h.uniform() < 0.5 ? 0.0 : 0.3);
    }
    int i = int(h.below(uint64_t(instruments)));
    uint32_t lot = i % 4 == 1 ? 10 : 1;
    bw::RecordFields f;
    double u = h.uniform();
    std::vector<size_t> mine;
    for (size_t k = 0; k < live.size(); ++k)
      if (live[k].instrument == i) mine.push_back(k);
    if (u < 0.45 || mine.empty()) {
      f.kind = bw::KIND_ADD;
      f.side = pick_side(i);
      f.otype = h.uniform() < 0.08 ? 1 : 0;
      f.price = f.otype ? 0 : pick_price(i, f.side);
      f.qty = lot * uint32_t(1 + h.below(30));
      if (h.uniform() < 0.2) f.disp = lot * uint32_t(h.below(f.qty / lot + 1));
      f.coid = h.new_coid();
      f.session = int(h.below(bw::kSessions));
      live.push_back(Resting{i, f.session, f.coid, f.side, f.otype == 1});
    } else {
      size_t k = mine[size_t(h.below(mine.size()))];
      Resting o = live[k];
      f.session = o.session;
      f.coid = o.coid;
      f.side = o.side;
      f.otype = o.market ? 1 : 0;
      if (u < 0.85) {
        // Modify: keep the price or move it, lower, keep or raise the quantity
        ++modifies;
        f.kind = bw::KIND_MODIFY;
        f.price = o.market ? 0 : pick_price(i, o.side);
        f.qty = lot * uint32_t(1 + h.below(30));
        if (h.uniform() < 0.25) f.disp = lot * uint32_t(h.below(f.qty / lot + 1));
        if (h.uniform() < 0.03) f.side ^= 1;
        if (h.uniform() < 0.02) f.qty = 0;
      } else {
        f.kind = bw::KIND_CANCEL;
        live[k] = live.back();
        live.pop_back();
      }
    }
    f.instrument = i;
    f.seq = h.next_seq(f.session);
    h.send_record(f);

    // Reopen handed-off instruments; their books left with the export
    if (n % 200 == 199) {
      h.drain();
      for (int j = 0; j < instruments; ++j) {
        if (h.model().phase(j) != bw::PH_HANDED_OFF) continue;
        std::vector<Resting> keep;
        for (auto& r : live)
          if (r.instrument != j) keep.push_back(r);
        live.swap(keep);
        bw::InstrSetup s = setup(j);
        mode[size_t(j)] = int(h.below(6));
        write64(h, bw::REG_END, s.end);
        h.command(j, bw::CMD_OPEN);
      }
    }
    if (n % 5000 == 4999) {
      std::printf("  %llu records, %llu modifies, %llu messages checked, %llu uncrosses, %llu draws\n",
                  (unsigned long long)(n + 1), (unsigned long long)modifies,
                  (unsigned long long)h.model().messages_matched(), (unsigned long long)h.model().uncrosses_done(),
                  (unsigned long long)h.model().draws_made());
      std::fflush(stdout);
    }
  }
  h.set_egress(EGRESS_READY);
  h.drain();
  for (int j = 0; j < instruments; ++j)
    if (h.model().phase(j) != bw::PH_CLOSED) h.command(j, bw::CMD_CLOSE);
  h.drain();
  h.check_registers();
  h.check(h.model().orders_live() == 0, "every order exported or purged");
  h.check(h.model().draws_made() == h.model().draws_matched(), "every draw matched");
}

}  // namespace

void add_end_tests(std::map<std::string, TestFn>& registry) {
  registry["random_end"] = test_random_end;
  registry["mechanisms"] = test_mechanisms;
}

}  // namespace tb
