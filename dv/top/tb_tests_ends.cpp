// Ends that wait for records beside an export and behind a feed
#include <algorithm>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "tb_harness.h"
#include "tb_order.h"

namespace tb {

namespace {

constexpr uint64_t kFarEnd = uint64_t(1) << 62;
constexpr uint32_t kNoIndicatives = 0xFFFFFFFFu;
constexpr int kBudgetSlack = 64;
constexpr uint64_t kStep = 3;
constexpr int64_t kReference = 1000 * bw::kPriceScale;

// Instruments and sessions
constexpr int kTarget = 0;
constexpr int kWide = 1;
constexpr int kFeedFirst = 2;
constexpr int kFeedCount = 3;
constexpr int kFeedLive = 300;
constexpr int kFeedSessionFirst = 4;
constexpr int kTargetSession = 3;

// The crossing book: buys from 1,044 down and sells from 1,004 up, which share 41 prices
constexpr int kCrossingPerSide = 227;
constexpr int kCrossingPrices = 413;
constexpr int kCrossingBuyTop = 1044;
constexpr int kCrossingSellBottom = 1004;

// Cycles from a round's reset to its first record, and spare cycles of the build
constexpr uint64_t kSetupCycles = 2000;
constexpr uint64_t kBuildSlack = 4000;
constexpr uint64_t kRoundLimit = 200000;
constexpr uint64_t kTreadyWindow = 200;

int instrument_of(const bw::Msg& m) { return m[4] | (m[5] << 8); }

uint32_t word_of(const bw::Msg& m) {
  return uint32_t(m[12]) | (uint32_t(m[13]) << 8) | (uint32_t(m[14]) << 16) | (uint32_t(m[15]) << 24);
}

int64_t price_of(int index) { return kReference + int64_t(index - bw::kRefIndex) * kTick; }

enum TargetBook { SMALL_BOOK, CROSSING_BOOK };
enum CancelMode { NO_CANCEL, CANCEL_OFFERED, CANCEL_QUEUED };

// One round: the target's book, the wide book's size and end, the gap G between the
// wide book's decision budget and the target's end, the feed, and the cancel
struct Round {
  std::string name;
  TargetBook book = SMALL_BOOK;
  int wide_prices = 600;
  uint64_t gap = 0;
  bool wide_end = true;
  bool feed = false;
  CancelMode cancel = NO_CANCEL;
  uint64_t lead = 0;
};

// Bounds on the cycles from the target's end to its result, round by round. Each is
// release 1.2's measured figure for the same input, that is the same test, size, seed
// and round run against release 1.2's RTL, so a change to the stimulus needs them
// measured again. They lie above L + 64, which stays a listed miss.
struct Bound {
  const char* test;
  bool full;
  uint64_t seed;
  std::vector<uint64_t> latency;
};

const std::vector<Bound>& release_bounds() {
  static const std::vector<Bound> bounds = {
      {"ends_export", false, 1, {90, 90, 90, 91, 85}},
      {"ends_feed", false, 1, {161, 160, 187, 189, 127, 150, 78, 89}},
      {"ends_feed", false, 2, {165, 159, 173, 185, 151, 157, 81, 90}},
      {"ends_feed", false, 3, {156, 169, 180, 182, 139, 165, 85, 100}},
      {"ends_wide", false, 1, {574, 573, 558, 526}},
      {"ends_wide", true, 1, {580, 578, 561, 536}},
  };
  return bounds;
}

struct Planned {
  int instrument;
  int session;
  int side;
  int index;
  uint32_t qty;
};

struct Resting {
  int instrument;
  int session;
  uint64_t coid;
};

struct Outcome {
  EndTiming target;
  EndTiming wide;
  bool cancel_sent = false;
  bool cancel_below = false;
  long long cancel_offset = 0;
  long cancel_wait = 0;
  uint64_t low_before_end = 0;
};

void open_instrument(Harness& h, int instrument, uint64_t end) {
  bw::InstrSetup s = bw::default_setup(kReference);
  s.ext_max = 0;
  s.end = end;
  h.stage(s);
  h.apb_write(bw::REG_IND_INTERVAL, kNoIndicatives);
  h.command(instrument, bw::CMD_CONFIGURE);
  h.command(instrument, bw::CMD_OPEN);
}

// Run one round from a reset, so that its input does not depend on how long earlier
// rounds ran. Records are drawn from a generator of the round's own and carry
// client order IDs counted from 1, and the first record goes at a set time after the
// round's start, so that both the records and their offer times repeat on any RTL.
Outcome run_round(Harness& h, const Round& r, size_t number) {
  h.reset(8, true);
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const uint64_t step = h.tod_step();
  std::mt19937_64 rng(h.seed() * 1000003 + number);
  uint64_t coid = 0;
  Outcome out;

  // Books, the target's first
  std::vector<Planned> build;
  if (r.book == SMALL_BOOK) {
    build = {{kTarget, 1, 0, 1026, 10}, {kTarget, 2, 1, 1022, 10}, {kTarget, kTargetSession, 0, 1026, 5}};
  } else {
    for (int k = 0; k < kCrossingPerSide; ++k) {
      build.push_back(Planned{kTarget, k % bw::kSessions, 0, kCrossingBuyTop - k, uint32_t(10 + rng() % 30)});
      build.push_back(
          Planned{kTarget, (k + 5) % bw::kSessions, 1, kCrossingSellBottom + k, uint32_t(10 + rng() % 30)});
    }
  }
  for (int k = 0; k < r.wide_prices / 2; ++k) {
    build.push_back(Planned{kWide, k % bw::kSessions, 0, 1000 - k, 10});
    build.push_back(Planned{kWide, (k + 7) % bw::kSessions, 1, 1048 + k, 10});
  }
  const int target_prices = r.book == SMALL_BOOK ? 2 : kCrossingPrices;

  // Ends from the round's start
  const uint64_t start = h.now() + kSetupCycles * step;
  const uint64_t build_cycles = uint64_t(build.size()) * 10 + kBuildSlack;
  const uint64_t wide_end = start + build_cycles * step;
  const uint64_t target_end = wide_end + (uint64_t(r.wide_prices) + kBudgetSlack + r.gap) * step;
  if (r.feed)
    for (int i = kFeedFirst; i < kFeedFirst + kFeedCount; ++i) open_instrument(h, i, kFarEnd);
  open_instrument(h, kWide, r.wide_end ? wide_end : kFarEnd);
  open_instrument(h, kTarget, target_end);
  h.drain();
  h.check(h.now() < start, r.name + ": set up before the first record");
  while (h.now() < start && !h.aborted()) h.tick();

  // Feed records: an add next to the reference, or the cancel of a resting one
  std::vector<Resting> live;
  auto feed_record = [&]() {
    if (int(live.size()) >= kFeedLive || (!live.empty() && rng() % 2 == 0)) {
      size_t k = size_t(rng() % live.size());
      Resting o = live[k];
      live[k] = live.back();
      live.pop_back();
      return cancel_order(h, o.instrument, o.session, o.coid);
    }
    int instrument = kFeedFirst + int(rng() % kFeedCount);
    int side = int(rng() % 2);
    int session = kFeedSessionFirst + int(rng() % (bw::kSessions - kFeedSessionFirst));
    int index = side == 0 ? 1021 + int(rng() % 3) : 1025 + int(rng() % 3);
    bw::RecordFields f = add_order(h, instrument, session, side, price_of(index), 10);
    f.coid = ++coid;
    live.push_back(Resting{instrument, f.session, f.coid});
    return f;
  };

  // Ends of the round
  std::vector<EndTiming> ends(2);
  ends[0].instrument = kWide;
  ends[0].end = r.wide_end ? wide_end : kFarEnd;
  ends[1].instrument = kTarget;
  ends[1].end = target_end;
  h.on_message = [&](const bw::Msg& m) {
    if (m[0] != bw::MSG_AUCTION && m[0] != bw::MSG_EXTENSION) return;
    for (auto& e : ends)
      if (e.instrument == instrument_of(m) && e.reach_cycle && !e.distinct)
        e.distinct = h.model().distinct_prices(e.instrument);
  };

  // The cancel of the target's buy of 5, queued by the time of day. An offered cancel
  // waits idle ingress until its lead, and a queued one goes behind the record in flight.
  uint64_t doomed = 0;
  bw::RecordFields cancel;
  uint64_t cancel_frame = 0;
  uint64_t cancel_stamp = 0;
  auto step_cycle = [&]() {
    if (r.cancel != NO_CANCEL && !out.cancel_sent) {
      uint64_t ahead = r.cancel == CANCEL_OFFERED ? r.lead + 2 * bw::kRecordBeats : r.lead;
      if (h.now() + ahead * step >= target_end) {
        cancel = cancel_order(h, kTarget, kTargetSession, doomed);
        Frame frame = h.make_frame(cancel, Fault());
        if (r.cancel == CANCEL_OFFERED) frame.not_before = target_end - r.lead * step;
        cancel_frame = h.frames_sent + (h.ingress_idle() ? 1 : 2);
        h.send(frame);
        out.cancel_sent = true;
      }
    }
    for (auto& e : ends)
      if (!e.reach_cycle && h.now() >= e.end) e.reach_cycle = h.cycle();
    h.tick();
    if (out.cancel_sent && !cancel_stamp && h.frames_sent >= cancel_frame) cancel_stamp = h.last_stamps.back();
    if (!ends[1].reach_cycle && h.now() + kTreadyWindow * step > target_end && !h.last_cycle().s_tready)
      ++out.low_before_end;
  };

  // Books among the feed, four records in five, and the feed until both books are
  // handed off. Without the feed the books go back to back and ingress then idles.
  size_t next = 0;
  uint64_t n = 0;
  uint64_t built = 0;
  const uint64_t first = h.cycle();
  while (!h.aborted()) {
    bool done = h.model().phase(kTarget) == bw::PH_HANDED_OFF &&
                (!r.wide_end || h.model().phase(kWide) == bw::PH_HANDED_OFF);
    if (done) break;
    if (h.cycle() - first > build_cycles + kRoundLimit) {
      h.error(r.name + ": round not done within " + std::to_string(kRoundLimit) +
              " cycles of its ends: " + h.model().pending_summary());
      break;
    }
    bool book_slot = !r.feed || n++ % 5 != 4;
    if (book_slot && next < build.size()) {
      const Planned& a = build[next++];
      bw::RecordFields f = add_order(h, a.instrument, a.session, a.side, price_of(a.index), a.qty);
      f.coid = ++coid;
      if (a.instrument == kTarget && a.session == kTargetSession && r.book == SMALL_BOOK) doomed = f.coid;
      h.send_record(f);
    } else if (r.feed) {
      h.send_record(feed_record());
    } else {
      step_cycle();
      continue;
    }
    while (!h.ingress_idle() && !h.aborted()) step_cycle();
    if (!built && next == build.size()) built = h.now();
  }
  h.drain();
  h.on_message = nullptr;
  judge_ends(h, 0, ends);
  out.wide = ends[0];
  out.target = ends[1];
  h.check(built != 0 && built < std::min(wide_end, target_end), r.name + ": books sent before the first end");
  h.check(!r.wide_end || out.wide.distinct == r.wide_prices, r.name + ": the wide book built before its end");
  h.check(out.target.distinct == target_prices, r.name + ": the target decided on " +
                                                     std::to_string(out.target.distinct) + " prices, planned " +
                                                     std::to_string(target_prices));
  h.check(out.target.result_cycle != 0, r.name + ": the target's result seen");

  // Where the cancel went against the target's result
  if (r.cancel != NO_CANCEL) {
    size_t answer = h.seen().size();
    size_t result = h.seen().size();
    for (size_t k = 0; k < h.seen().size(); ++k) {
      const Harness::Seen& s = h.seen()[k];
      bool record = s.msg[0] == bw::MSG_ACK || s.msg[0] == bw::MSG_REJECT;
      if (answer == h.seen().size() && record && s.msg[1] == cancel.session && word_of(s.msg) == cancel.seq)
        answer = k;
      if (result == h.seen().size() && instrument_of(s.msg) == kTarget && s.msg[0] == bw::MSG_AUCTION) result = k;
    }
    h.check(cancel_stamp != 0 && answer < h.seen().size(), r.name + ": the cancel sent and answered");
    if (answer < h.seen().size() && result < h.seen().size()) {
      out.cancel_below = cancel_stamp < target_end;
      out.cancel_offset = (long long)cancel_stamp - (long long)target_end;
      out.cancel_wait = long(h.seen()[answer].cycle) - long(out.target.reach_cycle);
      if (out.cancel_below)
        h.check(h.seen()[answer].msg[0] == bw::MSG_ACK && answer < result,
                r.name + ": a cancel stamped below the end is applied ahead of the auction result");
      else
        h.check(answer > result, r.name + ": a cancel stamped at or after the end is answered after the result");
    }
  }
  return out;
}

void run_rounds(Harness& h, const std::string& test, const std::vector<Round>& rounds) {
  h.set_tod_step(kStep);
  const bool full = h.params().num_instruments >= 128;
  const std::vector<uint64_t>* bounds = nullptr;
  for (const Bound& b : release_bounds())
    if (test == b.test && full == b.full && h.seed() == b.seed && b.latency.size() == rounds.size())
      bounds = &b.latency;
  h.check(bounds != nullptr, test + ": no release 1.2 figures for this size and seed, so no round can be judged");

  int later = 0;
  int over_target = 0;
  char text[600];
  for (size_t k = 0; k < rounds.size() && !h.aborted(); ++k) {
    const Round& r = rounds[k];
    std::printf("  round %s\n", r.name.c_str());
    std::fflush(stdout);
    Outcome out = run_round(h, r, k);
    const EndTiming& e = out.target;
    const long excess = long(e.latency) - e.distinct;
    const bool missed = e.latency > uint64_t(e.distinct + kBudgetSlack);
    if (missed) ++over_target;
    std::string cancel = "no cancel";
    if (out.cancel_sent) {
      char part[200];
      std::snprintf(part, sizeof part, "cancel stamped %lld ns from the end (%s), answered %ld cycles after it",
                    out.cancel_offset, out.cancel_below ? "in the auction" : "held", out.cancel_wait);
      cancel = part;
    }
    std::string release = "no release 1.2 figure";
    bool late = false;
    if (bounds) {
      uint64_t bound = (*bounds)[k];
      late = e.latency > bound;
      if (late) ++later;
      char part[160];
      std::snprintf(part, sizeof part, "release 1.2 %llu (L + %ld)%s", (unsigned long long)bound,
                    long(bound) - e.distinct, late ? ", LATER" : "");
      release = part;
    }
    std::snprintf(text, sizeof text,
                  "round %s: L = %d, result first beat %llu cycles after the end (L + %ld), %s, target L + 64 = %d%s; "
                  "%s; tready low on %llu of the %llu cycles before the end; %s, %s",
                  r.name.c_str(), e.distinct, (unsigned long long)e.latency, excess, release.c_str(),
                  e.distinct + kBudgetSlack, missed ? " missed" : " met", cancel.c_str(),
                  (unsigned long long)out.low_before_end, (unsigned long long)kTreadyWindow,
                  e.held ? "budget's condition held" : "outside the budget's condition",
                  r.wide_end ? ("wide book L = " + std::to_string(out.wide.distinct) + ", result " +
                                std::to_string(out.wide.latency) + " cycles after its end")
                                   .c_str()
                             : "no wide end");
    h.note(text);
    h.check(!late, test + ": the end was decided later than in release 1.2 for the same input, " + text);
  }
  std::snprintf(text, sizeof text, "%s: %zu rounds, %d later than release 1.2, %d above L + 64 (a listed miss)",
                test.c_str(), rounds.size(), later, over_target);
  h.note(text);
  h.check_registers();
}

std::string round_name(const char* what, uint64_t gap, uint64_t lead) {
  std::string name = std::string(what) + " G = " + std::to_string(gap);
  if (lead) name += ", cancel " + std::to_string(lead) + " before";
  return name;
}

// Instrument 0's end during instrument 1's export of 600 orders, and with no export
void test_ends_export(Harness& h) {
  std::vector<Round> rounds;
  for (uint64_t gap : {100, 200, 400, 800}) {
    Round r;
    r.name = round_name("export", gap, 8);
    r.gap = gap;
    r.cancel = CANCEL_OFFERED;
    r.lead = 8;
    rounds.push_back(r);
  }
  Round alone = rounds.back();
  alone.name = "no export, cancel 8 before";
  alone.wide_end = false;
  rounds.push_back(alone);
  run_rounds(h, "ends_export", rounds);
}

// The same ends behind a full-rate feed of instruments 2 to 4
void test_ends_feed(Harness& h) {
  std::vector<Round> rounds;
  for (uint64_t gap : {20, 40, 100, 400})
    for (uint64_t lead : {136, 40}) {
      Round r;
      r.name = round_name("feed", gap, lead);
      r.gap = gap;
      r.feed = true;
      r.cancel = CANCEL_QUEUED;
      r.lead = lead;
      rounds.push_back(r);
    }
  run_rounds(h, "ends_feed", rounds);
}

// A crossing book of 413 prices under the feed. At the layout size the wide book has
// 400 prices, so that both books and the feed fit in the level table.
void test_ends_wide(Harness& h) {
  const int wide_prices = h.params().num_levels >= 2048 ? 600 : 400;
  std::vector<Round> rounds;
  for (uint64_t gap : {20, 40, 100, 200}) {
    Round r;
    r.name = round_name("wide", gap, 0);
    r.book = CROSSING_BOOK;
    r.wide_prices = wide_prices;
    r.gap = gap;
    r.feed = true;
    rounds.push_back(r);
  }
  run_rounds(h, "ends_wide", rounds);
}

}  // namespace

void add_ends_tests(std::map<std::string, TestFn>& registry) {
  registry["ends_export"] = test_ends_export;
  registry["ends_feed"] = test_ends_feed;
  registry["ends_wide"] = test_ends_wide;
}

}  // namespace tb
