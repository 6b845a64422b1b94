// Indicative publication and residual export tests
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <set>

#include "tb_cover.h"
#include "tb_harness.h"
#include "tb_order.h"

namespace tb {

namespace {

using bw::RecordFields;

constexpr uint64_t kFarEnd = uint64_t(1) << 62;
constexpr uint32_t kNoIndicatives = 0xFFFFFFFFu;
constexpr int kBudgetSlack = 64;
constexpr double kTreadyTarget = 0.02;

int instrument_of(const bw::Msg& m) { return m[4] | (m[5] << 8); }

struct Resting {
  int instrument;
  int session;
  uint64_t coid;
};

// Configure and open an instrument with an indicative interval
void open_with_interval(Harness& h, int instrument, uint64_t end, uint32_t interval, bw::InstrSetup s) {
  s.end = end;
  h.stage(s);
  h.apb_write(bw::REG_IND_INTERVAL, interval);
  h.command(instrument, bw::CMD_CONFIGURE);
  h.command(instrument, bw::CMD_OPEN);
}

void open_with_interval(Harness& h, int instrument, uint64_t end, uint32_t interval) {
  open_with_interval(h, instrument, end, interval, bw::default_setup(ref_of(instrument)));
}

// Let every due scan finish, then hold each open instrument's last published
// figures against its book
void settle(Harness& h, uint64_t cycles) {
  h.drain();
  h.run(cycles);
  h.drain();
  for (int i = 0; i < h.params().num_instruments; ++i) {
    if (!h.model().ind().is_open(i)) continue;
    std::string why;
    h.check(h.model().ind().settled(i, &why), why);
  }
  h.read_check(bw::REG_IND_PUBLISHED, "IND_PUBLISHED");
}

// Indicatives of one instrument seen since a position in the egress log
std::vector<Harness::Seen> indicatives(Harness& h, int instrument, size_t from = 0) {
  std::vector<Harness::Seen> out;
  const auto& seen = h.seen();
  for (size_t k = from; k < seen.size(); ++k)
    if (seen[k].msg[0] == bw::MSG_INDICATIVE && instrument_of(seen[k].msg) == instrument) out.push_back(seen[k]);
  return out;
}

bw::IndFigures figures_of(const bw::Msg& m) {
  bw::IndFigures f;
  f.flags = m[2];
  uint64_t value = bw::msg_u64(m, 16);
  f.volume = value & ((uint64_t(1) << 48) - 1);
  f.imbalance = bw::msg_u32(m, 12) | ((value >> 48) << 32);
  f.price = int64_t(bw::msg_u64(m, 24));
  return f;
}

// A hand-worked expectation against the model's figures and the last published ones
void expect_figures(Harness& h, int instrument, const bw::IndFigures& want, const char* what) {
  bw::IndFigures model = h.model().indicative_figures(instrument);
  h.check(model == want, std::string(what) + ": model figures " + bw::describe_figures(model) + ", worked by hand " +
                             bw::describe_figures(want));
  auto seen = indicatives(h, instrument);
  if (seen.empty()) {
    h.error(std::string(what) + ": no indicative seen");
    return;
  }
  bw::IndFigures last = figures_of(seen.back().msg);
  h.check(last == want, std::string(what) + ": last indicative " + bw::describe_figures(last) + ", worked by hand " +
                            bw::describe_figures(want));
  h.note(std::string(what) + ": " + bw::describe_figures(last));
}

bw::IndFigures figures(int64_t price, uint64_t volume, int64_t surplus, int flags) {
  bw::IndFigures f;
  f.price = price;
  f.volume = volume;
  f.imbalance = uint64_t(surplus < 0 ? -surplus : surplus);
  f.flags = flags | (surplus < 0 ? bw::IND_SELL_SIDE : 0);
  return f;
}

uint32_t read_abandoned(Harness& h) { return h.apb_read(bw::REG_IND_ABANDONED); }

void report_checker(Harness& h) {
  const bw::IndChecker& c = h.model().ind();
  char text[200];
  std::snprintf(text, sizeof text,
                "%llu indicatives checked, %llu from a scan the book had moved past, %llu interval checks",
                (unsigned long long)c.messages(), (unsigned long long)c.stale_versions(),
                (unsigned long long)c.interval_checks());
  h.note(text);
}

// ---------------------------------------------------------------------------
// Figures on the corner-case books

void test_ind_figures(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int64_t ref = 100 * bw::kPriceScale;
  auto price = [&](int index) { return ref + int64_t(index - bw::kRefIndex) * kTick; };
  for (int i = 0; i < 9; ++i) {
    bw::InstrSetup s = bw::default_setup(ref);
    if (i == 7) {
      s.collar_low = 1000;
      s.collar_high = 1030;
    }
    open_with_interval(h, i, kFarEnd, 0, s);
  }
  settle(h, 4000);
  for (int i = 0; i < 9; ++i)
    expect_figures(h, i, figures(ref, 0, 0, bw::IND_NO_CROSS | bw::IND_REFERENCE), "empty book at open");

  // Plateau whose surplus changes sign: 1030 (+50) against 1040 (-50)
  h.send_record(add_order(h, 0, 1, 0, price(1040), 100));
  h.send_record(add_order(h, 0, 1, 0, price(1030), 50));
  h.send_record(add_order(h, 0, 2, 1, price(1030), 100));
  h.send_record(add_order(h, 0, 2, 1, price(1040), 50));
  // Plateau of buy surpluses: the highest, 1044
  h.send_record(add_order(h, 1, 3, 0, price(1044), 100));
  h.send_record(add_order(h, 1, 4, 1, price(1034), 40));
  h.send_record(add_order(h, 1, 4, 1, price(1039), 40));
  // Plateau of sell surpluses: the lowest, 1004
  h.send_record(add_order(h, 2, 5, 1, price(1004), 100));
  h.send_record(add_order(h, 2, 6, 0, price(1014), 40));
  h.send_record(add_order(h, 2, 6, 0, price(1009), 40));
  // Market orders only: the reference price
  h.send_record(add_order(h, 3, 1, 0, 0, 30, true));
  h.send_record(add_order(h, 3, 2, 0, 0, 20, true));
  h.send_record(add_order(h, 3, 3, 1, 0, 40, true));
  // No cross, buy and sell imbalance
  h.send_record(add_order(h, 4, 1, 0, price(1014), 30));
  h.send_record(add_order(h, 4, 2, 1, price(1034), 10));
  h.send_record(add_order(h, 5, 1, 0, price(1014), 10));
  h.send_record(add_order(h, 5, 2, 1, price(1034), 25));
  // An outside order takes no part in the figures
  h.send_record(add_order(h, 5, 3, 0, ref - 1500 * kTick, 7));
  // Through orders count on every in-band price
  h.send_record(add_order(h, 6, 1, 0, ref + 1500 * kTick, 15));
  h.send_record(add_order(h, 6, 2, 1, price(1020), 10));
  h.send_record(add_order(h, 8, 1, 0, 0, 10, true));
  h.send_record(add_order(h, 8, 2, 1, ref + 1500 * kTick, 5));
  // Equilibrium one tick above the collar: the figures ignore the collar
  h.send_record(add_order(h, 7, 1, 0, price(1031), 10));
  h.send_record(add_order(h, 7, 2, 1, price(1031), 10));
  settle(h, 6000);

  expect_figures(h, 0, figures(price(1030), 100, 50, 0), "plateau with a sign change");
  expect_figures(h, 1, figures(price(1044), 80, 20, 0), "plateau of buy surpluses");
  expect_figures(h, 2, figures(price(1004), 80, -20, 0), "plateau of sell surpluses");
  expect_figures(h, 3, figures(ref, 40, 10, bw::IND_REFERENCE), "market orders only");
  expect_figures(h, 4, figures(ref, 0, 20, bw::IND_NO_CROSS | bw::IND_REFERENCE), "no cross, buy imbalance");
  expect_figures(h, 5, figures(ref, 0, -15, bw::IND_NO_CROSS | bw::IND_REFERENCE), "no cross, sell imbalance");
  // The through buys cover the whole supply with a buy surplus left: a breach beyond the band
  expect_figures(h, 6, figures(0, 10, 5, bw::IND_BEYOND), "through buy covering the supply");
  // No supply, a market buy and a sell above the band: a breach with no in-band volume
  expect_figures(h, 8, figures(0, 0, 10, bw::IND_BEYOND), "market buy against an outside sell");
  expect_figures(h, 7, figures(price(1031), 10, 0, 0), "one tick outside the collar");
  report_checker(h);
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Publication only on change, and never inside the minimum interval

void test_ind_interval(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const uint32_t interval = 30000;
  const uint64_t interval_cycles = interval / h.tod_step() + 1;
  open_with_interval(h, 0, kFarEnd, interval);
  open_with_interval(h, 1, kFarEnd, 0);
  settle(h, interval_cycles + 2000);

  // A change inside the interval waits for it
  h.send_record(add_order(h, 0, 1, 0, price_at(0, 1010), 10));
  settle(h, interval_cycles + 2000);
  size_t count = indicatives(h, 0).size();
  h.check(count == 2, "two indicatives of instrument 0 after one change, seen " + std::to_string(count));

  // A change that leaves the figures alone publishes nothing
  h.send_record(add_order(h, 0, 2, 0, ref_of(0) - 1500 * kTick, 10));
  h.send_record(add_order(h, 0, 2, 1, ref_of(0) + 1500 * kTick, 10));
  settle(h, 2 * interval_cycles);
  h.check(indicatives(h, 0).size() == count, "no indicative for a change that keeps the figures");

  // A change and its reversal right after a publication publish nothing
  size_t mark = h.seen().size();
  h.send_record(add_order(h, 0, 3, 1, price_at(0, 1040), 5));
  uint64_t limit = h.cycle() + 2 * interval_cycles;
  while (indicatives(h, 0, mark).empty() && h.cycle() < limit) h.tick();
  h.check(!indicatives(h, 0, mark).empty(), "the change was published");
  count = indicatives(h, 0).size();
  RecordFields passing = add_order(h, 0, 3, 0, price_at(0, 1000), 3);
  h.send_record(passing);
  h.send_record(cancel_order(h, 0, 3, passing.coid));
  h.wait_ingress_idle();
  settle(h, 2 * interval_cycles);
  h.check(indicatives(h, 0).size() == count, "no indicative for a change reversed inside the interval");

  // Changes every 2,000 ns for 150,000 ns: publications at least an interval apart
  mark = h.seen().size();
  std::vector<Resting> live;
  for (int k = 0; k < 75 && !h.aborted(); ++k) {
    RecordFields f = add_order(h, 0, 4, k % 2, price_at(0, k % 2 ? 1012 + k % 7 : 1008 + k % 9), 1 + k % 5);
    h.send_record(f);
    RecordFields g = add_order(h, 1, 5, k % 2, price_at(1, k % 2 ? 1012 + k % 7 : 1008 + k % 9), 1 + k % 5);
    h.send_record(g);
    h.run(2000 / h.tod_step());
  }
  settle(h, interval_cycles + 4000);
  auto seen0 = indicatives(h, 0, mark);
  auto seen1 = indicatives(h, 1, mark);
  uint64_t min_gap = UINT64_MAX;
  for (size_t k = 1; k < seen0.size(); ++k) min_gap = std::min(min_gap, (seen0[k].cycle - seen0[k - 1].cycle) * h.tod_step());
  char text[200];
  std::snprintf(text, sizeof text,
                "interval %u ns: %zu indicatives of instrument 0, closest pair %llu ns apart at the port; "
                "%zu of instrument 1 with no interval",
                interval, seen0.size(), (unsigned long long)min_gap, seen1.size());
  h.note(text);
  h.check(seen0.size() >= 4, "at least four publications over 150,000 ns of changes");
  h.check(seen1.size() > seen0.size(), "the instrument without an interval publishes more often");
  h.check(h.model().ind().interval_checks() >= 4, "the interval was checked on at least four pairs");

  // IND_PUBLISHED is cleared by any write
  h.apb_write(bw::REG_IND_PUBLISHED, 0x12345678u);
  h.read_check(bw::REG_IND_PUBLISHED, "IND_PUBLISHED");
  report_checker(h);
  h.check_registers();
}

// ---------------------------------------------------------------------------
// A book that changes behind, at and ahead of the running scan

void burst(Harness& h, int instrument, int records, int low, int high, std::vector<Resting>* live, int gap) {
  for (int k = 0; k < records && !h.aborted(); ++k) {
    while (!h.ingress_idle()) h.tick();
    int session = int(h.below(bw::kSessions));
    double u = h.uniform();
    if (u < 0.35 && !live->empty()) {
      size_t pick = size_t(h.below(live->size()));
      Resting r = (*live)[pick];
      (*live)[pick] = live->back();
      live->pop_back();
      h.send_record(cancel_order(h, r.instrument, r.session, r.coid));
    } else {
      int side = int(h.below(2));
      bool market = u > 0.97;
      int64_t price = price_at(instrument, low + int(h.below(uint64_t(high - low))));
      if (u > 0.94 && !market) price = side == 0 ? ref_of(instrument) + 1100 * kTick : ref_of(instrument) - 1100 * kTick;
      RecordFields f = add_order(h, instrument, session, side, price, uint32_t(1 + h.below(30)), market);
      live->push_back(Resting{instrument, session, f.coid});
      h.send_record(f);
    }
    if (gap) h.run(uint64_t(gap));
  }
}

void test_ind_race(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  open_with_interval(h, 0, kFarEnd, 0);
  open_with_interval(h, 1, kFarEnd, 0);

  // A wide book, so that each scan runs for hundreds of cycles
  std::vector<Resting> live;
  const int levels = std::min(300, h.params().num_levels / 3);
  for (int k = 0; k < levels; ++k) {
    RecordFields b = add_order(h, 0, k % 16, 0, price_at(0, 1020 - 2 * k), 10);
    RecordFields s = add_order(h, 0, (k + 3) % 16, 1, price_at(0, 1000 + 2 * k), 10);
    live.push_back(Resting{0, b.session, b.coid});
    live.push_back(Resting{0, s.session, s.coid});
    h.send_record(b);
    h.send_record(s);
  }
  settle(h, 20000);
  h.note("book of " + std::to_string(h.model().distinct_prices(0)) + " distinct prices built");

  // Slow changes: a few per scan; then full rate: dozens per scan
  const int low = 1020 - 2 * levels;
  const int high = 1000 + 2 * levels;
  burst(h, 0, 400, low, high, &live, 60);
  h.note("slow burst done");
  burst(h, 0, 1500, low, high, &live, 0);
  h.note("full-rate burst done");
  // Another instrument's records interleave with the scans
  std::vector<Resting> other;
  for (int k = 0; k < 600 && !h.aborted(); ++k) {
    burst(h, 0, 1, low, high, &live, 0);
    burst(h, 1, 1, 1000, 1048, &other, 0);
  }
  settle(h, 40000);
  report_checker(h);
  h.check(h.model().ind().stale_versions() > 0, "some indicatives carried a version the book had moved past");
  h.note("IND_ABANDONED reads " + std::to_string(read_abandoned(h)));
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Start-view overflow and preemption by an uncross

void test_ind_abandon(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int instruments = std::min(h.params().num_instruments, 9);
  open_with_interval(h, 0, kFarEnd, 0);
  std::vector<Resting> live;
  const int levels = std::min(450, h.params().num_levels / 2 - 220);
  for (int k = 0; k < levels; ++k) {
    RecordFields b = add_order(h, 0, k % 16, 0, price_at(0, 1020 - 2 * k), 10);
    RecordFields s = add_order(h, 0, (k + 3) % 16, 1, price_at(0, 1028 + 2 * k), 10);
    live.push_back(Resting{0, b.session, b.coid});
    live.push_back(Resting{0, s.session, s.coid});
    h.send_record(b);
    h.send_record(s);
  }
  settle(h, 20000);
  uint32_t start = read_abandoned(h);

  // Overflow: a level created or removed every 8 cycles for the whole of many scans
  std::deque<Resting> recent;
  auto churn = [&](int k) {
    if (recent.size() >= 200) {
      Resting r = recent.front();
      recent.pop_front();
      h.send_record(cancel_order(h, 0, r.session, r.coid));
      return;
    }
    int index = k % 2 ? 1029 + 2 * (k % 200) : 1019 - 2 * (k % 200);
    RecordFields f = add_order(h, 0, k % 16, k % 2, price_at(0, index), 1);
    recent.push_back(Resting{0, f.session, f.coid});
    h.send_record(f);
  };
  for (int k = 0; k < 3000 && !h.aborted(); ++k) churn(k);
  settle(h, 40000);
  uint32_t after_overflow = read_abandoned(h);
  h.note("IND_ABANDONED after the overflow burst: " + std::to_string(after_overflow - start));

  // Preemption: ends of other instruments while instrument 0 keeps changing
  uint64_t first_end = h.now() + 60000 * h.tod_step();
  for (int i = 1; i < instruments; ++i) {
    open_with_interval(h, i, first_end + uint64_t(i) * 9000 * h.tod_step(), 0);
    h.send_record(add_order(h, i, 1, 0, price_at(i, 1030), 20));
    h.send_record(add_order(h, i, 2, 1, price_at(i, 1020), 15));
  }
  h.drain();
  uint64_t last_end = first_end + uint64_t(instruments) * 9000 * h.tod_step();
  int k = 0;
  while (h.now() < last_end + 2000 && !h.aborted()) {
    churn(k);
    while (!h.ingress_idle()) h.tick();
    h.run(24);
    ++k;
  }
  settle(h, 20000);
  uint32_t after_preemption = read_abandoned(h);
  char text[160];
  std::snprintf(text, sizeof text, "IND_ABANDONED rose by %u over the overflow burst and by %u over %d uncrosses",
                after_overflow - start, after_preemption - after_overflow, instruments - 1);
  h.note(text);
  h.check(after_preemption > after_overflow, "uncrosses that meet a running scan abandon it");
  cover_hit("scan_abandoned", after_preemption > after_overflow);
  h.apb_write(bw::REG_IND_ABANDONED, 1);
  h.check(read_abandoned(h) == 0, "IND_ABANDONED is cleared by a write");
  report_checker(h);
  h.check_registers();
}

// ---------------------------------------------------------------------------
// A close, an end and a reopen committing while a scan of the instrument runs

bool indicative_after(Harness& h, int instrument, size_t from, int type, int code) {
  const auto& seen = h.seen();
  bool after = false;
  for (size_t k = from; k < seen.size(); ++k) {
    const bw::Msg& m = seen[k].msg;
    if (instrument_of(m) != instrument) continue;
    if (m[0] == type && (code < 0 || m[2] == code)) after = true;
    if (after && m[0] == bw::MSG_INDICATIVE) return true;
  }
  return false;
}

void wide_book(Harness& h, int instrument, int levels, bool cross) {
  for (int k = 0; k < levels; ++k) {
    h.send_record(add_order(h, instrument, k % 16, 0, price_at(instrument, 1020 - 2 * k), 10));
    h.send_record(add_order(h, instrument, (k + 5) % 16, 1, price_at(instrument, (cross ? 1010 : 1030) + 2 * k), 10));
  }
}

void test_ind_phase_race(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int levels = std::min(250, h.params().num_levels / 4 - 10);

  // Close while a scan runs, at several offsets into the scan
  for (int round = 0; round < 4 && !h.aborted(); ++round) {
    open_with_interval(h, 0, kFarEnd, 0);
    wide_book(h, 0, levels, round % 2 == 1);
    settle(h, 10000);
    h.send_record(add_order(h, 0, 7, 0, price_at(0, 1021), 3));
    h.wait_ingress_idle();
    h.run(uint64_t(round) * 120);
    size_t mark = h.seen().size();
    h.command(0, bw::CMD_CLOSE);
    h.drain();
    h.check(!indicative_after(h, 0, mark, bw::MSG_STATE, bw::PH_CLOSING), "no indicative after the closing state");
  }

  // An end during a scan, then a reopen at once, several times
  for (int round = 0; round < 4 && !h.aborted(); ++round) {
    int instrument = 1 + round % 2;
    uint64_t end = h.now() + (uint64_t(levels) * 40 + 30000) * h.tod_step();
    open_with_interval(h, instrument, end, 0);
    wide_book(h, instrument, levels, round >= 2);
    h.drain();
    // Changes until just before the end keep scans of the instrument running
    int k = 0;
    while (h.now() + 300 * h.tod_step() + uint64_t(round) * 100 < end && !h.aborted()) {
      h.send_record(add_order(h, instrument, k % 16, k % 2, price_at(instrument, k % 2 ? 1060 + k % 40 : 990 - k % 40), 1));
      h.wait_ingress_idle();
      h.run(40);
      ++k;
    }
    size_t mark = h.seen().size();
    while (h.model().phase(instrument) != bw::PH_HANDED_OFF && h.model().phase(instrument) != bw::PH_EXTENSION &&
           !h.aborted() && h.now() < end + 2000000)
      h.tick();
    // Reopen as soon as the hand-off is seen
    if (h.model().phase(instrument) == bw::PH_HANDED_OFF) {
      bw::InstrSetup s = bw::default_setup(ref_of(instrument));
      s.end = kFarEnd;
      h.stage(s);
      h.command(instrument, bw::CMD_OPEN);
    }
    settle(h, 6000);

    // None between the result and the reopen, and the first after it shows the empty book
    bool shut = false;
    bool reopened = false;
    bool first_checked = false;
    int inside = 0;
    for (size_t j = mark; j < h.seen().size(); ++j) {
      const bw::Msg& m = h.seen()[j].msg;
      if (instrument_of(m) != instrument) continue;
      if (m[0] == bw::MSG_AUCTION || m[0] == bw::MSG_EXTENSION) shut = true;
      if (m[0] == bw::MSG_STATE && (m[2] == bw::PH_CALL || m[2] == bw::PH_EXTENSION)) {
        shut = false;
        reopened = true;
      }
      if (m[0] != bw::MSG_INDICATIVE) continue;
      if (shut) ++inside;
      if (reopened && !first_checked) {
        first_checked = true;
        h.check(figures_of(m).volume == 0 && (m[2] & bw::IND_NO_CROSS),
                "the first indicative after a reopen shows the empty book");
      }
    }
    h.check(inside == 0, "no indicative between the uncross and the reopen");
    h.check(first_checked, "an indicative was published after the reopen");
    h.command(instrument, bw::CMD_CLOSE);
    h.drain();
  }
  report_checker(h);
  h.check_registers();
}

// ---------------------------------------------------------------------------
// An end while records of the instrument are in flight behind a scan

void test_ind_end_inflight(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int levels = std::min(400, h.params().num_levels / 2 - 40);
  const int in_flight = 100;
  uint64_t end = h.now() + (uint64_t(levels) * 40 + 60000) * h.tod_step();
  open_with_interval(h, 0, end, 0);
  wide_book(h, 0, levels, true);
  settle(h, 4000);

  // The records leave so that the last lands about 200 ns before the end
  uint64_t start = end - (uint64_t(in_flight) * 8 + 600) * h.tod_step();
  while (h.now() < start) h.tick();
  size_t mark = h.seen().size();
  for (int k = 0; k < in_flight; ++k)
    h.send_record(add_order(h, 0, k % 16, k % 2, price_at(0, k % 2 ? 1012 + k % 9 : 1008 + k % 9), 2));
  h.wait_ingress_idle();
  h.check(h.last_stamps.back() < end, "every record stamped before the end");
  while (h.now() < end + 2000 * h.tod_step()) h.tick();
  h.drain();

  int acks_before = 0;
  int held_like = 0;
  bool result = false;
  for (size_t k = mark; k < h.seen().size(); ++k) {
    const bw::Msg& m = h.seen()[k].msg;
    if (instrument_of(m) != 0) continue;
    if (m[0] == bw::MSG_AUCTION || m[0] == bw::MSG_EXTENSION) result = true;
    if (m[0] == bw::MSG_ACK && !result) ++acks_before;
    if (m[0] == bw::MSG_REJECT) ++held_like;
  }
  h.note(std::to_string(acks_before) + " of " + std::to_string(in_flight) + " records acknowledged before the result");
  h.check(result, "the auction result was seen");
  h.check(acks_before == in_flight, "every record stamped before the end is in the auction");
  h.check(held_like == 0, "no record was rejected");
  report_checker(h);
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Residual export after each outcome

int count_type(Harness& h, int instrument, size_t from, int type) {
  int n = 0;
  for (size_t k = from; k < h.seen().size(); ++k)
    if (h.seen()[k].msg[0] == type && instrument_of(h.seen()[k].msg) == instrument) ++n;
  return n;
}

// The hand-off state message follows the instrument's last export message
bool state_after_exports(Harness& h, int instrument, size_t from) {
  bool handed = false;
  for (size_t k = from; k < h.seen().size(); ++k) {
    const bw::Msg& m = h.seen()[k].msg;
    if (instrument_of(m) != instrument) continue;
    if (m[0] == bw::MSG_STATE && m[2] == bw::PH_HANDED_OFF) handed = true;
    if (m[0] == 8 && handed) return false;
  }
  return handed;
}

void test_export_outcomes(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_RANDOM, 0.7);
  uint64_t end = h.now() + 60000 * h.tod_step();
  // Trade with a residual on both sides
  open_with_interval(h, 0, end, 0);
  h.send_record(add_order(h, 0, 1, 0, price_at(0, 1030), 20));
  h.send_record(add_order(h, 0, 1, 0, price_at(0, 1000), 15));
  h.send_record(add_order(h, 0, 2, 1, price_at(0, 1020), 12));
  h.send_record(add_order(h, 0, 2, 1, price_at(0, 1060), 9));
  // No cross
  open_with_interval(h, 1, end, 0);
  h.send_record(add_order(h, 1, 3, 0, price_at(1, 1010), 20));
  h.send_record(add_order(h, 1, 4, 1, price_at(1, 1040), 20));
  h.send_record(add_order(h, 1, 4, 1, price_at(1, 1041), 5, false, 0));
  // No trade after the last extension
  bw::InstrSetup s = bw::default_setup(ref_of(2));
  s.collar_low = 1020;
  s.collar_high = 1028;
  s.ext_step = 2;
  s.ext_max = 1;
  s.ext_duration = 20000;
  open_with_interval(h, 2, end, 0, s);
  h.send_record(add_order(h, 2, 5, 0, price_at(2, 1040), 10));
  h.send_record(add_order(h, 2, 6, 1, price_at(2, 1040), 10));
  h.send_record(add_order(h, 2, 6, 1, price_at(2, 1050), 4));
  h.drain();
  size_t mark = h.seen().size();
  while (h.now() < end + 25000 * h.tod_step()) h.tick();
  h.drain();
  h.set_egress(EGRESS_READY);

  const int expected[3] = {3, 3, 3};
  const char* names[3] = {"trade", "no cross", "no trade after the extension"};
  for (int i = 0; i < 3; ++i) {
    int exported = count_type(h, i, mark, 8);
    h.note(std::string(names[i]) + ": " + std::to_string(exported) + " residual messages");
    h.check(exported == expected[i], std::string(names[i]) + ": one residual message per resting order");
    h.check(state_after_exports(h, i, mark), std::string(names[i]) + ": hand-off state after the export");
    h.check(h.model().phase(i) == bw::PH_HANDED_OFF, std::string(names[i]) + ": instrument handed off");
  }
  h.check(count_type(h, 2, mark, bw::MSG_EXTENSION) == 1, "one extension before the no-trade result");
  h.check(h.model().orders_live() == 0, "every book emptied by its export");
  h.check_registers();

  // Reopen after the export: the exported IDs can be used again at once
  for (int i = 0; i < 3; ++i) {
    bw::InstrSetup r = bw::default_setup(ref_of(i));
    r.end = kFarEnd;
    h.stage(r);
    h.command(i, bw::CMD_OPEN);
  }
  settle(h, 4000);
  for (int i = 0; i < 3; ++i) h.send_record(add_order(h, i, 1, 0, price_at(i, 1010), 5));
  h.drain();
  h.check(h.model().orders_live() == 3, "adds accepted after the reopen");
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Export of icebergs, partly filled marginal orders, through and outside orders

void test_export_mix(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  uint64_t end = h.now() + 60000 * h.tod_step();
  open_with_interval(h, 0, end, 0);
  const int64_t above = ref_of(0) + 1200 * kTick;
  const int64_t below = ref_of(0) - 1200 * kTick;
  // Buys: market, through, iceberg at the equilibrium, plain at a worse price, outside
  h.send_record(add_order(h, 0, 1, 0, 0, 10, true));
  h.send_record(add_order(h, 0, 1, 0, above, 10));
  h.send_record(add_order(h, 0, 2, 0, price_at(0, 1030), 40, false, 40));
  h.send_record(add_order(h, 0, 2, 0, price_at(0, 1030), 50, false, 10));
  h.send_record(add_order(h, 0, 3, 0, price_at(0, 1000), 25, false, 5));
  h.send_record(add_order(h, 0, 3, 0, below, 8, false, 4));
  // Sells: through, iceberg partly filled at the margin, plain above, outside
  h.send_record(add_order(h, 0, 4, 1, below, 20));
  h.send_record(add_order(h, 0, 4, 1, price_at(0, 1025), 70, false, 20));
  h.send_record(add_order(h, 0, 5, 1, price_at(0, 1050), 30, false, 10));
  h.send_record(add_order(h, 0, 5, 1, above, 6));
  h.send_record(add_order(h, 0, 6, 1, price_at(0, 1070), 11));
  h.drain();
  size_t mark = h.seen().size();
  while (h.now() < end + 10000 * h.tod_step()) h.tick();
  h.drain();
  int exported = count_type(h, 0, mark, 8);
  int second = 0;
  int icebergs = 0;
  for (size_t k = mark; k < h.seen().size(); ++k) {
    const bw::Msg& m = h.seen()[k].msg;
    if (m[0] != 8) continue;
    if (m[2] == 1) ++second;
    if (m[2] == 0 && (m[3] & 4)) ++icebergs;
  }
  char text[160];
  std::snprintf(text, sizeof text, "%d residual messages, %d icebergs, %d second messages, %d executions", exported,
                icebergs, second, count_type(h, 0, mark, bw::MSG_EXEC));
  h.note(text);
  // Worked by hand: 90 trade at 1030 in four buy and two sell fills; the buy iceberg
  // at 1030 keeps 20 of 50, and the residual holds four icebergs and two plain orders
  h.check(count_type(h, 0, mark, bw::MSG_EXEC) == 6, "six execution reports");
  h.check(icebergs == 4 && second == 4, "four exported icebergs, each with a second message");
  h.check(exported == 10, "ten residual messages");
  h.check(state_after_exports(h, 0, mark), "hand-off state after the export");
  h.check(h.model().orders_live() == 0, "the book is empty after the export");
  h.check_registers();
}

// ---------------------------------------------------------------------------
// A large export while other instruments' records flow, with held records

void test_export_flow(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int orders = std::min(1500, h.params().num_orders / 2);
  uint64_t end = h.now() + (uint64_t(orders) * 16 + 40000) * h.tod_step();
  open_with_interval(h, 0, end, 0);
  open_with_interval(h, 1, kFarEnd, 0);
  std::vector<Resting> book;
  for (int k = 0; k < orders; ++k) {
    int side = k % 2;
    RecordFields f = add_order(h, 0, k % 16, side, price_at(0, side ? 1040 + k % 200 : 1010 - k % 200), 3,
                               false, k % 5 == 0 ? 1 : 0);
    book.push_back(Resting{0, f.session, f.coid});
    h.send_record(f);
  }
  h.drain();
  size_t mark = h.seen().size();
  while (h.now() < end) h.tick();

  // Records of both instruments while the export runs
  std::vector<Resting> other;
  for (int k = 0; k < 400 && !h.aborted(); ++k) {
    RecordFields f = add_order(h, 1, k % 16, k % 2, price_at(1, k % 2 ? 1040 : 1010), 1);
    other.push_back(Resting{1, f.session, f.coid});
    h.send_record(f);
    if (k < 200 && k % 2 == 0) {
      const Resting& r = book[size_t(k)];
      h.send_record(cancel_order(h, 0, r.session, r.coid));
    }
  }
  h.drain();

  int other_acks_during = 0;
  bool handed = false;
  bool exporting = false;
  int rejected_state = 0;
  for (size_t k = mark; k < h.seen().size(); ++k) {
    const bw::Msg& m = h.seen()[k].msg;
    if (m[0] == 8) exporting = true;
    if (m[0] == bw::MSG_STATE && instrument_of(m) == 0 && m[2] == bw::PH_HANDED_OFF) handed = true;
    if (exporting && !handed && m[0] == bw::MSG_ACK && instrument_of(m) == 1) ++other_acks_during;
    if (m[0] == bw::MSG_REJECT && m[2] == bw::RSN_INSTR_STATE && instrument_of(m) == 0) ++rejected_state;
  }
  char text[200];
  std::snprintf(text, sizeof text,
                "%d residual messages, %d acknowledgements of instrument 1 during the export, %d held records "
                "rejected after the hand-off",
                count_type(h, 0, mark, 8), other_acks_during, rejected_state);
  h.note(text);
  h.check(other_acks_during > 0, "another instrument's records flowed during the export");
  h.check(rejected_state == 100, "every held record of the exporting instrument rejected after the hand-off");
  h.check(state_after_exports(h, 0, mark), "hand-off state after the export");

  // Reopen: an exported order's ID is free again
  bw::InstrSetup r = bw::default_setup(ref_of(0));
  r.end = kFarEnd;
  h.stage(r);
  h.command(0, bw::CMD_OPEN);
  RecordFields again = add_order(h, 0, book[0].session, 0, price_at(0, 1000), 2);
  again.coid = book[0].coid;
  h.send_record(again);
  settle(h, 4000);
  h.check(h.model().reject_count(bw::RSN_DUPLICATE_ID) == 0, "an exported ID is accepted again");
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Ingress rate with indicatives on every instrument

struct TreadyResult {
  double share = 1.0;
  uint64_t cycles = 0;
  uint64_t indicatives = 0;
};

TreadyResult tready_run(Harness& h, uint32_t interval, uint64_t records) {
  const int instruments = h.params().num_instruments;
  const int target_live = h.params().num_orders * 3 / 4;
  const int levels_per_side = std::max(1, (h.params().num_levels * 7 / 8) / (2 * instruments));
  for (int i = 0; i < instruments; ++i) open_with_interval(h, i, kFarEnd, interval);
  std::vector<Resting> live;
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  auto passive = [&](int instrument, int side) {
    int offset = 1 + int(h.below(uint64_t(levels_per_side)));
    return price_at(instrument, side == 0 ? bw::kRefIndex - offset : bw::kRefIndex + offset);
  };

  // Fill the store to 75%
  for (int k = 0; k < target_live; ++k) {
    int instrument = k % instruments;
    int side = (k / instruments) % 2;
    RecordFields f = add_order(h, instrument, k % bw::kSessions, side, passive(instrument, side), 10);
    live.push_back(Resting{instrument, f.session, f.coid});
    h.send_record(f);
  }
  h.drain();
  h.check(h.model().orders_live() == target_live, "store filled to 75%");
  h.note("store holds " + std::to_string(h.model().orders_live()) + " orders on " +
         std::to_string(h.model().levels_live()) + " levels");

  uint64_t seen_before = h.model().ind().messages();
  h.tready_low_cycles = 0;
  h.counted_cycles = 0;
  h.count_tready = true;
  for (uint64_t n = 0; n < records && !h.aborted(); ++n) {
    while (!h.ingress_idle()) h.tick();
    if (n > 0 && n % 20000 == 0) {
      std::printf("  %llu records, tready low on %llu of %llu cycles, %llu indicatives\n", (unsigned long long)n,
                  (unsigned long long)h.tready_low_cycles, (unsigned long long)h.counted_cycles,
                  (unsigned long long)(h.model().ind().messages() - seen_before));
      std::fflush(stdout);
    }
    int session = int(h.below(bw::kSessions));
    if (n % 5 == 4) {
      // One in five invalid
      int instrument = int(h.below(uint64_t(instruments)));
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
      continue;
    }
    if (int(live.size()) >= target_live || (!live.empty() && h.uniform() < 0.5 && int(live.size()) > target_live - 8)) {
      size_t k = size_t(h.below(live.size()));
      Resting o = live[k];
      live[k] = live.back();
      live.pop_back();
      h.send_record(cancel_order(h, o.instrument, o.session, o.coid));
    } else {
      int instrument = int(h.below(uint64_t(instruments)));
      int side = int(h.below(2));
      RecordFields a = add_order(h, instrument, session, side, passive(instrument, side), 10);
      live.push_back(Resting{instrument, a.session, a.coid});
      h.send_record(a);
    }
  }
  h.wait_ingress_idle();
  h.count_tready = false;
  TreadyResult r;
  r.cycles = h.counted_cycles;
  r.share = h.counted_cycles ? double(h.tready_low_cycles) / double(h.counted_cycles) : 1.0;
  r.indicatives = h.model().ind().messages() - seen_before;
  h.drain();
  return r;
}

void test_tready_ind(Harness& h) {
  uint64_t records = 200000;
  if (const char* arg = std::getenv("BW_RECORDS")) records = std::strtoull(arg, nullptr, 0);
  const uint32_t interval = 2000;

  // Without indicatives (an interval longer than the run), then with them
  TreadyResult quiet = tready_run(h, kNoIndicatives, records);
  h.note("without indicatives: tready low on " + std::to_string(100.0 * quiet.share) + "% of " +
         std::to_string(quiet.cycles) + " cycles");
  for (int i = 0; i < h.params().num_instruments; ++i)
    if (h.model().phase(i) != bw::PH_CLOSED) h.command(i, bw::CMD_CLOSE);
  h.drain();
  TreadyResult busy = tready_run(h, interval, records);
  char text[260];
  std::snprintf(text, sizeof text,
                "tready low on %.3f%% of %llu cycles with indicatives every %u ns (%llu published), "
                "%.3f%% of %llu cycles without (%llu published); target at most 2%%",
                100.0 * busy.share, (unsigned long long)busy.cycles, interval, (unsigned long long)busy.indicatives,
                100.0 * quiet.share, (unsigned long long)quiet.cycles, (unsigned long long)quiet.indicatives);
  h.note(text);
  h.check(busy.share <= kTreadyTarget, std::string("ingress rate target missed with indicatives: ") + text);
  h.check(quiet.share <= kTreadyTarget, std::string("ingress rate target missed without indicatives: ") + text);
  h.check(busy.indicatives > uint64_t(h.params().num_instruments), "indicatives were published during the run");
  settle(h, 20000);
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Decision latency with indicative scans running

uint64_t ind_latency_case(Harness& h, int instrument, int buy_levels, int sell_levels, int busy_instruments,
                          bool own_scan) {
  uint64_t build = (uint64_t(buy_levels + sell_levels + 300 * busy_instruments) * 16 + 30000) * h.tod_step();
  uint64_t end = h.now() + build + 60000 * h.tod_step();
  open_with_interval(h, instrument, end, 0);
  for (int k = 0; k < buy_levels; ++k)
    h.send_record(add_order(h, instrument, 1, 0, price_at(instrument, 700 + k), 10));
  for (int k = 0; k < sell_levels; ++k)
    h.send_record(add_order(h, instrument, 2, 1, price_at(instrument, 600 + 2 * k), 10));

  // Other instruments with wide books, so that their scans are long, within the levels left
  int room = h.params().num_levels - buy_levels - sell_levels - 64;
  int per_side = busy_instruments ? std::max(8, std::min(150, room / (2 * busy_instruments))) : 0;
  std::vector<int> others;
  for (int i = 0; i < h.params().num_instruments && int(others.size()) < busy_instruments; ++i) {
    if (i == instrument || h.model().phase(i) != bw::PH_CLOSED) continue;
    others.push_back(i);
    open_with_interval(h, i, kFarEnd, 0);
    for (int k = 0; k < per_side; ++k) {
      h.send_record(add_order(h, i, 3, 0, price_at(i, 1000 - 3 * k), 5));
      h.send_record(add_order(h, i, 4, 1, price_at(i, 1040 + 3 * k), 5));
    }
  }
  h.drain();
  h.check(h.now() + 4000 * h.tod_step() < end, "books built before the end");

  // One change to each busy instrument, and one to the instrument itself, just
  // before the end, so that scans are running when it fires
  uint64_t kick = end - 1500 * h.tod_step();
  while (h.now() < kick) h.tick();
  for (int i : others) h.send_record(add_order(h, i, 5, 0, price_at(i, 1001), 1));
  h.wait_ingress_idle();
  if (own_scan) {
    while (h.now() + 150 * h.tod_step() < end) h.tick();
    h.send_record(add_order(h, instrument, 6, 0, price_at(instrument, 699), 1));
    h.wait_ingress_idle();
  }
  int distinct = h.model().distinct_prices(instrument);
  h.clear_seen();
  h.watch_time(end);
  while (h.model().phase(instrument) == bw::PH_CALL || h.model().phase(instrument) == bw::PH_UNCROSS) {
    h.tick();
    if (h.now() > end + 1000000) break;
  }
  h.drain();
  uint64_t result_cycle = 0;
  int scans_after_end = 0;
  for (auto& s : h.seen()) {
    if ((s.msg[0] == bw::MSG_AUCTION || s.msg[0] == bw::MSG_EXTENSION) && instrument_of(s.msg) == instrument &&
        !result_cycle)
      result_cycle = s.cycle;
    if (s.msg[0] == bw::MSG_INDICATIVE && s.cycle > h.watch_cycle()) ++scans_after_end;
  }
  h.check(result_cycle != 0, "auction result seen");
  uint64_t latency = result_cycle - 1 - h.watch_cycle();
  uint64_t budget = uint64_t(distinct) + kBudgetSlack;
  char text[240];
  std::snprintf(text, sizeof text,
                "L = %d with %d busy instruments%s: auction result first beat %llu cycles after the end "
                "(budget L + 64 = %llu); %d indicatives after the end",
                distinct, busy_instruments, own_scan ? " and its own scan running" : "", (unsigned long long)latency,
                (unsigned long long)budget, scans_after_end);
  h.note(text);
  h.check(latency <= budget, std::string("decision latency target missed: ") + text);
  h.command(instrument, bw::CMD_CLOSE);
  for (int i : others) h.command(i, bw::CMD_CLOSE);
  h.drain();
  return latency;
}

void test_latency_ind(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  ind_latency_case(h, 0, 1, 1, 6, false);
  ind_latency_case(h, 1, 300, 300, 0, true);
  ind_latency_case(h, 2, 300, 300, 6, true);
  ind_latency_case(h, 3, 500, 400, 4, true);
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Other instruments' waits while a large book is exported and while one is purged

struct WaitFigures {
  uint64_t records = 0;
  uint64_t max_wait = 0;
  double mean_wait = 0.0;
  double tready_low = 0.0;
  uint64_t window = 0;
};

// Records of another instrument at full rate while a window runs; each one's
// wait is the cycles from its last beat to its acknowledgement's last beat
WaitFigures flow_during(Harness& h, int instrument, const std::function<bool()>& window_open, uint64_t max_records) {
  WaitFigures w;
  std::map<std::pair<uint64_t, int>, uint64_t> accepted;  // (coid, kind) to cycle of the last beat
  size_t mark = h.seen().size();
  h.tready_low_cycles = 0;
  h.counted_cycles = 0;
  h.count_tready = true;
  uint64_t start = h.cycle();
  RecordFields last;
  while (window_open() && w.records < max_records && !h.aborted()) {
    // Adds and cancels in turn, so the flowing book stays small
    RecordFields f;
    if (w.records % 2 == 0) {
      int side = int(w.records / 2 % 2);
      f = add_order(h, instrument, int(w.records % 16), side,
                    price_at(instrument, side ? 1040 + int(w.records % 50) : 1000 - int(w.records % 50)), 1);
      last = f;
    } else {
      f = cancel_order(h, instrument, last.session, last.coid);
    }
    h.send_record(f);
    while (!h.ingress_idle()) h.tick();
    accepted[{f.coid, f.kind}] = h.cycle();
    ++w.records;
  }
  w.window = h.cycle() - start;
  h.count_tready = false;
  w.tready_low = h.counted_cycles ? double(h.tready_low_cycles) / double(h.counted_cycles) : 1.0;
  h.drain();
  uint64_t total = 0;
  uint64_t matched = 0;
  for (size_t k = mark; k < h.seen().size(); ++k) {
    const bw::Msg& m = h.seen()[k].msg;
    if (m[0] != bw::MSG_ACK || instrument_of(m) != instrument) continue;
    auto it = accepted.find({bw::msg_u64(m, 16), int(m[2])});
    if (it == accepted.end()) continue;
    uint64_t wait = h.seen()[k].cycle - it->second;
    total += wait;
    w.max_wait = std::max(w.max_wait, wait);
    ++matched;
  }
  h.check(matched == w.records, "every record of the flowing instrument acknowledged");
  w.mean_wait = matched ? double(total) / double(matched) : 0.0;
  return w;
}

void print_wait(Harness& h, const char* what, const WaitFigures& w, uint64_t limit) {
  char text[280];
  std::snprintf(text, sizeof text,
                "%s: %llu records over %llu cycles, wait mean %.1f max %llu cycles (target below %llu), "
                "tready low %.3f%% (target at most 2%%)",
                what, (unsigned long long)w.records, (unsigned long long)w.window, w.mean_wait,
                (unsigned long long)w.max_wait, (unsigned long long)limit, 100.0 * w.tready_low);
  h.note(text);
  h.check(w.max_wait < limit, std::string("a record waited on the book operation: ") + text);
  h.check(w.tready_low <= kTreadyTarget, std::string("ingress rate target missed: ") + text);
}

void build_large(Harness& h, int instrument, int orders) {
  const int per_side = std::min(1000, h.params().num_levels * 3 / 8);
  for (int k = 0; k < orders && !h.aborted(); ++k) {
    int side = k % 2;
    int index = side ? 1030 + (k / 2) % per_side : 1018 - (k / 2) % per_side;
    h.send_record(add_order(h, instrument, k % 16, side, price_at(instrument, index), 2, false, k % 7 == 0 ? 1 : 0));
    if (k % 4000 == 3999) {
      h.drain();
      std::printf("  %d orders resting\n", k + 1);
      std::fflush(stdout);
    }
  }
  h.drain();
}

// Orders of one instrument's export or purge seen since a position in the egress
// log, the cycles of its first and last message, and the cycle of the state
// message that ends it
struct BookOpFigures {
  uint64_t orders = 0;
  uint64_t messages = 0;
  uint64_t first = 0;
  uint64_t last = 0;
  uint64_t done = 0;
};

BookOpFigures book_op(Harness& h, int instrument, size_t from, int type, int final_phase) {
  BookOpFigures f;
  for (size_t k = from; k < h.seen().size(); ++k) {
    const Harness::Seen& s = h.seen()[k];
    if (instrument_of(s.msg) != instrument) continue;
    if (s.msg[0] == type) ++f.messages;
    if (s.msg[0] == type && s.msg[2] == 0) {
      if (!f.orders) f.first = s.cycle;
      f.last = s.cycle;
      ++f.orders;
    }
    if (s.msg[0] == bw::MSG_STATE && s.msg[2] == final_phase && !f.done) f.done = s.cycle;
  }
  return f;
}

void print_book_op(Harness& h, const char* what, const BookOpFigures& f, uint64_t start, const char* from) {
  double span = double(f.last - f.first);
  double per_order = f.orders > 1 ? span / double(f.orders - 1) : 0.0;
  double per_message = f.messages > 1 ? span / double(f.messages - 1) : 0.0;
  char text[400];
  std::snprintf(text, sizeof text,
                "%s under a full feed of another instrument: %llu orders in %llu messages, one order every %.1f "
                "cycles and one message every %.1f from the first message to the last (%llu cycles); %llu cycles "
                "from %s to the final state message",
                what, (unsigned long long)f.orders, (unsigned long long)f.messages, per_order, per_message,
                (unsigned long long)(f.last - f.first), (unsigned long long)(f.done > start ? f.done - start : 0),
                from);
  h.note(text);
  h.check(f.orders > 0 && f.done > f.last, std::string(what) + ": every order left before the final state message");
}

void test_export_wait(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int orders = std::min(24000, h.params().num_orders * 3 / 4);
  // The limit is well below the time the book operation takes (2 cycles an order), so a record
  // that waited for it fails
  const uint64_t limit = 5000;
  open_with_interval(h, 1, kFarEnd, kNoIndicatives);

  // Baseline: the same flow with nothing else running
  int baseline_left = 2000;
  WaitFigures base = flow_during(h, 1, [&]() { return baseline_left-- > 0; }, 2000);
  print_wait(h, "baseline", base, limit);

  // Export of a book that does not cross
  uint64_t end = h.now() + (uint64_t(orders) * 20 + 100000) * h.tod_step();
  open_with_interval(h, 0, end, kNoIndicatives);
  build_large(h, 0, orders);
  h.check(h.model().orders_live() >= orders, "large book resting");
  size_t export_mark = h.seen().size();
  h.watch_time(end);
  while (h.now() < end) h.tick();
  WaitFigures exp = flow_during(h, 1, [&]() { return h.model().phase(0) != bw::PH_HANDED_OFF; }, 200000);
  print_wait(h, "during the export", exp, limit);
  BookOpFigures exported = book_op(h, 0, export_mark, bw::MSG_RESIDUAL, bw::PH_HANDED_OFF);
  print_book_op(h, "export", exported, h.watch_cycle(), "the end");
  h.check(exported.orders == uint64_t(orders), "every order of the large book exported");

  // Purge of a large book by a close
  h.command(0, bw::CMD_CLOSE);
  h.drain();
  open_with_interval(h, 0, kFarEnd, kNoIndicatives);
  build_large(h, 0, orders);
  size_t purge_mark = h.seen().size();
  uint64_t close_cycle = h.cycle();
  h.apb_write(bw::REG_CMD, 0 | (bw::CMD_CLOSE << 8));
  WaitFigures purge = flow_during(h, 1, [&]() { return h.model().phase(0) != bw::PH_CLOSED; }, 200000);
  print_wait(h, "during the purge", purge, limit);
  h.drain();
  BookOpFigures purged = book_op(h, 0, purge_mark, bw::MSG_PURGE, bw::PH_CLOSED);
  print_book_op(h, "purge", purged, close_cycle, "the close command");
  h.check(purged.orders == uint64_t(orders), "every order of the large book purged");
  h.check(h.model().command_result(h.model().last_command_id()) == bw::CMDRES_OK, "close completed");
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Decision latency against L + 64 while another instrument exports or purges a
// large book

// An ending instrument whose uncross is timed, with the same book as the latency test
struct LatencyProbe {
  int instrument = 0;
  int distinct = 0;
  uint64_t end = 0;
  uint64_t end_cycle = 0;
  uint64_t result_cycle = 0;
};

// Open an instrument with a book of the given levels a side, buys from index 700 and
// sells from 600 every second index
void build_probe(Harness& h, LatencyProbe& p, int levels) {
  open_with_interval(h, p.instrument, p.end, kNoIndicatives);
  for (int k = 0; k < levels; ++k)
    h.send_record(add_order(h, p.instrument, 1, 0, price_at(p.instrument, 700 + k), 10));
  for (int k = 0; k < levels; ++k)
    h.send_record(add_order(h, p.instrument, 2, 1, price_at(p.instrument, 600 + 2 * k), 10));
}

// Rest a book of this many orders over this many levels, one buy crossing the best sells
void build_wide(Harness& h, int instrument, int orders, int levels, bool cross) {
  const int per_side = levels / 2;
  for (int k = 0; k < orders && !h.aborted(); ++k) {
    int side = k % 2;
    int index = side ? 1030 + (k / 2) % per_side : 1018 - (k / 2) % per_side;
    h.send_record(add_order(h, instrument, k % 16, side, price_at(instrument, index), 2));
  }
  if (cross) h.send_record(add_order(h, instrument, 0, 0, price_at(instrument, 1031), 5));
}

// Cycles of the first and last export or purge message of the large book, counted
// from the cycle that started the operation
struct OpWindow {
  uint64_t first = 0;
  uint64_t last = 0;
  uint64_t orders = 0;
};

// Worst latency over the rounds, as the excess over L
struct WorstLatency {
  int over = 0;
  long excess = -1000000;
  uint64_t latency = 0;
  int distinct = 0;
  int count = 0;
  int outside = 0;  // ends for which the ports do not show the budget's condition
};

// One run of the large book's operation with probes ending at these offsets (cycles
// after the trigger). The large book leaves room for the books of this many probes,
// so that a run without probes measures the same operation.
OpWindow book_op_round(Harness& h, bool purge, int probe_levels, int room, const std::vector<uint64_t>& offsets,
                       WorstLatency& worst) {
  const int large = 0;
  const int probe_orders = 2 * probe_levels * room;
  const int orders = h.params().num_orders - probe_orders - 16;
  // Levels are kept a side, and a margin leaves the hashed table room to place them
  const int levels = h.params().num_levels - probe_orders - 32;
  const uint64_t step = h.tod_step();
  const uint64_t trigger = h.now() + (uint64_t(orders + probe_orders) * 12 + 4000) * step;

  // Open the probes, then the large book
  std::vector<LatencyProbe> probes;
  for (size_t k = 0; k < offsets.size(); ++k) {
    LatencyProbe p;
    p.instrument = 1 + int(k);
    p.end = trigger + offsets[k] * step;
    build_probe(h, p, probe_levels);
    probes.push_back(p);
  }
  open_with_interval(h, large, purge ? kFarEnd : trigger, kNoIndicatives);
  build_wide(h, large, orders, levels, !purge);
  h.drain();
  h.check(h.now() + 1000 < trigger, "books built before the trigger");
  for (auto& p : probes) p.distinct = h.model().distinct_prices(p.instrument);
  const int large_distinct = h.model().distinct_prices(large);

  // Run from the trigger until the large book and every probe are done
  size_t mark = h.seen().size();
  size_t scan = mark;
  uint64_t trigger_cycle = 0;
  size_t results = 0;
  const int final_phase = purge ? bw::PH_CLOSED : bw::PH_HANDED_OFF;
  while (!h.aborted()) {
    for (auto& p : probes)
      if (!p.end_cycle && h.now() >= p.end) p.end_cycle = h.cycle();
    if (!trigger_cycle && h.now() >= trigger) {
      trigger_cycle = h.cycle();
      if (purge) {
        h.apb_write(bw::REG_CMD, large | (bw::CMD_CLOSE << 8));
        for (auto& p : probes) h.check(p.end_cycle || h.now() < p.end, "no probe end passed during the close write");
        continue;
      }
    }
    h.tick();
    for (; scan < h.seen().size(); ++scan) {
      const bw::Msg& m = h.seen()[scan].msg;
      if (m[0] != bw::MSG_AUCTION && m[0] != bw::MSG_EXTENSION) continue;
      for (auto& p : probes)
        if (instrument_of(m) == p.instrument && !p.result_cycle) {
          p.result_cycle = h.seen()[scan].cycle;
          ++results;
        }
    }
    if (trigger_cycle && results == probes.size() && h.model().phase(large) == final_phase && h.model().pending() == 0)
      break;
    if (h.now() > trigger + 2000000 * step) break;
  }
  h.drain();

  // Window of the large book's operation
  OpWindow w;
  const int type = purge ? bw::MSG_PURGE : bw::MSG_RESIDUAL;
  for (size_t k = mark; k < h.seen().size(); ++k) {
    const Harness::Seen& s = h.seen()[k];
    if (instrument_of(s.msg) != large || s.msg[0] != type || s.msg[2] != 0) continue;
    if (!w.orders) w.first = s.cycle - trigger_cycle;
    w.last = s.cycle - trigger_cycle;
    ++w.orders;
  }
  h.check(w.orders + 8 >= uint64_t(orders), "the large book's orders left in the operation");

  // Which ends the budget holds for, from the egress log: no earlier end's result
  // still to come and fewer than 16 results ahead of their allocation
  std::vector<EndTiming> timings;
  if (!purge) {
    EndTiming own;
    own.instrument = large;
    own.end = trigger;
    own.reach_cycle = trigger_cycle;
    own.distinct = large_distinct;
    timings.push_back(own);
  }
  for (auto& p : probes) {
    EndTiming e;
    e.instrument = p.instrument;
    e.end = p.end;
    e.reach_cycle = p.end_cycle;
    e.distinct = p.distinct;
    timings.push_back(e);
  }
  judge_ends(h, mark, timings);

  // Latency of every probe, measured as the latency test does
  for (size_t k = 0; k < probes.size(); ++k) {
    const LatencyProbe& p = probes[k];
    const EndTiming& e = timings[k + (purge ? 0 : 1)];
    h.check(p.result_cycle != 0, "auction result of the probe seen");
    h.check(p.end_cycle != 0, "end of the probe reached");
    if (!p.result_cycle || !p.end_cycle) continue;
    uint64_t first_beat = p.result_cycle - 1;
    uint64_t latency = first_beat - p.end_cycle;
    uint64_t budget = uint64_t(p.distinct) + kBudgetSlack;
    long at = long(p.end_cycle - trigger_cycle);
    char text[400];
    std::snprintf(text, sizeof text,
                  "%s, end %ld cycles after the trigger (%s window %llu..%llu): L = %d, auction result first beat "
                  "%llu cycles after the end (budget L + 64 = %llu), %s, %d decided waiting: %s",
                  purge ? "purge" : "export", at, purge ? "purge" : "export", (unsigned long long)w.first,
                  (unsigned long long)w.last, p.distinct, (unsigned long long)latency, (unsigned long long)budget,
                  e.in_scan ? "an earlier end's result not yet out" : "scan unit free", e.waiting,
                  e.held ? "held to the budget" : "outside the budget's condition");
    h.note(text);
    if (!e.held) {
      ++worst.outside;
      continue;
    }
    ++worst.count;
    if (latency > budget) ++worst.over;
    if (long(latency) - p.distinct > worst.excess) {
      worst.excess = long(latency) - p.distinct;
      worst.latency = latency;
      worst.distinct = p.distinct;
    }
  }

  // Close every instrument for the next round
  for (auto& p : probes) h.command(p.instrument, bw::CMD_CLOSE);
  if (!purge) h.command(large, bw::CMD_CLOSE);
  h.drain();
  return w;
}

// Offsets spread over a window, each moved on by its own count of cycles so that the
// ends meet the operation at different points of its bursts
std::vector<uint64_t> spread_offsets(const OpWindow& w, int count) {
  std::vector<uint64_t> offsets;
  for (int k = 0; k < count; ++k)
    offsets.push_back(w.first + (w.last - w.first) * uint64_t(2 * k + 1) / uint64_t(2 * count) + uint64_t(k));
  return offsets;
}

// Hold one group of ends to the budget, with its worst case
void check_group(Harness& h, const char* what, const WorstLatency& group, WorstLatency& worst) {
  char text[240];
  std::snprintf(text, sizeof text,
                "%s: %d of %d ends held to the budget are above L + 64 (%d outside its condition), worst L = %d with "
                "the first beat %llu cycles after the end (L + %ld)",
                what, group.over, group.count, group.outside, group.distinct, (unsigned long long)group.latency,
                group.excess);
  h.note(text);
  std::printf("  %s\n", text);
  std::fflush(stdout);
  h.check(group.count > 0 && group.over == 0, std::string("decision latency target missed, ") + text);
  worst.count += group.count;
  worst.over += group.over;
  worst.outside += group.outside;
  if (group.excess > worst.excess) {
    worst.excess = group.excess;
    worst.latency = group.latency;
    worst.distinct = group.distinct;
  }
}

void test_latency_export(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int ends = 10;
  WorstLatency worst;
  for (bool purge : {false, true}) {
    const char* what = purge ? "purge" : "export";
    WorstLatency unused;

    // Ten small books ending over one operation
    OpWindow alone = book_op_round(h, purge, 1, ends, {}, unused);
    std::printf("  %s alone: %llu orders, messages %llu..%llu cycles after the trigger\n", what,
                (unsigned long long)alone.orders, (unsigned long long)alone.first, (unsigned long long)alone.last);
    std::fflush(stdout);
    WorstLatency small;
    book_op_round(h, purge, 1, ends, spread_offsets(alone, ends), small);
    check_group(h, purge ? "during the purge, L = 2" : "during the export, L = 2", small, worst);

    // One wide book ending at a time, the large book rebuilt for each end
    alone = book_op_round(h, purge, 300, 1, {}, unused);
    std::printf("  %s alone beside a wide book: %llu orders, messages %llu..%llu cycles after the trigger\n", what,
                (unsigned long long)alone.orders, (unsigned long long)alone.first, (unsigned long long)alone.last);
    std::fflush(stdout);
    WorstLatency wide;
    for (uint64_t offset : spread_offsets(alone, ends)) book_op_round(h, purge, 300, 1, {offset}, wide);
    check_group(h, purge ? "during the purge, L = 450" : "during the export, L = 450", wide, worst);
  }
  char text[200];
  std::snprintf(text, sizeof text,
                "worst of %d ends held to the budget (%d above L + 64, %d outside its condition): L = %d, first beat "
                "%llu cycles after the end, L + %ld",
                worst.count, worst.over, worst.outside, worst.distinct, (unsigned long long)worst.latency,
                worst.excess);
  h.note(text);
  h.check(worst.count == 4 * ends, "every end met the budget's condition at the ports");
  h.check_registers();
}


// Review probe: a second end whose UNCROSS notice lands between the first end's
// decision and its auction op, swept over the spacing of the two ends
void test_probe_hold_pair(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  WorstLatency unused;
  OpWindow alone = book_op_round(h, false, 1, 2, {}, unused);
  uint64_t base = (alone.first + alone.last) / 2;
  std::printf("  export alone: messages %llu..%llu, base %llu\n", (unsigned long long)alone.first,
              (unsigned long long)alone.last, (unsigned long long)base);
  std::fflush(stdout);
  int over = 0;
  for (int d = 14; d <= 40; d += 1) {
    WorstLatency group;
    book_op_round(h, false, 1, 2, {base, base + uint64_t(d)}, group);
    std::printf("  spacing %d: %d of %d over, worst L = %d latency %llu (L + %ld)\n", d, group.over, group.count,
                group.distinct, (unsigned long long)group.latency, group.excess);
    std::fflush(stdout);
    over += group.over;
  }
  h.check(over == 0, "every probe end within L + 64");
}


// Review probe: ends of small books while another instrument allocates a crossing book
OpWindow probe_alloc_round(Harness& h, int pairs, const std::vector<uint64_t>& offsets, WorstLatency& worst) {
  const int large = 0;
  const uint64_t step = h.tod_step();
  const uint64_t trigger = h.now() + (uint64_t(2 * pairs) * 12 + 4000) * step;
  std::vector<LatencyProbe> probes;
  for (size_t k = 0; k < offsets.size(); ++k) {
    LatencyProbe p;
    p.instrument = 1 + int(k);
    p.end = trigger + offsets[k] * step;
    build_probe(h, p, 1);
    probes.push_back(p);
  }
  open_with_interval(h, large, trigger, kNoIndicatives);
  for (int k = 0; k < 2 * pairs && !h.aborted(); ++k) {
    int side = k % 2;
    int index = side ? 1023 - (k / 2) % 10 : 1025 + (k / 2) % 10;
    h.send_record(add_order(h, large, k % 16, side, price_at(large, index), 2));
  }
  h.drain();
  h.check(h.now() + 1000 < trigger, "books built before the trigger");
  for (auto& p : probes) p.distinct = h.model().distinct_prices(p.instrument);
  size_t mark = h.seen().size();
  size_t scan = mark;
  uint64_t trigger_cycle = 0;
  size_t results = 0;
  while (!h.aborted()) {
    for (auto& p : probes)
      if (!p.end_cycle && h.now() >= p.end) p.end_cycle = h.cycle();
    if (!trigger_cycle && h.now() >= trigger) trigger_cycle = h.cycle();
    h.tick();
    for (; scan < h.seen().size(); ++scan) {
      const bw::Msg& m = h.seen()[scan].msg;
      if (m[0] != bw::MSG_AUCTION && m[0] != bw::MSG_EXTENSION) continue;
      for (auto& p : probes)
        if (instrument_of(m) == p.instrument && !p.result_cycle) {
          p.result_cycle = h.seen()[scan].cycle;
          ++results;
        }
    }
    if (trigger_cycle && results == probes.size() && h.model().phase(large) == bw::PH_HANDED_OFF &&
        h.model().pending() == 0)
      break;
    if (h.now() > trigger + 2000000 * step) break;
  }
  h.drain();
  OpWindow w;
  for (size_t k = mark; k < h.seen().size(); ++k) {
    const Harness::Seen& s = h.seen()[k];
    if (instrument_of(s.msg) != large || s.msg[0] != bw::MSG_EXEC) continue;
    if (!w.orders) w.first = s.cycle - trigger_cycle;
    w.last = s.cycle - trigger_cycle;
    ++w.orders;
  }
  for (auto& p : probes) {
    h.check(p.result_cycle != 0 && p.end_cycle != 0, "probe seen");
    if (!p.result_cycle || !p.end_cycle) continue;
    uint64_t latency = p.result_cycle - 1 - p.end_cycle;
    uint64_t budget = uint64_t(p.distinct) + kBudgetSlack;
    std::printf("  allocation window %llu..%llu (%llu reports), end %lld after the trigger: L = %d, first beat %llu "
                "after the end (budget %llu)\n",
                (unsigned long long)w.first, (unsigned long long)w.last, (unsigned long long)w.orders,
                (long long)(p.end_cycle - trigger_cycle), p.distinct, (unsigned long long)latency,
                (unsigned long long)budget);
    ++worst.count;
    if (latency > budget) ++worst.over;
    if (long(latency) - p.distinct > worst.excess) {
      worst.excess = long(latency) - p.distinct;
      worst.latency = latency;
      worst.distinct = p.distinct;
    }
  }
  for (auto& p : probes) h.command(p.instrument, bw::CMD_CLOSE);
  h.command(large, bw::CMD_CLOSE);
  h.drain();
  return w;
}

void test_probe_alloc_latency(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  WorstLatency unused;
  OpWindow alone = probe_alloc_round(h, 800, {}, unused);
  std::printf("  allocation alone: %llu reports, %llu..%llu\n", (unsigned long long)alone.orders,
              (unsigned long long)alone.first, (unsigned long long)alone.last);
  WorstLatency group;
  probe_alloc_round(h, 800, spread_offsets(alone, 10), group);
  std::printf("  during the allocation: %d of %d over, worst L = %d latency %llu (L + %ld)\n", group.over,
              group.count, group.distinct, (unsigned long long)group.latency, group.excess);
  h.check(group.count > 0 && group.over == 0, "every probe end within L + 64 during the allocation");
}


// Review probe: ends of instruments with empty books during an export and a purge
void test_probe_empty_end(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  for (bool purge : {false, true}) {
    WorstLatency unused;
    OpWindow alone = book_op_round(h, purge, 0, 4, {}, unused);
    WorstLatency group;
    OpWindow w = book_op_round(h, purge, 0, 4, spread_offsets(alone, 4), group);
    std::printf("  %s with empty-book ends: %llu orders, window %llu..%llu (alone %llu..%llu), %d of %d over, worst "
                "L = %d latency %llu\n",
                purge ? "purge" : "export", (unsigned long long)w.orders, (unsigned long long)w.first,
                (unsigned long long)w.last, (unsigned long long)alone.first, (unsigned long long)alone.last,
                group.over, group.count, group.distinct, (unsigned long long)group.latency);
    h.check(group.count == 4 && group.over == 0, "empty-book ends within L + 64");
  }
  h.check_registers();
}

// ---------------------------------------------------------------------------
// A wide book under a full record feed, with no minimum interval

// Keeps records queued ahead of the ingress port, so that with tready high one
// record enters every 8 cycles
class FullFeed {
 public:
  FullFeed(Harness& h, std::function<RecordFields()> next) : h_(h), next_(std::move(next)), base_(h.frames_sent) {}

  void tick() {
    while (sent_ - (h_.frames_sent - base_) < kAhead) push(next_());
    h_.tick();
  }
  void push(const RecordFields& f) {
    h_.send_record(f);
    ++sent_;
  }
  uint64_t sent() const { return sent_; }

 private:
  static constexpr uint64_t kAhead = 4;
  Harness& h_;
  std::function<RecordFields()> next_;
  uint64_t base_;
  uint64_t sent_ = 0;
};

struct Spread {
  uint64_t count = 0;
  uint64_t total = 0;
  uint64_t low = UINT64_MAX;
  uint64_t high = 0;
  void add(uint64_t value) {
    ++count;
    total += value;
    low = std::min(low, value);
    high = std::max(high, value);
  }
  double mean() const { return count ? double(total) / double(count) : 0.0; }
  std::string text() const {
    if (!count) return "none";
    char out[120];
    std::snprintf(out, sizeof out, "mean %.0f min %llu max %llu cycles over %llu", mean(),
                  (unsigned long long)low, (unsigned long long)high, (unsigned long long)count);
    return out;
  }
};

uint32_t version_of(const bw::Msg& m) { return uint32_t(m[6] | (m[7] << 8)); }

// Sends one change of an instrument that moves its figures, waits for its
// acknowledgement and then for the indicative of that book version; gives the
// cycles between the two last beats, or 0 when none came within the limit
uint64_t change_to_indicative(Harness& h, FullFeed* feed, int instrument, const RecordFields& change,
                              uint64_t limit) {
  size_t next = h.seen().size();
  if (feed)
    feed->push(change);
  else
    h.send_record(change);
  uint64_t start = h.cycle();
  uint64_t ack_cycle = 0;
  uint32_t version = 0;
  while (h.cycle() - start < limit && !h.aborted()) {
    if (feed)
      feed->tick();
    else
      h.tick();
    for (; next < h.seen().size(); ++next) {
      const bw::Msg& m = h.seen()[next].msg;
      if (instrument_of(m) != instrument) continue;
      if (!ack_cycle && (m[0] == bw::MSG_ACK || m[0] == bw::MSG_REJECT) && bw::msg_u64(m, 16) == change.coid) {
        h.check(m[0] == bw::MSG_ACK, "the probe change was accepted");
        ack_cycle = h.seen()[next].cycle;
        version = h.model().book_version(instrument) & 0xFFFFu;
      } else if (ack_cycle && m[0] == bw::MSG_INDICATIVE && version_of(m) == version) {
        return h.seen()[next].cycle - ack_cycle;
      }
    }
  }
  return 0;
}

// Probes an instrument that is otherwise quiet, toggling one order of its top
// buy level in and out
Spread probe_latency(Harness& h, FullFeed* feed, int instrument, int64_t price, int probes, uint64_t limit,
                     const char* what) {
  Spread spread;
  int missed = 0;
  for (int k = 0; k < probes && !h.aborted(); ++k) {
    // Build each record just before it is sent, so that its sequence number
    // follows those of the feed records already queued
    RecordFields add = add_order(h, instrument, 9, 0, price, 3);
    uint64_t lag = change_to_indicative(h, feed, instrument, add, limit);
    if (lag)
      spread.add(lag);
    else
      ++missed;
    lag = change_to_indicative(h, feed, instrument, cancel_order(h, instrument, 9, add.coid), limit);
    if (lag)
      spread.add(lag);
    else
      ++missed;
  }
  h.note(std::string(what) + ": change to indicative " + spread.text() + ", " + std::to_string(missed) +
         " changes never published");
  h.check(missed == 0, std::string(what) + ": a change was not published within " + std::to_string(limit) +
                           " cycles");
  return spread;
}

struct BusyOrder {
  int session;
  uint64_t coid;
  int side;
  int level;
  uint32_t qty;
  uint32_t disp;
};

void test_ind_busy(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int wide = 0;
  const int small = 1;
  const int other = 2;
  const int per_side = std::min(1020, h.params().num_levels * 3 / 8);
  const int first_index = 4;
  auto level_price = [&](int side, int level) { return price_at(wide, first_index + 2 * level + side); };
  open_with_interval(h, wide, kFarEnd, 0);
  open_with_interval(h, small, kFarEnd, 0);

  // Build the wide book: every level holds one order that stays and one the feed may move
  std::vector<BusyOrder> pool;
  for (int k = 0; k < per_side && !h.aborted(); ++k) {
    for (int side = 0; side < 2; ++side) {
      h.send_record(add_order(h, wide, (2 * k + side) % 16, side, level_price(side, k), 10));
      RecordFields f = add_order(h, wide, (2 * k + side + 5) % 16, side, level_price(side, k), uint32_t(1 + k % 9));
      pool.push_back(BusyOrder{f.session, f.coid, side, k, f.qty, 0});
      h.send_record(f);
    }
    if (k % 256 == 255) h.drain();
  }
  h.send_record(add_order(h, small, 1, 0, price_at(small, 1030), 20));
  h.send_record(add_order(h, small, 2, 1, price_at(small, 1020), 15));
  settle(h, 40000);
  const int distinct = h.model().distinct_prices(wide);
  h.note("wide book of " + std::to_string(h.model().orders_live()) + " orders on " + std::to_string(distinct) +
         " distinct prices, " + std::to_string(per_side) + " levels a side");
  h.check(per_side < 1000 || distinct >= 2 * per_side, "every level of the wide book is in the band");

  // Change to indicative, first with the engine idle
  const uint64_t limit = 400000;
  const int probes = 12;
  const int small_probes = 50;
  const int64_t small_price = price_at(small, 1030);
  const int64_t wide_price = level_price(0, per_side - 1);
  Spread small_idle = probe_latency(h, nullptr, small, small_price, small_probes, limit, "small book, engine idle");
  Spread wide_idle = probe_latency(h, nullptr, wide, wide_price, probes, limit, "wide book, engine idle");

  // Then under a full feed of another instrument that takes no indicatives
  open_with_interval(h, other, kFarEnd, kNoIndicatives);
  uint64_t other_records = 0;
  RecordFields other_last;
  FullFeed other_feed(h, [&]() {
    RecordFields f;
    if (other_records % 2 == 0) {
      int side = int(other_records / 2 % 2);
      f = add_order(h, other, int(other_records % 16), side,
                    price_at(other, side ? 1040 + int(other_records % 50) : 1000 - int(other_records % 50)), 1);
      other_last = f;
    } else {
      f = cancel_order(h, other, other_last.session, other_last.coid);
    }
    ++other_records;
    return f;
  });
  for (int k = 0; k < 400; ++k) other_feed.tick();
  Spread small_busy = probe_latency(h, &other_feed, small, small_price, small_probes, limit,
                                    "small book, full feed of another instrument");
  Spread wide_busy = probe_latency(h, &other_feed, wide, wide_price, probes, limit,
                                   "wide book, full feed of another instrument");
  h.drain();
  h.command(other, bw::CMD_CLOSE);
  h.drain();
  char text[400];
  std::snprintf(text, sizeof text,
                "wait for the engine at full record rate: small book %.0f cycles more on average (max %llu against "
                "%llu), wide book with L = %d %.0f cycles more (max %llu against %llu)",
                small_busy.mean() - small_idle.mean(), (unsigned long long)small_busy.high,
                (unsigned long long)small_idle.high, distinct, wide_busy.mean() - wide_idle.mean(),
                (unsigned long long)wide_busy.high, (unsigned long long)wide_idle.high);
  h.note(text);

  // The full feed on the wide book itself: adds, cancels and modifies over every level
  std::deque<std::pair<uint32_t, uint64_t>> acked;  // book version and cycle of each acknowledgement
  h.on_message = [&](const bw::Msg& m) {
    if (m[0] == bw::MSG_ACK && instrument_of(m) == wide) acked.push_back({h.model().book_version(wide), h.cycle()});
    if (acked.size() > 60000) acked.pop_front();
  };
  // Adds and cancels keep the movable orders near their number in the built book
  uint64_t counts[3] = {0, 0, 0};
  const size_t pool_target = pool.size();
  FullFeed feed(h, [&]() {
    double u = h.uniform();
    int session = int(h.below(bw::kSessions));
    if (pool.size() + 32 < pool_target)
      u = 0.0;
    else if (u < 0.35 && pool.size() > pool_target + 32)
      u = 0.5;
    if (u < 0.35) {
      int side = int(h.below(2));
      int level = int(h.below(uint64_t(per_side)));
      uint32_t qty = uint32_t(1 + h.below(20));
      uint32_t disp = qty > 1 && h.below(8) == 0 ? uint32_t(1 + h.below(qty - 1)) : 0;
      RecordFields f = add_order(h, wide, session, side, level_price(side, level), qty, false, disp);
      pool.push_back(BusyOrder{session, f.coid, side, level, qty, disp});
      ++counts[0];
      return f;
    }
    size_t pick = size_t(h.below(pool.size()));
    BusyOrder o = pool[pick];
    if (u < 0.7) {
      pool[pick] = pool.back();
      pool.pop_back();
      ++counts[1];
      return cancel_order(h, wide, o.session, o.coid);
    }
    // Quantity down in place, a move to another level, or quantity up
    switch (h.below(3)) {
      case 0:
        if (o.qty > 1) {
          o.qty = uint32_t(1 + h.below(o.qty - 1));
          break;
        }
        // fall through
      case 1: o.level = int(h.below(uint64_t(per_side))); break;
      default: o.qty += uint32_t(1 + h.below(10)); break;
    }
    if (o.disp >= o.qty) o.disp = 0;
    pool[pick] = o;
    ++counts[2];
    return modify_order(h, wide, o.session, o.coid, o.side, level_price(o.side, o.level), o.qty, o.disp);
  });

  const int windows = 12;
  const uint64_t window_cycles = 20000;
  size_t next = h.seen().size();
  uint32_t abandoned_before = read_abandoned(h);
  uint64_t stream_start = h.cycle();
  uint64_t frames_before = h.frames_sent;
  h.tready_low_cycles = 0;
  h.counted_cycles = 0;
  h.count_tready = true;
  uint64_t last_publication = stream_start;
  Spread gaps;
  Spread start_lag;
  Spread next_lag;
  int empty_windows = 0;
  uint64_t published = 0;
  uint64_t rejects = 0;
  for (int w = 0; w < windows && !h.aborted(); ++w) {
    uint64_t window_published = 0;
    uint64_t window_end = h.cycle() + window_cycles;
    while (h.cycle() < window_end && !h.aborted()) {
      feed.tick();
      for (; next < h.seen().size(); ++next) {
        const Harness::Seen& s = h.seen()[next];
        if (instrument_of(s.msg) != wide) continue;
        if (s.msg[0] == bw::MSG_REJECT) ++rejects;
        if (s.msg[0] != bw::MSG_INDICATIVE) continue;
        ++window_published;
        gaps.add(s.cycle - last_publication);
        last_publication = s.cycle;

        // Ages of the start view: from the acknowledgement that made it, and
        // from the one after it, before which the scan took its view
        uint32_t version = version_of(s.msg);
        for (size_t k = acked.size(); k-- > 0;) {
          if ((acked[k].first & 0xFFFFu) != version) continue;
          start_lag.add(s.cycle - acked[k].second);
          if (k + 1 < acked.size()) next_lag.add(s.cycle - acked[k + 1].second);
          break;
        }
      }
    }
    uint32_t abandoned = read_abandoned(h);
    published += window_published;
    if (!window_published) ++empty_windows;
    std::snprintf(text, sizeof text, "window %d of %llu cycles: %llu indicatives, %u scans abandoned", w + 1,
                  (unsigned long long)window_cycles, (unsigned long long)window_published,
                  abandoned - abandoned_before);
    h.note(text);
    abandoned_before = abandoned;
  }
  uint64_t stream_cycles = h.cycle() - stream_start;
  uint64_t stream_records = h.frames_sent - frames_before;
  h.count_tready = false;
  h.on_message = nullptr;
  std::snprintf(text, sizeof text,
                "full feed of %llu records (%llu adds, %llu cancels, %llu modifies) over %llu cycles on L = %d: "
                "%llu indicatives, %d of %d windows without one; tready low on %.3f%% of the cycles",
                (unsigned long long)stream_records, (unsigned long long)counts[0], (unsigned long long)counts[1],
                (unsigned long long)counts[2], (unsigned long long)stream_cycles, distinct,
                (unsigned long long)published, empty_windows, windows,
                h.counted_cycles ? 100.0 * double(h.tready_low_cycles) / double(h.counted_cycles) : 100.0);
  h.note(text);
  h.note("cycles between indicatives: " + gaps.text());
  h.note("acknowledgement of the start version to the indicative: " + start_lag.text());
  h.note("acknowledgement of the next change to the indicative: " + next_lag.text());
  h.check(rejects == 0, "every record of the feed was accepted");
  // The record path takes a record every 6 cycles or better, so the feed keeps its rate
  h.check(double(stream_records) * 8.0 >= 0.98 * double(stream_cycles), "the feed ran at one record every 8 cycles");

  // A window holds more than two scans of the whole band in the quarter of the
  // cycles that records at one every 8 cycles must leave free
  h.check(published > 0, "the busy instrument published during the full feed");
  h.check(empty_windows == 0, "the busy instrument published in every window of " + std::to_string(window_cycles) +
                                  " cycles");

  // Once the feed stops the last figures catch up with the book
  settle(h, 40000);
  report_checker(h);
  h.check_registers();
}

}  // namespace

std::map<std::string, TestFn>& ind_test_registry() {
  static std::map<std::string, TestFn> registry = {
      {"ind_figures", test_ind_figures},
      {"ind_interval", test_ind_interval},
      {"ind_race", test_ind_race},
      {"ind_abandon", test_ind_abandon},
      {"ind_phase_race", test_ind_phase_race},
      {"ind_end_inflight", test_ind_end_inflight},
      {"export_outcomes", test_export_outcomes},
      {"export_mix", test_export_mix},
      {"export_flow", test_export_flow},
      {"tready_ind", test_tready_ind},
      {"latency_ind", test_latency_ind},
      {"export_wait", test_export_wait},
      {"latency_export", test_latency_export},
      {"probe_hold_pair", test_probe_hold_pair},
      {"probe_empty_end", test_probe_empty_end},
      {"probe_alloc_latency", test_probe_alloc_latency},
      {"ind_busy", test_ind_busy},
  };
  return registry;
}

}  // namespace tb
