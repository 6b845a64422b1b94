// Uncross ordering tests
#include <algorithm>
#include <cstdio>
#include <functional>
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

bool is_result(const bw::Msg& m) { return m[0] == bw::MSG_AUCTION || m[0] == bw::MSG_EXTENSION; }

bool is_work(const bw::Msg& m) {
  return m[0] == bw::MSG_EXEC || m[0] == bw::MSG_RESIDUAL || m[0] == bw::MSG_STATE;
}

}  // namespace

void judge_ends(const Harness& h, size_t mark, std::vector<EndTiming>& ends) {
  const auto& seen = h.seen();

  // Result of each end
  for (auto& e : ends) {
    e.result_cycle = 0;
    if (!e.reach_cycle) continue;
    for (size_t k = mark; k < seen.size(); ++k) {
      if (seen[k].cycle <= e.reach_cycle || !is_result(seen[k].msg) || instrument_of(seen[k].msg) != e.instrument)
        continue;
      e.result_cycle = seen[k].cycle;
      break;
    }
  }

  for (auto& e : ends) {
    // An earlier end whose result is not out may still be in the scan unit
    e.in_scan = false;
    for (const auto& other : ends) {
      if (&other == &e || !other.reach_cycle) continue;
      bool ahead = other.reach_cycle < e.reach_cycle ||
                   (other.reach_cycle == e.reach_cycle && other.instrument < e.instrument);
      if (ahead && (!other.result_cycle || other.result_cycle > e.reach_cycle)) e.in_scan = true;
    }

    // Count results out by the end that show no report, export or state message yet
    std::map<int, bool> waiting;
    for (size_t k = mark; k < seen.size() && seen[k].cycle <= e.reach_cycle; ++k) {
      const bw::Msg& m = seen[k].msg;
      int instrument = instrument_of(m);
      if (instrument == e.instrument) continue;
      if (is_result(m))
        waiting[instrument] = true;
      else if (is_work(m))
        waiting[instrument] = false;
    }
    e.waiting = 0;
    for (auto& kv : waiting) e.waiting += kv.second ? 1 : 0;
    e.held = e.reach_cycle && !e.in_scan && e.waiting < bw::kDecidedWaiting;
    e.latency = (e.reach_cycle && e.result_cycle) ? e.result_cycle - 1 - e.reach_cycle : 0;
  }
}

void EndGroup::add(const EndGroup& other) {
  ends += other.ends;
  held += other.held;
  over += other.over;
  if (other.held && other.excess > excess) {
    excess = other.excess;
    latency = other.latency;
    distinct = other.distinct;
  }
}

EndGroup hold_ends(Harness& h, const std::string& what, const std::vector<EndTiming>& ends) {
  EndGroup group;
  for (const auto& e : ends) {
    ++group.ends;
    char text[320];
    std::snprintf(text, sizeof text,
                  "%s: instrument %d, L = %d, end reached at cycle %llu, result first beat %llu cycles later, %s%s, "
                  "%d decided waiting: %s",
                  what.c_str(), e.instrument, e.distinct, (unsigned long long)e.reach_cycle,
                  (unsigned long long)e.latency, e.result_cycle ? "" : "no result, ",
                  e.in_scan ? "an earlier end's result not yet out" : "scan unit free", e.waiting,
                  e.held ? "held to L + 64" : "outside the budget's condition");
    h.note(text);
    h.check(e.reach_cycle != 0, what + ": end reached");
    h.check(e.result_cycle != 0, what + ": result seen for instrument " + std::to_string(e.instrument));
    if (!e.held || !e.result_cycle) continue;
    ++group.held;
    uint64_t budget = uint64_t(e.distinct) + kBudgetSlack;
    if (e.latency > budget) ++group.over;
    long excess = long(e.latency) - e.distinct;
    if (excess > group.excess) {
      group.excess = excess;
      group.latency = e.latency;
      group.distinct = e.distinct;
    }
  }
  return group;
}

void report_group(Harness& h, const std::string& what, const EndGroup& group) {
  char text[300];
  std::snprintf(text, sizeof text,
                "%s: %d ends, %d held to the budget, %d above L + 64, worst L = %d with the first beat %llu cycles "
                "after the end (L + %ld)",
                what.c_str(), group.ends, group.held, group.over, group.distinct, (unsigned long long)group.latency,
                group.held ? group.excess : 0L);
  h.note(text);
  std::printf("  %s\n", text);
  std::fflush(stdout);
  h.check(group.over == 0, "decision latency target missed, " + std::string(text));
}

