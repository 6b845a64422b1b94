// Decision budget behind a record backlog and an own replay
#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "tb_cover.h"
#include "tb_harness.h"
#include "tb_order.h"

namespace tb {

namespace {

constexpr uint64_t kFarEnd = uint64_t(1) << 62;
constexpr uint32_t kNoIndicatives = 0xFFFFFFFFu;
constexpr int kBudgetSlack = 64;

int instrument_of(const bw::Msg& m) { return m[4] | (m[5] << 8); }

uint32_t word_of(const bw::Msg& m) {
  return uint32_t(m[12]) | (uint32_t(m[13]) << 8) | (uint32_t(m[14]) << 16) | (uint32_t(m[15]) << 24);
}

bool is_record_message(const bw::Msg& m) { return m[0] == bw::MSG_ACK || m[0] == bw::MSG_REJECT; }

void open_quiet(Harness& h, int instrument, bw::InstrSetup s, uint64_t end) {
  s.end = end;
  h.stage(s);
  h.apb_write(bw::REG_IND_INTERVAL, kNoIndicatives);
  h.command(instrument, bw::CMD_CONFIGURE);
  h.command(instrument, bw::CMD_OPEN);
}

// One record sent by a test, with its stamp once its last beat is accepted
struct Sent {
  int session = 0;
  uint32_t seq = 0;
  uint64_t stamp = 0;
};

// First message of a record, found by its session and sequence number
size_t message_of(const Harness& h, size_t mark, const Sent& r) {
  for (size_t k = mark; k < h.seen().size(); ++k) {
    const bw::Msg& m = h.seen()[k].msg;
    if (is_record_message(m) && m[1] == r.session && word_of(m) == r.seq) return k;
  }
  return h.seen().size();
}

// First result of an instrument in the log after a cycle
size_t result_after(const Harness& h, size_t mark, int instrument, uint64_t cycle) {
  for (size_t k = mark; k < h.seen().size(); ++k) {
    const Harness::Seen& s = h.seen()[k];
    if (s.cycle <= cycle || instrument_of(s.msg) != instrument) continue;
    if (s.msg[0] == bw::MSG_AUCTION || s.msg[0] == bw::MSG_EXTENSION) return k;
  }
  return h.seen().size();
}

// Instruments of the backlog test. The target's cancel, stamped just below its end,
// queues behind a full-rate feed of other instruments right after a wide book's scan.
constexpr int kTarget = 0;
constexpr int kWide = 1;
constexpr int kFeedFirst = 2;
constexpr int kWidePrices = 600;
constexpr int kFeedLive = 300;
constexpr int kTargetSession = 3;

// The cancel's first beat is offered this many cycles before the target's end while
// the feed runs, so that it is stamped below the end even when tready drops for a
// few cycles. Without the feed it is offered 8 cycles before, and stamped one below.
constexpr uint64_t kCancelLead = 24;

// A seed of 2^31 draws an offset of half the window, so that the drawn end is known
constexpr uint32_t kHalfSeed = 0x80000000u;
constexpr uint64_t kDrawOffset = 1000;

void write64(Harness& h, uint32_t addr, uint64_t value) {
  h.apb_write(addr, uint32_t(value));
  h.apb_write(addr + 4, uint32_t(value >> 32));
}

void test_budget_backlog(Harness& h) {
  const int instruments = h.params().num_instruments;
  const int feed_count = instruments - kFeedFirst;
  if (feed_count < 2) {
    h.error("the test needs at least " + std::to_string(kFeedFirst + 2) + " instruments");
    return;
  }
  const uint64_t step = h.tod_step();
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);

  // Open the feed instruments and rest their orders next to the reference
  for (int i = kFeedFirst; i < instruments; ++i) open_quiet(h, i, bw::default_setup(ref_of(i)), kFarEnd);
  struct Resting {
    int instrument;
    int session;
    uint64_t coid;
  };
  std::vector<Resting> live;
  auto passive = [&](int instrument, int side) {
    int offset = 1 + int(h.below(3));
    return price_at(instrument, side == 0 ? bw::kRefIndex - offset : bw::kRefIndex + offset);
  };
  auto feed_add = [&]() {
    int instrument = kFeedFirst + int(h.below(uint64_t(feed_count)));
    int side = int(h.below(2));
    int session = 4 + int(h.below(bw::kSessions - 4));
    bw::RecordFields a = add_order(h, instrument, session, side, passive(instrument, side), 10);
    live.push_back(Resting{instrument, a.session, a.coid});
    return a;
  };
  for (int k = 0; k < kFeedLive; ++k) h.send_record(feed_add());
  h.drain();

