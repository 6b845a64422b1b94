// Ingress rate against ends of wide books
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <string>
#include <vector>

#include "tb_cover.h"
#include "tb_harness.h"
#include "tb_order.h"

namespace tb {

namespace {

using bw::RecordFields;

constexpr uint64_t kFarEnd = uint64_t(1) << 62;
constexpr uint32_t kNoIndicatives = 0xFFFFFFFFu;
constexpr double kTreadyTarget = 0.02;

// Feed instruments rest on three prices a side next to the reference
constexpr int kFeedLevelsPerSide = 3;
constexpr int kLevelMargin = 32;

// A wide book ends on a chain of extensions and then hands off with no trade. Its
// equilibrium sits at band index 1,060, above the collar for every extension of the
// chain, and its buys reach down from there.
constexpr int kEquilibriumIndex = 1060;
constexpr int kCollarLow = 1004;
constexpr int kCollarHigh = 1044;
constexpr int kExtensions = 8;
constexpr int kMaxBookPrices = 1000;
constexpr int kMaxSingleBookPrices = 2000;

// Ends of the first phase come this many cycles after the previous book's, on top of its L
constexpr uint64_t kChainGap = 100;

// A phase fails when its books are not handed off this many cycles after their last end
constexpr uint64_t kHandOffLimit = 1000000;

int instrument_of(const bw::Msg& m) { return m[4] | (m[5] << 8); }

struct Resting {
  int instrument;
  int session;
  uint64_t coid;
};

// One add of a wide book, made when it is sent so that its sequence number follows
// the records sent before it
struct PlannedAdd {
  int instrument;
  int session;
  int side;
  int index;
  uint32_t qty;
};

// Adds of one wide book: sells from the equilibrium up, buys from just below it down,
// and one buy of 5 at the top sell that crosses every sell
std::vector<PlannedAdd> wide_book(int instrument, int prices) {
  const int sells = std::min(prices / 2, bw::kBandTicks - kEquilibriumIndex);
  const int buys = prices - sells;
  std::vector<PlannedAdd> adds;
  for (int k = 0; k < std::max(sells, buys); ++k) {
    if (k < sells) adds.push_back(PlannedAdd{instrument, k % bw::kSessions, 1, kEquilibriumIndex + k, 10});
    if (k < buys) adds.push_back(PlannedAdd{instrument, (k + 5) % bw::kSessions, 0, kEquilibriumIndex - 1 - k, 10});
  }
  adds.push_back(PlannedAdd{instrument, 9, 0, kEquilibriumIndex + sells - 1, 5});
  return adds;
}

bw::InstrSetup wide_setup(int instrument, uint64_t end, uint64_t extension) {
  bw::InstrSetup s = bw::default_setup(ref_of(instrument));
  s.collar_low = kCollarLow;
  s.collar_high = kCollarHigh;
  s.ext_step = 1;
  s.ext_max = kExtensions;
  s.ext_duration = extension;
  s.end = end;
  return s;
}

void open_quiet(Harness& h, int instrument, const bw::InstrSetup& s) {
  h.stage(s);
  h.apb_write(bw::REG_IND_INTERVAL, kNoIndicatives);
  h.command(instrument, bw::CMD_CONFIGURE);
  h.command(instrument, bw::CMD_OPEN);
}

// One phase: which wide instruments, their book size, and the first end of each as
// cycles after the first
struct Phase {
  std::string name;
  std::vector<int> instruments;
  int prices = 0;
  std::vector<uint64_t> offsets;
};

// Counts of cycles and of the longest stretch with tready low
struct TreadyCount {
  uint64_t cycles = 0;
  uint64_t low = 0;
  uint64_t run = 0;
  uint64_t longest = 0;
  uint64_t longest_end_cycle = 0;
  void add(bool ready, uint64_t cycle) {
    ++cycles;
    if (ready) {
      run = 0;
      return;
    }
    ++low;
    ++run;
    if (run > longest) {
      longest = run;
      longest_end_cycle = cycle;
    }
  }
  double share() const { return cycles ? double(low) / double(cycles) : 1.0; }
};

void test_tready_ends(Harness& h) {
  const int instruments = h.params().num_instruments;
  const int wide_count = std::max(
      2, std::min(4, (h.params().num_levels - 2 * kFeedLevelsPerSide * instruments - kLevelMargin) / kMaxBookPrices));
  const int feed_first = wide_count;
  const int feed_count = instruments - wide_count;
  if (feed_count < 2) {
    h.error("the test needs at least " + std::to_string(wide_count + 2) + " instruments");
    return;
  }
  const int wide_levels = h.params().num_levels - 2 * kFeedLevelsPerSide * feed_count - kLevelMargin;
  const int book_prices = std::min(kMaxBookPrices, wide_levels / wide_count);
  const int single_prices = std::min(kMaxSingleBookPrices, wide_levels);
  const int target_live = h.params().num_orders * 3 / 4 - std::max(wide_count * (book_prices + 1), single_prices + 1);
  uint64_t records = 200000;
  if (const char* arg = std::getenv("BW_RECORDS")) records = std::strtoull(arg, nullptr, 0);
  const uint64_t step = h.tod_step();

  // Phases: ends one after another, ends in one cycle, one book of twice the size
  std::vector<Phase> phases(3);
  phases[0].name = "one after another";
  phases[1].name = "in one cycle";
  phases[2].name = "one book";
  for (int w = 0; w < wide_count; ++w) {
    phases[0].instruments.push_back(w);
    phases[0].offsets.push_back(uint64_t(w) * (uint64_t(book_prices) + kChainGap));
    phases[1].instruments.push_back(w);
    phases[1].offsets.push_back(0);
  }
  phases[0].prices = book_prices;
  phases[1].prices = book_prices;
  phases[2].instruments.push_back(0);
  phases[2].offsets.push_back(0);
  phases[2].prices = single_prices;

  // Space the extensions so that the three phases take about as many records as the
  // tready test, with about two periods of each left for building and exporting
  const uint64_t phase_cycles = records * bw::kRecordBeats / phases.size();
  const uint64_t period = phase_cycles / (kExtensions + 3);
  char text[400];
  std::snprintf(text, sizeof text,
                "%d wide instruments, books of %d prices (one book of %d), %d feed instruments holding %d orders, "
                "%d extensions every %llu cycles per chain",
                wide_count, book_prices, single_prices, feed_count, target_live, kExtensions,
                (unsigned long long)period);
  h.note(text);

  // Open the feed instruments and fill the store
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  for (int i = feed_first; i < instruments; ++i) {
    bw::InstrSetup s = bw::default_setup(ref_of(i));
    s.end = kFarEnd;
    open_quiet(h, i, s);
  }
  auto passive = [&](int instrument, int side) {
    int offset = 1 + int(h.below(kFeedLevelsPerSide));
    return price_at(instrument, side == 0 ? bw::kRefIndex - offset : bw::kRefIndex + offset);
  };
  std::vector<Resting> live;
  for (int k = 0; k < target_live; ++k) {
    int instrument = feed_first + k % feed_count;
    int side = (k / feed_count) % 2;
    RecordFields f = add_order(h, instrument, k % bw::kSessions, side, passive(instrument, side), 10);
    live.push_back(Resting{instrument, f.session, f.coid});
    h.send_record(f);
  }
  h.drain();
  h.check(h.model().orders_live() == target_live, "feed orders resting");

  // Every end of the run, and the cycle count while the feed runs
  std::vector<EndTiming> ends;
  std::vector<size_t> phase_first_end;
  std::vector<TreadyCount> phase_count(phases.size());
  TreadyCount total;
  size_t mark = h.seen().size();
  uint64_t sent = 0;

  // The model takes each result with the book it was decided on, so L is read there
  std::vector<int> planned(size_t(feed_first), 0);
  int results_checked = 0;
  int baseline_results = 0;
  h.on_message = [&](const bw::Msg& m) {
    int instrument = instrument_of(m);
    if ((m[0] != bw::MSG_AUCTION && m[0] != bw::MSG_EXTENSION) || instrument >= feed_first) return;
    ++results_checked;
    int distinct = h.model().distinct_prices(instrument);
    h.check(distinct == planned[size_t(instrument)], "instrument " + std::to_string(instrument) + " decided on " +
                                                         std::to_string(distinct) + " prices, planned " +
                                                         std::to_string(planned[size_t(instrument)]));
  };
  uint64_t wide_orders = 0;

  // The time of day rises by one step a cycle, so the cycle that reaches an end
  // follows from any cycle and its time
  auto reach_cycle = [&](uint64_t end) {
    uint64_t ahead = end > h.now() ? (end - h.now() + step - 1) / step : 0;
    return h.cycle() + ahead;
  };

  // One feed record, a fifth of them invalid as in the tready test
  auto feed_record = [&](uint64_t n) {
    int session = int(h.below(bw::kSessions));
    if (n % 5 == 4) {
      int instrument = feed_first + int(h.below(uint64_t(feed_count)));
      RecordFields f = add_order(h, instrument, session, 0, passive(instrument, 0), 10);
      Fault fault;
      switch (h.below(6)) {
        case 0: fault.bad_crc = true; h.set_seq(session, f.seq); break;
        case 1: fault.beats = 4; h.set_seq(session, f.seq); break;
        case 2: f.price += kTick / 2; break;
        case 3: f.qty = 0; break;
        case 4: f.instrument = instruments + 3; break;
        default:
          if (f.seq > 1) {
            f.seq -= 1;
            h.set_seq(session, f.seq + 1);
          } else {
            fault.bad_crc = true;
            h.set_seq(session, f.seq);
          }
          break;
      }
      h.send_record(f, fault);
      return;
    }
    if (int(live.size()) >= target_live || (!live.empty() && h.uniform() < 0.5 && int(live.size()) > target_live - 8)) {
      size_t k = size_t(h.below(live.size()));
      Resting o = live[k];
      live[k] = live.back();
      live.pop_back();
      h.send_record(cancel_order(h, o.instrument, o.session, o.coid));
    } else {
      int instrument = feed_first + int(h.below(uint64_t(feed_count)));
      int side = int(h.below(2));
      RecordFields a = add_order(h, instrument, session, side, passive(instrument, side), 10);
      live.push_back(Resting{instrument, a.session, a.coid});
      h.send_record(a);
    }
  };

  // One end of a wide book with no records arriving, to compare against
  {
    planned[0] = book_prices;
    const uint64_t end = h.now() + (uint64_t(book_prices + 1) * 20 + 20000) * step;
    bw::InstrSetup s = wide_setup(0, end, period * step);
    s.ext_max = 0;
    open_quiet(h, 0, s);
    for (const PlannedAdd& a : wide_book(0, book_prices)) {
      h.send_record(add_order(h, a.instrument, a.session, a.side, price_at(a.instrument, a.index), a.qty));
      ++wide_orders;
    }
    h.drain();
    h.check(h.now() + 2000 * step < end, "baseline book built before its end");
    std::vector<EndTiming> alone(1);
    alone[0].instrument = 0;
    alone[0].end = end;
    alone[0].distinct = book_prices;
    alone[0].reach_cycle = reach_cycle(end);
    while (!h.aborted() && h.model().phase(0) != bw::PH_HANDED_OFF && h.now() < end + kHandOffLimit * step) h.tick();
    h.drain();
    h.check(h.model().phase(0) == bw::PH_HANDED_OFF, "baseline book handed off");
    judge_ends(h, mark, alone);
    report_group(h, "end without the feed", hold_ends(h, "without the feed", alone));
    ++baseline_results;
  }

  for (size_t p = 0; p < phases.size() && !h.aborted(); ++p) {
    Phase& phase = phases[p];

    // Open the phase's books with their first ends after the time their adds take
    // at a valid slot in every five, and queue the adds among the feed records
    std::deque<PlannedAdd> build;
    total.run = 0;
    for (int w : phase.instruments)
      if (h.model().phase(w) != bw::PH_CLOSED) h.command(w, bw::CMD_CLOSE);
    h.drain();
    const uint64_t build_cycles = uint64_t(phase.instruments.size()) * uint64_t(phase.prices + 1) * 10 * 2 + 20000;
    const uint64_t first_end = h.now() + build_cycles * step;
    for (size_t k = 0; k < phase.instruments.size(); ++k) {
      int w = phase.instruments[k];
      open_quiet(h, w, wide_setup(w, first_end + phase.offsets[k] * step, period * step));
    }
    for (int w : phase.instruments) {
      planned[size_t(w)] = phase.prices;
      std::vector<PlannedAdd> adds = wide_book(w, phase.prices);
      for (auto& f : adds) build.push_back(f);
      wide_orders += adds.size();
    }

    // The ends of the chains, each extension the end before it plus the duration
    phase_first_end.push_back(ends.size());
    for (int e = 0; e <= kExtensions; ++e)
      for (size_t k = 0; k < phase.instruments.size(); ++k) {
        EndTiming t;
        t.instrument = phase.instruments[k];
        t.end = first_end + (phase.offsets[k] + uint64_t(e) * period) * step;
        t.reach_cycle = reach_cycle(t.end);
        t.distinct = phase.prices;
        ends.push_back(t);
      }
    std::sort(ends.begin() + long(phase_first_end.back()), ends.end(), [](const EndTiming& a, const EndTiming& b) {
      return a.end < b.end || (a.end == b.end && a.instrument < b.instrument);
    });
    h.watch_time(first_end);

    // Full-rate records until every book of the phase is handed off
    bool built = false;
    auto done = [&]() {
      for (int w : phase.instruments)
        if (h.model().phase(w) != bw::PH_HANDED_OFF) return false;
      return h.now() > ends.back().end;
    };
    uint64_t n = 0;
    while (!h.aborted() && !done()) {
      if (h.now() > ends.back().end + kHandOffLimit * step) {
        h.error(phase.name + ": books not handed off within " + std::to_string(kHandOffLimit) +
                " cycles of the last end: " + h.model().pending_summary());
        break;
      }
      if (n % 5 != 4 && !build.empty()) {
        const PlannedAdd& a = build.front();
        h.send_record(add_order(h, a.instrument, a.session, a.side, price_at(a.instrument, a.index), a.qty));
        build.pop_front();
        ++n;
      } else {
        feed_record(n++);
      }
      ++sent;
      while (!h.ingress_idle() && !h.aborted()) {
        h.tick();
        bool ready = h.last_cycle().s_tready != 0;
        total.add(ready, h.cycle() - 1);
        phase_count[p].add(ready, h.cycle() - 1);
      }
      if (!built && build.empty()) {
        built = true;
        h.check(h.now() + 2000 * step < first_end, phase.name + ": books sent before the first end");
      }
      if (sent % 20000 == 0) {
        std::printf("  %llu records, tready low on %llu of %llu cycles, longest %llu\n", (unsigned long long)sent,
                    (unsigned long long)total.low, (unsigned long long)total.cycles,
                    (unsigned long long)total.longest);
        std::fflush(stdout);
      }
    }
    h.check(h.watch_cycle() == ends[phase_first_end.back()].reach_cycle,
            phase.name + ": end cycle found from the time of day as the harness saw it");
    std::snprintf(text, sizeof text,
                  "phase %s: %zu books of L = %d, tready low on %.3f%% of %llu cycles, longest stretch %llu cycles",
                  phase.name.c_str(), phase.instruments.size(), phase.prices, 100.0 * phase_count[p].share(),
                  (unsigned long long)phase_count[p].cycles, (unsigned long long)phase_count[p].longest);
    h.note(text);
  }
  h.drain();
  h.on_message = nullptr;
  h.check(size_t(results_checked) == ends.size() + size_t(baseline_results),
          "one result for every end of the wide books");

  // Each end against L + 64 where the budget's condition holds at the ports
  judge_ends(h, mark, ends);
  EndGroup all;

  // Count ends that met another wide end in their cycle, or came soon after its result
  for (const auto& e : ends)
    for (const auto& other : ends) {
      if (&other == &e || other.instrument == e.instrument) continue;
      if (other.reach_cycle == e.reach_cycle) cover_hit("wide_ends_same_cycle");
      bool soon = e.reach_cycle > other.result_cycle && e.reach_cycle - other.result_cycle <= 2 * kChainGap;
      if (other.result_cycle && soon) cover_hit("wide_end_after_wide_result");
    }

  for (size_t p = 0; p < phases.size(); ++p) {
    size_t last = p + 1 < phases.size() ? phase_first_end[p + 1] : ends.size();
    std::vector<EndTiming> group(ends.begin() + long(phase_first_end[p]), ends.begin() + long(last));
    EndGroup g = hold_ends(h, phases[p].name, group);
    report_group(h, "ends " + phases[p].name, g);
    all.add(g);
  }

  // Every wide order left in a residual export or rested until then
  uint64_t exported = 0;
  uint64_t notices = 0;
  for (size_t k = mark; k < h.seen().size(); ++k) {
    const bw::Msg& m = h.seen()[k].msg;
    if (instrument_of(m) >= feed_first) continue;
    if (m[0] == bw::MSG_RESIDUAL && m[2] == 0) ++exported;
    if (m[0] == bw::MSG_EXTENSION) ++notices;
  }
  h.check(exported == wide_orders, "every order of the wide books exported at its hand-off");
  h.check(notices == uint64_t(kExtensions) * (phases[0].instruments.size() + phases[1].instruments.size() + 1),
          "every chain extended the set number of times");

  std::snprintf(text, sizeof text,
                "%llu records at full rate, tready low on %.3f%% of %llu cycles (target at most 2%%), longest stretch "
                "%llu cycles ending at cycle %llu; %d ends, %d held to L + 64, %d above",
                (unsigned long long)sent, 100.0 * total.share(), (unsigned long long)total.cycles,
                (unsigned long long)total.longest, (unsigned long long)total.longest_end_cycle, all.ends, all.held,
                all.over);
  h.note(text);
  std::printf("  %s\n", text);
  h.check(total.share() <= kTreadyTarget, std::string("ingress rate target missed: ") + text);
  h.check(all.held > 0, "some ends held to the budget");
  h.check_registers();
}

}  // namespace

void add_wide_tests(std::map<std::string, TestFn>& registry) { registry["tready_ends"] = test_tready_ends; }

}  // namespace tb