namespace {

void open_quiet(Harness& h, int instrument, uint64_t end, bw::InstrSetup s) {
  s.end = end;
  h.stage(s);
  h.apb_write(bw::REG_IND_INTERVAL, kNoIndicatives);
  h.command(instrument, bw::CMD_CONFIGURE);
  h.command(instrument, bw::CMD_OPEN);
}

void open_quiet(Harness& h, int instrument, uint64_t end) {
  open_quiet(h, instrument, end, bw::default_setup(ref_of(instrument)));
}

// A book on two levels that trades 10 at band index 1,024
void build_small(Harness& h, int instrument) {
  h.send_record(add_order(h, instrument, 1, 0, price_at(instrument, 1024), 10));
  h.send_record(add_order(h, instrument, 2, 1, price_at(instrument, 1022), 10));
}

// This many orders a side on ten levels a side. A crossing book fills every order
void build_large(Harness& h, int instrument, int per_side, bool cross) {
  for (int k = 0; k < per_side && !h.aborted(); ++k) {
    int buy_index = cross ? 1025 + k % 10 : 1010 - k % 10;
    int sell_index = cross ? 1015 + k % 10 : 1030 + k % 10;
    h.send_record(add_order(h, instrument, k % 16, 0, price_at(instrument, buy_index), 1));
    h.send_record(add_order(h, instrument, (k + 7) % 16, 1, price_at(instrument, sell_index), 1));
  }
}

// First and last cycle of one instrument's messages of a type since a place in the log
struct Span {
  uint64_t first = 0;
  uint64_t last = 0;
  uint64_t count = 0;
};

Span span_of(const Harness& h, size_t mark, int instrument, int type, int code = -1) {
  Span s;
  for (size_t k = mark; k < h.seen().size(); ++k) {
    const Harness::Seen& seen = h.seen()[k];
    if (instrument_of(seen.msg) != instrument || seen.msg[0] != type) continue;
    if (code >= 0 && seen.msg[2] != code) continue;
    if (!s.count) s.first = seen.cycle;
    s.last = seen.cycle;
    ++s.count;
  }
  return s;
}

// Cycle of an instrument's first result after a place in the log, or 0
uint64_t result_of(const Harness& h, size_t mark, int instrument) {
  for (size_t k = mark; k < h.seen().size(); ++k)
    if (is_result(h.seen()[k].msg) && instrument_of(h.seen()[k].msg) == instrument) return h.seen()[k].cycle;
  return 0;
}

// Run until every end is reached and the model has nothing outstanding, recording
// the cycle in which each end is reached
void run_ends(Harness& h, std::vector<EndTiming>& ends, uint64_t limit, const std::function<void()>& each = nullptr) {
  uint64_t start = h.cycle();
  while (!h.aborted()) {
    for (auto& e : ends)
      if (!e.reach_cycle && h.now() >= e.end) e.reach_cycle = h.cycle();
    bool reached = std::all_of(ends.begin(), ends.end(), [](const EndTiming& e) { return e.reach_cycle != 0; });
    if (reached && h.ingress_idle() && h.model().pending() == 0) break;
    if (h.cycle() - start > limit) {
      h.error("ends not done within " + std::to_string(limit) + " cycles: " + h.model().pending_summary());
      break;
    }
    if (each) each();
    h.tick();
  }
  h.drain();
}

EndTiming end_of(Harness& h, int instrument, uint64_t end) {
  EndTiming e;
  e.instrument = instrument;
  e.end = end;
  e.distinct = h.model().distinct_prices(instrument);
  return e;
}

void close_all(Harness& h, const std::vector<int>& instruments) {
  for (int i : instruments)
    if (h.model().phase(i) != bw::PH_CLOSED) h.command(i, bw::CMD_CLOSE);
  h.drain();
}

// Most results out at once with no report, export or state message yet
int most_waiting(const Harness& h, size_t mark) {
  std::map<int, bool> waiting;
  int count = 0;
  int most = 0;
  for (size_t k = mark; k < h.seen().size(); ++k) {
    const bw::Msg& m = h.seen()[k].msg;
    int instrument = instrument_of(m);
    bool before = waiting[instrument];
    if (is_result(m))
      waiting[instrument] = true;
    else if (is_work(m))
      waiting[instrument] = false;
    count += int(waiting[instrument]) - int(before);
    most = std::max(most, count);
  }
  return most;
}

// ---------------------------------------------------------------------------
// An end during another instrument's allocation of 1,000 fills a side. Egress takes
// at least 4,000 cycles for those reports, so an end 1,500 cycles after the large
// book's end falls inside the allocation.

void test_order_alloc_end(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int large = 0;
  const int probe = 1;
  const int per_side = 1000;
  const uint64_t step = h.tod_step();
  const uint64_t trigger = h.now() + uint64_t(2 * per_side * 12 + 8000) * step;
  const uint64_t probe_end = trigger + 1500 * step;

  // Build both books
  open_quiet(h, large, trigger);
  open_quiet(h, probe, probe_end);
  build_large(h, large, per_side, true);
  build_small(h, probe);
  h.drain();
  h.check(h.now() + 1000 < trigger, "books built before the end");

  // Run both ends
  std::vector<EndTiming> ends = {end_of(h, large, trigger), end_of(h, probe, probe_end)};
  size_t mark = h.seen().size();
  run_ends(h, ends, 400000);
  judge_ends(h, mark, ends);

  // The probe's end falls between the large book's first report and its state message
  Span fills = span_of(h, mark, large, bw::MSG_EXEC);
  Span state = span_of(h, mark, large, bw::MSG_STATE, bw::PH_HANDED_OFF);
  std::printf("  allocation: %llu reports, cycles %llu..%llu, state message %llu; probe end %llu, result %llu\n",
              (unsigned long long)fills.count, (unsigned long long)fills.first, (unsigned long long)fills.last,
              (unsigned long long)state.first, (unsigned long long)ends[1].reach_cycle,
              (unsigned long long)ends[1].result_cycle);
  h.check(fills.count == uint64_t(2 * per_side), "every order of the large book filled");
  h.check(fills.first < ends[1].reach_cycle && ends[1].reach_cycle < state.first, "the end fell inside the allocation");
  h.check(ends[1].held, "the budget holds for the end during the allocation");
  report_group(h, "end during an allocation", hold_ends(h, "allocation", ends));
  close_all(h, {large, probe});
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Eighteen small books end one after another during one large export, 100 cycles
// apart, so 16 decisions wait for allocation and a further one waits in the scan unit

void test_order_queue_full(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int large = 0;
  const int count = 18;
  const int per_side = 2000;
  const uint64_t step = h.tod_step();
  if (h.params().num_instruments < count + 1) {
    h.error("the test needs " + std::to_string(count + 1) + " instruments");
    return;
  }
  const uint64_t trigger = h.now() + uint64_t(2 * per_side * 12 + 8000) * step;

  // Build the books, the large one last
  std::vector<EndTiming> ends;
  std::vector<int> instruments = {large};
  for (int k = 0; k < count; ++k) {
    int instrument = 1 + k;
    uint64_t end = trigger + uint64_t(400 + 100 * k) * step;
    open_quiet(h, instrument, end);
    build_small(h, instrument);
    instruments.push_back(instrument);
  }
  open_quiet(h, large, trigger);
  build_large(h, large, per_side, false);
  h.drain();
  h.check(h.now() + 1000 < trigger, "books built before the ends");
  ends.push_back(end_of(h, large, trigger));
  for (int k = 0; k < count; ++k) ends.push_back(end_of(h, 1 + k, trigger + uint64_t(400 + 100 * k) * step));

  // Run every end
  size_t mark = h.seen().size();
  run_ends(h, ends, 800000);
  judge_ends(h, mark, ends);

  // Every small end falls inside the export
  Span exported = span_of(h, mark, large, bw::MSG_RESIDUAL);
  Span state = span_of(h, mark, large, bw::MSG_STATE, bw::PH_HANDED_OFF);
  std::printf("  export: %llu messages, cycles %llu..%llu, state message %llu\n", (unsigned long long)exported.count,
              (unsigned long long)exported.first, (unsigned long long)exported.last,
              (unsigned long long)state.first);
  h.check(exported.count == uint64_t(2 * per_side), "every order of the large book exported");
  for (int k = 1; k <= count; ++k)
    h.check(exported.first < ends[size_t(k)].reach_cycle && ends[size_t(k)].reach_cycle < state.first,
            "end of instrument " + std::to_string(k) + " inside the export");

  // Results in start order, which is end order here
  uint64_t previous = 0;
  for (int k = 1; k <= count; ++k) {
    uint64_t at = ends[size_t(k)].result_cycle;
    h.check(at > previous, "result of instrument " + std::to_string(k) + " after the one before it");
    previous = at;
  }
  int most = most_waiting(h, mark);
  std::printf("  most results out at once ahead of their allocation: %d\n", most);
  if (most >= bw::kDecidedWaiting) cover_hit("order_decided_waiting_full");
  EndGroup group = hold_ends(h, "queue", ends);
  h.check(group.held >= bw::kDecidedWaiting, "at least 16 of the small ends met the budget's condition at the ports");
  report_group(h, "18 ends during an export", group);
  close_all(h, instruments);
  h.check_registers();
}

// ---------------------------------------------------------------------------
// An extension outcome during another instrument's export: the notice comes during
// the export and the extension state message after the export's state message

void test_order_extension_export(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int large = 0;
  const int probe = 1;
  const int per_side = 800;
  const uint64_t step = h.tod_step();
  const uint64_t trigger = h.now() + uint64_t(2 * per_side * 12 + 8000) * step;
  const uint64_t probe_end = trigger + 1200 * step;

  // The probe trades at index 1,048, above its collar, and may extend once
  bw::InstrSetup s = bw::default_setup(ref_of(probe));
  s.collar_low = 1004;
  s.collar_high = 1044;
  s.ext_step = 8;
  s.ext_max = 1;
  s.ext_duration = 6000 * step;
  open_quiet(h, probe, probe_end, s);
  h.send_record(add_order(h, probe, 1, 0, price_at(probe, 1050), 10));
  h.send_record(add_order(h, probe, 2, 1, price_at(probe, 1048), 10));
  open_quiet(h, large, trigger);
  build_large(h, large, per_side, false);
  h.drain();
  h.check(h.now() + 1000 < trigger, "books built before the ends");

  std::vector<EndTiming> ends = {end_of(h, large, trigger), end_of(h, probe, probe_end)};
  size_t mark = h.seen().size();
  run_ends(h, ends, 400000);
  judge_ends(h, mark, ends);

  // Let the extended auction end
  uint64_t start = h.cycle();
  while (h.model().phase(probe) != bw::PH_HANDED_OFF && !h.aborted() && h.cycle() - start < 100000) h.tick();
  h.drain();

  // Notice during the export, each state message after its own job's messages
  Span exported = span_of(h, mark, large, bw::MSG_RESIDUAL);
  Span state = span_of(h, mark, large, bw::MSG_STATE, bw::PH_HANDED_OFF);
  Span notice = span_of(h, mark, probe, bw::MSG_EXTENSION);
  Span extended = span_of(h, mark, probe, bw::MSG_STATE, bw::PH_EXTENSION);
  Span traded = span_of(h, mark, probe, bw::MSG_AUCTION);
  std::printf("  export cycles %llu..%llu, state %llu; probe end %llu, notice %llu, extension state %llu, "
              "result after the extension %llu\n",
              (unsigned long long)exported.first, (unsigned long long)exported.last, (unsigned long long)state.first,
              (unsigned long long)ends[1].reach_cycle, (unsigned long long)notice.first,
              (unsigned long long)extended.first, (unsigned long long)traded.first);
  h.check(exported.count == uint64_t(2 * per_side), "every order of the large book exported");
  h.check(notice.count == 1 && extended.count == 1, "one extension notice and one extension state message");
  h.check(exported.first < ends[1].reach_cycle && ends[1].reach_cycle < state.first, "the end fell inside the export");
  h.check(extended.first > notice.first, "extension state message after its own extension notice");
  h.check(state.first > exported.last, "hand-off state message after the last export message");
  if (notice.count && notice.first < state.first) cover_hit("order_extension_during_export");
  h.check(ends[1].held, "the budget holds for the end during the export");
  report_group(h, "extension during an export", hold_ends(h, "extension", ends));
  h.check(traded.count == 1 && h.model().phase(probe) == bw::PH_HANDED_OFF, "the extended auction traded");
  close_all(h, {large, probe});
  h.check_registers();
}

// ---------------------------------------------------------------------------
// A close of a third instrument written while two decided uncrosses wait behind a
// large allocation: its purge runs after all three allocations

void test_order_close_waits(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int large = 0;
  const int closed = 3;
  const int per_side = 600;
  const uint64_t step = h.tod_step();
  const uint64_t trigger = h.now() + uint64_t(2 * per_side * 12 + 8000) * step;

  // Two small books end during the allocation, a resting book waits for its close
  open_quiet(h, 1, trigger + 300 * step);
  build_small(h, 1);
  open_quiet(h, 2, trigger + 500 * step);
  build_small(h, 2);
  open_quiet(h, closed, kFarEnd);
  for (int k = 0; k < 20; ++k)
    h.send_record(add_order(h, closed, k % 4, k % 2, price_at(closed, k % 2 ? 1040 + k : 1000 - k), 3));
  open_quiet(h, large, trigger);
  build_large(h, large, per_side, true);
  h.drain();
  h.check(h.now() + 1000 < trigger, "books built before the ends");
  std::vector<EndTiming> ends = {end_of(h, large, trigger), end_of(h, 1, trigger + 300 * step),
                                 end_of(h, 2, trigger + 500 * step)};

  // Write the close once both small results are out, which the budget puts well
  // inside the allocation
  size_t mark = h.seen().size();
  bool written = false;
  uint64_t close_cycle = 0;
  int waiting_at_close = 0;
  run_ends(h, ends, 400000, [&]() {
    if (written || !ends[2].reach_cycle || h.cycle() < ends[2].reach_cycle + 200) return;
    written = true;
    close_cycle = h.cycle();
    for (int i : {1, 2})
      if (result_of(h, mark, i) && !span_of(h, mark, i, bw::MSG_EXEC).count) ++waiting_at_close;
    h.apb_write(bw::REG_CMD, uint32_t(closed) | (bw::CMD_CLOSE << 8));
  });
  judge_ends(h, mark, ends);

  // The purge comes after every report and export of the uncrosses decided before
  // the close, whose state messages may still be out
  Span closing = span_of(h, mark, closed, bw::MSG_STATE, bw::PH_CLOSING);
  Span purge = span_of(h, mark, closed, bw::MSG_PURGE);
  Span fills = span_of(h, mark, large, bw::MSG_EXEC);
  uint64_t last_work = 0;
  for (int i : {large, 1, 2}) {
    last_work = std::max(last_work, span_of(h, mark, i, bw::MSG_EXEC).last);
    last_work = std::max(last_work, span_of(h, mark, i, bw::MSG_RESIDUAL).last);
  }
  std::printf("  allocation %llu..%llu; close written at %llu with %d decided waiting; closing %llu, purge %llu..%llu, "
              "last report or export of the uncrosses %llu\n",
              (unsigned long long)fills.first, (unsigned long long)fills.last, (unsigned long long)close_cycle,
              waiting_at_close, (unsigned long long)closing.first, (unsigned long long)purge.first,
              (unsigned long long)purge.last, (unsigned long long)last_work);
  h.check(written && close_cycle < fills.last, "the close was written during the large allocation");
  h.check(waiting_at_close == 2, "both small uncrosses decided and waiting when the close was written");
  h.check(purge.count == 20, "every order of the closed book purged");
  bool purge_after = last_work && purge.first > last_work;
  h.check(purge_after, "the purge after the allocations decided before it");
  if (waiting_at_close && purge_after) cover_hit("order_purge_after_waiting");
  report_group(h, "ends before a close", hold_ends(h, "close", ends));
  h.check(h.model().phase(closed) == bw::PH_CLOSED, "closed");
  close_all(h, {large, 1, 2});
  h.check_registers();
}

}  // namespace

void add_order_tests(std::map<std::string, TestFn>& registry) {
  registry["order_alloc_end"] = test_order_alloc_end;
  registry["order_queue_full"] = test_order_queue_full;
  registry["order_extension_export"] = test_order_extension_export;
  registry["order_close_waits"] = test_order_close_waits;
}

}  // namespace tb