  // One feed record, an add or a cancel that keeps the store near its level
  auto feed_record = [&]() {
    if (int(live.size()) >= kFeedLive || (!live.empty() && h.uniform() < 0.5)) {
      size_t k = size_t(h.below(live.size()));
      Resting o = live[k];
      live[k] = live.back();
      live.pop_back();
      return cancel_order(h, o.instrument, o.session, o.coid);
    }
    return feed_add();
  };

  // Gaps between the wide book's latest decision (its end plus L + 64) and the
  // target's end. In the round after those the target's end is a drawn one. The
  // last two rounds stop the feed once the books are sent, to compare against, and
  // the last of them also moves the wide book's end out of the run, so that no
  // export runs beside the target's end.
  const std::vector<uint64_t> gaps = {20, 40, 100, 200, 400, 800, 100, 800, 800};
  const size_t random_round = gaps.size() - 3;
  const size_t quiet_round = gaps.size() - 2;
  const size_t alone_round = gaps.size() - 1;
  std::vector<EndTiming> judged;
  std::vector<EndTiming> quiet;
  std::vector<EndTiming> alone;
  int below = 0;
  char text[400];
  for (size_t round = 0; round < gaps.size() && !h.aborted(); ++round) {
    size_t mark = h.seen().size();

    // The wide book does not cross, buys from 1,000 down and sells from 1,048 up
    const uint64_t build_cycles = uint64_t(kWidePrices + 4) * 10 + 4000;
    const uint64_t wide_end = h.now() + build_cycles * step;
    const uint64_t target_end = wide_end + (uint64_t(kWidePrices) + kBudgetSlack + gaps[round]) * step;
    const bool feed_on = round < quiet_round;
    open_quiet(h, kWide, bw::default_setup(ref_of(kWide)), round == alone_round ? kFarEnd : wide_end);
    if (round == random_round) {
      bw::InstrSetup s = bw::default_setup(ref_of(kTarget));
      s.end = target_end - kDrawOffset * step;
      h.stage(s);
      h.apb_write(bw::REG_IND_INTERVAL, kNoIndicatives);
      write64(h, bw::REG_RANDOM_WINDOW, 2 * kDrawOffset * step);
      h.apb_write(bw::REG_RANDOM_SEED, kHalfSeed);
      h.command(kTarget, bw::CMD_CONFIGURE);
      write64(h, bw::REG_RANDOM_WINDOW, 0);
      h.command(kTarget, bw::CMD_OPEN);
    } else {
      open_quiet(h, kTarget, bw::default_setup(ref_of(kTarget)), target_end);
    }
    // Adds are made as they are sent, so that their sequence numbers follow the feed's
    struct PlannedAdd {
      int instrument;
      int session;
      int side;
      int index;
      uint32_t qty;
    };
    std::vector<PlannedAdd> build = {
        {kTarget, 1, 0, 1026, 10}, {kTarget, 2, 1, 1022, 10}, {kTarget, kTargetSession, 0, 1026, 5}};
    for (int k = 0; k < kWidePrices / 2; ++k) {
      build.push_back(PlannedAdd{kWide, k % bw::kSessions, 0, 1000 - k, 10});
      build.push_back(PlannedAdd{kWide, (k + 7) % bw::kSessions, 1, 1048 + k, 10});
    }
    uint64_t doomed = 0;

    // Every end of the round, reached as the time of day passes it
    std::vector<EndTiming> ends(2);
    ends[0].instrument = kWide;
    ends[0].end = round == alone_round ? kFarEnd : wide_end;
    ends[1].instrument = kTarget;
    ends[1].end = target_end;
    h.on_message = [&](const bw::Msg& m) {
      if (m[0] != bw::MSG_AUCTION && m[0] != bw::MSG_EXTENSION) return;
      for (auto& e : ends)
        if (e.instrument == instrument_of(m) && e.reach_cycle && !e.distinct)
          e.distinct = h.model().distinct_prices(e.instrument);
    };
    uint64_t low_before_end = 0;
    auto step_cycle = [&]() {
      for (auto& e : ends)
        if (!e.reach_cycle && h.now() >= e.end) e.reach_cycle = h.cycle();
      h.tick();
      if (!ends[1].reach_cycle && h.now() + 200 * step > target_end && !h.last_cycle().s_tready) ++low_before_end;
    };

    // Full-rate records: the books among the feed, the cancel just before the
    // target's end, and the feed until both instruments are handed off
    size_t next = 0;
    uint64_t n = 0;
    bool cancel_sent = false;
    Sent cancel;
    const uint64_t start = h.cycle();
    while (!h.aborted()) {
      bool done = h.model().phase(kTarget) == bw::PH_HANDED_OFF &&
                  (round == alone_round || h.model().phase(kWide) == bw::PH_HANDED_OFF);
      if (done) break;
      if (h.cycle() - start > build_cycles + 200000) {
        h.error("round not done within 200,000 cycles of its ends: " + h.model().pending_summary());
        break;
      }
      const uint64_t lead = feed_on ? kCancelLead : uint64_t(bw::kRecordBeats);
      if (!cancel_sent && h.now() + (lead + 2 * bw::kRecordBeats) * step >= target_end) {
        bw::RecordFields f = cancel_order(h, kTarget, kTargetSession, doomed);
        Frame frame = h.make_frame(f, Fault());
        frame.not_before = target_end - lead * step;
        h.send(frame);
        cancel_sent = true;
        cancel.session = f.session;
        cancel.seq = f.seq;
        while (!h.ingress_idle() && !h.aborted()) step_cycle();
        cancel.stamp = h.last_stamps.back();
        continue;
      }
      if (n++ % 5 != 4 && next < build.size()) {
        const PlannedAdd& a = build[next++];
        bw::RecordFields f = add_order(h, a.instrument, a.session, a.side, price_at(a.instrument, a.index), a.qty);
        if (a.instrument == kTarget && a.session == kTargetSession) doomed = f.coid;
        h.send_record(f);
      } else if (feed_on || next < build.size()) {
        h.send_record(feed_record());
      } else {
        step_cycle();
        continue;
      }
      while (!h.ingress_idle() && !h.aborted()) step_cycle();
    }
    h.drain();
    h.on_message = nullptr;
    judge_ends(h, mark, ends);
    h.check(next == build.size() && (round == alone_round || ends[0].distinct == kWidePrices),
            "the wide book built before its end");

    // Where the cancel went, and how long it waited behind the feed
    size_t cancel_at = message_of(h, mark, cancel);
    size_t result_at = result_after(h, mark, kTarget, ends[1].reach_cycle);
    h.check(cancel_at < h.seen().size(), "the cancel answered");
    h.check(result_at < h.seen().size(), "the target's result seen");
    if (cancel_at >= h.seen().size() || result_at >= h.seen().size()) break;
    const bw::Msg& answer = h.seen()[cancel_at].msg;
    bool in_auction = cancel.stamp < target_end;
    if (in_auction)
      h.check(answer[0] == bw::MSG_ACK && cancel_at < result_at,
              "a cancel stamped below the end is applied ahead of the auction result");
    if (in_auction && feed_on) {
      ++below;
      cover_hit("cancel_below_end_behind_backlog");
      if (round == random_round) cover_hit("cancel_below_drawn_end_behind_backlog");
    }
    uint64_t answered = h.seen()[cancel_at].cycle;
    uint64_t reached = ends[1].reach_cycle;
    long wait = long(answered) - long(reached);
    std::snprintf(text, sizeof text,
                  "round %zu%s: target end %llu cycles after the wide book's decision budget, cancel stamped %lld ns "
                  "from the end (%s), answered %ld cycles and result first beat %llu cycles after the end was "
                  "reached, tready low on %llu of the 200 cycles before the end; wide book L = %d, result %llu cycles "
                  "after its end",
                  round,
                  round == random_round ? " (drawn end)"
                  : feed_on             ? ""
                  : round == alone_round ? " (no feed, no wide end)"
                                         : " (no feed)",
                  (unsigned long long)gaps[round],
                  (long long)cancel.stamp - (long long)target_end, in_auction ? "in the auction" : "held", wait,
                  (unsigned long long)ends[1].latency, (unsigned long long)low_before_end, ends[0].distinct,
                  (unsigned long long)ends[0].latency);
    h.note(text);
    std::printf("  %s\n", text);
    std::fflush(stdout);
    if (in_auction) (feed_on ? judged : round == quiet_round ? quiet : alone).push_back(ends[1]);

    // Close both books for the next round
    h.command(kTarget, bw::CMD_CLOSE);
    h.command(kWide, bw::CMD_CLOSE);
    h.drain();
  }

  report_group(h, "end with a cancel stamped below it, no feed and no other end",
               hold_ends(h, "cancel alone", alone));
  report_group(h, "end with a cancel stamped below it, no feed and a wide export",
               hold_ends(h, "cancel without the feed", quiet));
  h.check(alone.size() == 1 && quiet.size() == 1, "the cancels without the feed stamped below their ends");
  EndGroup group = hold_ends(h, "cancel behind the feed", judged);
  report_group(h, "ends with a cancel stamped below them behind a full-rate feed", group);
  std::snprintf(text, sizeof text, "%d of %zu rounds with the feed stamped the cancel below the end", below,
                quiet_round);
  h.note(text);
  std::printf("  %s\n", text);
  h.check(h.model().draws_made() == 1, "one draw made, for the drawn end's round");
  h.check(below * 2 >= int(quiet_round), "at least half of the cancels stamped below their end");
  h.check(group.held == below, "every end with its cancel in the auction met the budget's condition at the ports");
  h.check_registers();
}

// Instruments of the own replay test. The holder extends while its records fill the
// hold queue, and its extended end comes while that list replays.
constexpr int kFront = 0;
constexpr int kHolder = 1;
constexpr int kFrontOrders = 700;
constexpr int kHeldPairs = 150;
constexpr int kHolderSession = 3;
constexpr uint64_t kHolderOffset = 200;
constexpr uint64_t kNoExtensionEnd = uint64_t(1) << 40;

struct ReplayRound {
  uint64_t extended = 0;      // the holder's extension state, cycles after its first end
  uint64_t replay_first = 0;  // its first and last replayed acknowledgement
  uint64_t replay_last = 0;
  EndTiming next;             // the extended end
  bool ok = false;
};

ReplayRound replay_round(Harness& h, uint64_t duration) {
  const uint64_t step = h.tod_step();
  const uint64_t trigger = h.now() + (uint64_t(kFrontOrders) * 10 + 6000) * step;
  const uint64_t first_end = trigger + kHolderOffset * step;
  ReplayRound r;

  // The holder trades at 1,048, above its collar, extends once and then trades
  bw::InstrSetup setup = bw::default_setup(ref_of(kHolder));
  setup.collar_low = 1004;
  setup.collar_high = 1044;
  setup.ext_step = 8;
  setup.ext_max = 1;
  setup.ext_duration = duration;
  open_quiet(h, kHolder, setup, first_end);
  h.send_record(add_order(h, kHolder, 1, 0, price_at(kHolder, 1050), 10));
  h.send_record(add_order(h, kHolder, 2, 1, price_at(kHolder, 1048), 10));

  // The front book of icebergs does not cross, so its export keeps the holder's
  // extension state back
  open_quiet(h, kFront, bw::default_setup(ref_of(kFront)), trigger);
  for (int k = 0; k < kFrontOrders && !h.aborted(); ++k) {
    int side = k % 2;
    int index = side ? 1040 + (k / 2) % 10 : 1000 - (k / 2) % 10;
    h.send_record(add_order(h, kFront, k % 16, side, price_at(kFront, index), 4, false, 2));
  }
  h.drain();
  h.check(h.now() + 1000 * step < trigger, "books built before the trigger");

  // Ends of the round
  std::vector<EndTiming> ends(3);
  ends[0].instrument = kFront;
  ends[0].end = trigger;
  ends[1].instrument = kHolder;
  ends[1].end = first_end;
  ends[2].instrument = kHolder;
  ends[2].end = first_end + duration;
  h.on_message = [&](const bw::Msg& m) {
    if (m[0] != bw::MSG_AUCTION && m[0] != bw::MSG_EXTENSION) return;
    for (auto& e : ends)
      if (e.instrument == instrument_of(m) && e.reach_cycle && !e.distinct) {
        e.distinct = h.model().distinct_prices(e.instrument);
        break;
      }
  };
  auto step_cycle = [&]() {
    for (auto& e : ends)
      if (!e.reach_cycle && h.now() >= e.end) e.reach_cycle = h.cycle();
    h.tick();
  };

  // The holder's adds and cancels back to back from its first end on
  size_t mark = h.seen().size();
  std::vector<Sent> sent;
  uint64_t last_coid = 0;
  for (int k = 0; k < 2 * kHeldPairs && !h.aborted(); ++k) {
    bw::RecordFields f;
    if (k % 2 == 0) {
      f = add_order(h, kHolder, kHolderSession, 0, price_at(kHolder, 1000), 1);
      last_coid = f.coid;
    } else {
      f = cancel_order(h, kHolder, kHolderSession, last_coid);
    }
    Frame frame = h.make_frame(f, Fault());
    if (k == 0) frame.not_before = first_end;
    h.send(frame);
    while (!h.ingress_idle() && !h.aborted()) step_cycle();
    sent.push_back(Sent{f.session, f.seq, h.last_stamps.back()});
  }

  // Run until the holder's extended auction is done
  const uint64_t start = h.cycle();
  while (!h.aborted()) {
    bool reached = std::all_of(ends.begin(), ends.end(), [](const EndTiming& e) { return e.reach_cycle != 0; });
    if (reached && h.model().pending() == 0 && h.model().phase(kFront) == bw::PH_HANDED_OFF &&
        (duration >= kNoExtensionEnd || h.model().phase(kHolder) == bw::PH_HANDED_OFF))
      break;
    if (duration >= kNoExtensionEnd && h.model().pending() == 0 && h.model().phase(kFront) == bw::PH_HANDED_OFF &&
        h.model().phase(kHolder) == bw::PH_EXTENSION && h.ingress_idle())
      break;
    if (h.cycle() - start > 400000) {
      h.error("round not done within 400,000 cycles: " + h.model().pending_summary());
      break;
    }
    step_cycle();
  }
  h.drain();
  h.on_message = nullptr;
  judge_ends(h, mark, ends);

  // The extension state and the replay, from the holder's first end
  const uint64_t base = ends[1].reach_cycle;
  int notices = 0;
  int results = 0;
  size_t second_result = h.seen().size();
  for (size_t k = mark; k < h.seen().size(); ++k) {
    const Harness::Seen& s = h.seen()[k];
    if (instrument_of(s.msg) != kHolder) continue;
    if (s.msg[0] == bw::MSG_EXTENSION) ++notices;
    if (s.msg[0] == bw::MSG_AUCTION && second_result == h.seen().size()) {
      second_result = k;
      ++results;
    }
    if (s.msg[0] == bw::MSG_STATE && s.msg[2] == bw::PH_EXTENSION && !r.extended) r.extended = s.cycle - base;
  }
  int held = 0;
  int rejected_full = 0;
  int below_end = 0;
  int late = 0;
  for (const Sent& x : sent) {
    size_t at = message_of(h, mark, x);
    h.check(at < h.seen().size(), "every record of the holder answered");
    if (at >= h.seen().size()) continue;
    const Harness::Seen& s = h.seen()[at];
    if (s.msg[0] == bw::MSG_REJECT && s.msg[2] == bw::RSN_HOLD_FULL) {
      ++rejected_full;
      continue;
    }
    ++held;
    uint64_t at_cycle = s.cycle - base;
    if (!r.replay_first || at_cycle < r.replay_first) r.replay_first = at_cycle;
    r.replay_last = std::max(r.replay_last, at_cycle);
    if (duration >= kNoExtensionEnd) continue;
    if (x.stamp < ends[2].end) {
      ++below_end;
      if (at > second_result) ++late;
    } else if (at < second_result) {
      ++late;
    }
  }
  h.check(notices == 1, "one extension notice of the holder");
  h.check(rejected_full > 0, "the holder's records filled the hold queue");
  h.check(r.extended > 0 && r.replay_first > r.extended, "the held records replayed after the extension state");
  if (duration < kNoExtensionEnd) {
    h.check(results == 1, "one auction result of the holder's extended auction");
    h.check(late == 0, "held records stamped below the extended end answered before its result, later ones after it");
  }
  r.next = ends[2];
  r.ok = true;
  char text[400];
  std::snprintf(text, sizeof text,
                "extension duration %llu ns: extension state %llu cycles after the first end, %d records held and "
                "replayed %llu..%llu, %d rejected as the hold queue was full, %d stamped below the extended end",
                (unsigned long long)duration, (unsigned long long)r.extended, held,
                (unsigned long long)r.replay_first, (unsigned long long)r.replay_last, rejected_full, below_end);
  h.note(text);
  std::printf("  %s\n", text);
  std::fflush(stdout);

  // Close both instruments for the next round
  h.command(kFront, bw::CMD_CLOSE);
  h.command(kHolder, bw::CMD_CLOSE);
  h.drain();
  return r;
}

void test_budget_own_replay(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const uint64_t step = h.tod_step();

  // A round without a second end measures the replay window
  ReplayRound alone = replay_round(h, kNoExtensionEnd);
  if (h.aborted() || !alone.ok) return;

  // Extended ends before the extension state, just after it, inside the replay and at its last record
  const uint64_t span = alone.replay_last > alone.extended ? alone.replay_last - alone.extended : 0;
  const std::vector<uint64_t> offsets = {alone.extended / 2,         alone.extended + 10,
                                         alone.extended + span / 4,  alone.extended + span / 2,
                                         alone.extended + 3 * span / 4, alone.replay_last};
  std::vector<EndTiming> ends;
  int inside = 0;
  char text[400];
  for (uint64_t offset : offsets) {
    if (h.aborted()) break;
    ReplayRound r = replay_round(h, offset * step);
    uint64_t at = offset;
    bool during = at >= r.replay_first && at <= r.replay_last;
    if (at >= r.extended && at <= r.replay_last) {
      ++inside;
      cover_hit("end_during_own_replay");
    }
    std::snprintf(text, sizeof text,
                  "  extended end %llu cycles after the first end (replay %llu..%llu)%s: L = %d, result first beat "
                  "%llu cycles after the end (budget L + 64 = %d)%s",
                  (unsigned long long)at, (unsigned long long)r.replay_first, (unsigned long long)r.replay_last,
                  during ? ", inside the replay" : "", r.next.distinct, (unsigned long long)r.next.latency,
                  r.next.distinct + kBudgetSlack,
                  r.next.latency > uint64_t(r.next.distinct + kBudgetSlack) ? ", MISSED" : "");
    std::printf("%s\n", text);
    std::fflush(stdout);
    ends.push_back(r.next);
  }
  EndGroup group = hold_ends(h, "own replay", ends);
  report_group(h, "extended ends during the instrument's own replay", group);
  std::snprintf(text, sizeof text, "%d of %zu extended ends between the extension state and the last replayed record",
                inside, offsets.size());
  h.note(text);
  std::printf("  %s\n", text);
  h.check(group.ends == int(offsets.size()) && group.held == group.ends,
          "every extended end met the budget's condition at the ports");
  h.check(inside * 2 >= int(offsets.size()), "at least half of the extended ends inside the replay");
  h.check_registers();
}

}  // namespace

void add_budget_tests(std::map<std::string, TestFn>& registry) {
  registry["budget_backlog"] = test_budget_backlog;
  registry["budget_own_replay"] = test_budget_own_replay;
}

}  // namespace tb
