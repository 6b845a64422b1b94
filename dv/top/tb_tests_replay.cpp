// Decision latency behind a replaying hold list
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_cover.h"
#include "tb_harness.h"
#include "tb_order.h"

namespace tb {

namespace {

constexpr uint32_t kNoIndicatives = 0xFFFFFFFFu;
constexpr int kBudgetSlack = 64;

// Instruments of a round
constexpr int kFront = 0;
constexpr int kHeld = 1;
constexpr int kExporter = 2;
constexpr int kFirstProbe = 3;

// Round sizes. The front book's icebergs export in two messages each, long enough
// for the held instrument to collect its records at full rate.
constexpr int kFrontOrders = 500;
constexpr int kHeldPairs = 90;
constexpr int kMaxProbes = 1;
constexpr int kHeldSession = 3;

// End offsets of the held and exporting instruments, in cycles after the trigger
constexpr uint64_t kHeldOffset = 200;
constexpr uint64_t kExporterOffset = 400;

int instrument_of(const bw::Msg& m) { return m[4] | (m[5] << 8); }

void open_quiet(Harness& h, int instrument, bw::InstrSetup s, uint64_t end) {
  s.end = end;
  h.stage(s);
  h.apb_write(bw::REG_IND_INTERVAL, kNoIndicatives);
  h.command(instrument, bw::CMD_CONFIGURE);
  h.command(instrument, bw::CMD_OPEN);
}

// First and last cycle of one instrument's messages of a type, counted from a base
struct Window {
  uint64_t first = 0;
  uint64_t last = 0;
  uint64_t count = 0;
};

Window window_of(const Harness& h, size_t mark, uint64_t base, int instrument, int type, int code = -1) {
  Window w;
  for (size_t k = mark; k < h.seen().size(); ++k) {
    const Harness::Seen& s = h.seen()[k];
    if (instrument_of(s.msg) != instrument || s.msg[0] != type) continue;
    if (code >= 0 && s.msg[2] != code) continue;
    uint64_t at = s.cycle > base ? s.cycle - base : 0;
    if (!w.count) w.first = at;
    w.last = at;
    ++w.count;
  }
  return w;
}

struct RoundFigures {
  Window replay;        // acknowledgements of the held records
  Window front;         // the front book's export
  Window exporter;      // the large book's export
  uint64_t extended = 0;  // the held instrument's extension state message
  int inside = 0;       // probe ends inside the replay while the large export runs
};

// Orders of the large book, with room left for the other books of a round
int exporter_orders(const Harness& h) { return h.params().num_orders - kFrontOrders - 3 - 2 * kMaxProbes - 16; }

// One round: the front book ends at the trigger and exports icebergs, the held
// instrument ends behind it, extends and holds its records until the front export is
// done, and the large book ends behind that. Its export starts as the held list
// replays. Probes of one price a side end at the given offsets.
RoundFigures replay_round(Harness& h, const std::vector<uint64_t>& offsets, EndGroup& group) {
  const uint64_t step = h.tod_step();
  const int large = exporter_orders(h);
  const int records = kFrontOrders + large + 2 + 2 * kMaxProbes;
  const uint64_t trigger = h.now() + (uint64_t(records) * 12 + 6000) * step;

  // Probes that trade 10 at one price, L = 2
  for (size_t k = 0; k < offsets.size(); ++k) {
    int instrument = kFirstProbe + int(k);
    open_quiet(h, instrument, bw::default_setup(ref_of(instrument)), trigger + offsets[k] * step);
    h.send_record(add_order(h, instrument, 1, 0, price_at(instrument, 1026), 10));
    h.send_record(add_order(h, instrument, 2, 1, price_at(instrument, 1022), 10));
  }

  // The held instrument trades at 1,048, above its collar, so it extends
  bw::InstrSetup held = bw::default_setup(ref_of(kHeld));
  held.collar_low = 1004;
  held.collar_high = 1044;
  held.ext_step = 8;
  held.ext_max = 1;
  held.ext_duration = uint64_t(1) << 40;
  open_quiet(h, kHeld, held, trigger + kHeldOffset * step);
  h.send_record(add_order(h, kHeld, 1, 0, price_at(kHeld, 1050), 10));
  h.send_record(add_order(h, kHeld, 2, 1, price_at(kHeld, 1048), 10));

  // The large book does not cross, so all of it is exported
  open_quiet(h, kExporter, bw::default_setup(ref_of(kExporter)), trigger + kExporterOffset * step);
  for (int k = 0; k < large && !h.aborted(); ++k) {
    int side = k % 2;
    int index = side ? 1030 + (k / 2) % 10 : 1010 - (k / 2) % 10;
    h.send_record(add_order(h, kExporter, k % 16, side, price_at(kExporter, index), 1));
  }

  // The front book of icebergs does not cross either
  open_quiet(h, kFront, bw::default_setup(ref_of(kFront)), trigger);
  for (int k = 0; k < kFrontOrders && !h.aborted(); ++k) {
    int side = k % 2;
    int index = side ? 1040 + (k / 2) % 10 : 1000 - (k / 2) % 10;
    h.send_record(add_order(h, kFront, k % 16, side, price_at(kFront, index), 4, false, 2));
  }
  h.drain();
  h.check(h.now() + 1000 < trigger, "books built before the trigger");

  // Records for the held instrument from its end on, an add and its cancel each time
  for (int k = 0; k < kHeldPairs; ++k) {
    bw::RecordFields add = add_order(h, kHeld, kHeldSession, 0, price_at(kHeld, 1000), 1);
    Frame frame = h.make_frame(add, Fault());
    if (k == 0) frame.not_before = trigger + kHeldOffset * step;
    h.send(frame);
    h.send_record(cancel_order(h, kHeld, kHeldSession, add.coid));
  }

  // Every end of the round
  auto end_of = [&](int instrument, uint64_t end) {
    EndTiming e;
    e.instrument = instrument;
    e.end = end;
    e.distinct = h.model().distinct_prices(instrument);
    return e;
  };
  std::vector<EndTiming> ends = {end_of(kFront, trigger), end_of(kHeld, trigger + kHeldOffset * step),
                                 end_of(kExporter, trigger + kExporterOffset * step)};
  for (size_t k = 0; k < offsets.size(); ++k)
    ends.push_back(end_of(kFirstProbe + int(k), trigger + offsets[k] * step));

  // Run until the large book is handed off, the held instrument has extended and
  // every record and probe is done
  size_t mark = h.seen().size();
  const uint64_t start = h.cycle();
  const uint64_t limit = 400000;
  while (!h.aborted()) {
    for (auto& e : ends)
      if (!e.reach_cycle && h.now() >= e.end) e.reach_cycle = h.cycle();
    bool reached = std::all_of(ends.begin(), ends.end(), [](const EndTiming& e) { return e.reach_cycle != 0; });
    bool probes_done = true;
    for (size_t k = 0; k < offsets.size(); ++k)
      probes_done = probes_done && h.model().phase(kFirstProbe + int(k)) == bw::PH_HANDED_OFF;
    if (reached && probes_done && h.ingress_idle() && h.model().pending() == 0 &&
        h.model().phase(kExporter) == bw::PH_HANDED_OFF && h.model().phase(kHeld) == bw::PH_EXTENSION)
      break;
    if (h.cycle() - start > limit) {
      h.error("round not done within " + std::to_string(limit) + " cycles: " + h.model().pending_summary());
      break;
    }
    h.tick();
  }
  h.drain();
  judge_ends(h, mark, ends);

  // Windows of the round, from the cycle in which the trigger was reached
  const uint64_t base = ends[0].reach_cycle;
  RoundFigures r;
  r.replay = window_of(h, mark, base, kHeld, bw::MSG_ACK);
  r.front = window_of(h, mark, base, kFront, bw::MSG_RESIDUAL);
  r.exporter = window_of(h, mark, base, kExporter, bw::MSG_RESIDUAL);
  Window extended = window_of(h, mark, base, kHeld, bw::MSG_STATE, bw::PH_EXTENSION);
  Window notice = window_of(h, mark, base, kHeld, bw::MSG_EXTENSION);
  r.extended = extended.first;
  char text[400];
  std::snprintf(text, sizeof text,
                "front export %llu..%llu (%llu messages), held extension notice %llu, extension state %llu, replayed "
                "acknowledgements %llu..%llu (%llu), large export %llu..%llu (%llu messages)",
                (unsigned long long)r.front.first, (unsigned long long)r.front.last,
                (unsigned long long)r.front.count, (unsigned long long)notice.first,
                (unsigned long long)r.extended, (unsigned long long)r.replay.first,
                (unsigned long long)r.replay.last, (unsigned long long)r.replay.count,
                (unsigned long long)r.exporter.first, (unsigned long long)r.exporter.last,
                (unsigned long long)r.exporter.count);
  h.note(text);
  h.check(r.front.count == uint64_t(2 * kFrontOrders), "every iceberg of the front book exported in two messages");
  h.check(r.exporter.count == uint64_t(large), "every order of the large book exported");
  h.check(notice.count == 1 && extended.count == 1, "one extension notice and one extension state of the held book");
  h.check(r.replay.count == uint64_t(2 * kHeldPairs), "every held record acknowledged");
  h.check(extended.count && r.replay.first > r.extended, "the held records were replayed after the extension state");
  h.check(r.extended > r.front.last, "the held instrument's extension state after the front export");
  h.check(r.exporter.last > r.replay.last, "the large export outlasts the replay");

  // Latency of every probe, measured as the latency test does
  std::vector<EndTiming> probes(ends.begin() + 3, ends.end());
  EndGroup round = hold_ends(h, "replay", probes);
  for (const auto& e : probes) {
    uint64_t at = e.reach_cycle - base;
    bool inside = at >= r.extended && at <= r.replay.last && at < r.exporter.last;
    char line[300];
    std::snprintf(line, sizeof line,
                  "  end %llu cycles after the trigger (replay %llu..%llu, large export %llu..%llu): L = %d, result "
                  "first beat %llu cycles after the end (budget L + 64 = %d)%s%s",
                  (unsigned long long)at, (unsigned long long)r.replay.first, (unsigned long long)r.replay.last,
                  (unsigned long long)r.exporter.first, (unsigned long long)r.exporter.last, e.distinct,
                  (unsigned long long)e.latency, e.distinct + kBudgetSlack, inside ? ", inside the replay" : "",
                  e.latency > uint64_t(e.distinct + kBudgetSlack) ? ", MISSED" : "");
    std::printf("%s\n", line);
    std::fflush(stdout);
    if (inside) {
      ++r.inside;
      cover_hit("end_during_replay_and_export");
    }
  }
  group.add(round);

  // Close every instrument for the next round
  for (size_t k = 0; k < offsets.size(); ++k) h.command(kFirstProbe + int(k), bw::CMD_CLOSE);
  for (int i : {kFront, kHeld, kExporter}) h.command(i, bw::CMD_CLOSE);
  h.drain();
  return r;
}

// An exporting instrument, another instrument's held records replaying at full rate
// and ends of one-price books swept over the replay
void test_latency_replay(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  if (h.params().num_instruments < kFirstProbe + kMaxProbes) {
    h.error("the test needs " + std::to_string(kFirstProbe + kMaxProbes) + " instruments");
    return;
  }

  // A round with no probe measures the replay window
  EndGroup unused;
  RoundFigures alone = replay_round(h, {}, unused);
  std::printf("  alone: extension state %llu, replay %llu..%llu, large export %llu..%llu cycles after the trigger\n",
              (unsigned long long)alone.extended, (unsigned long long)alone.replay.first,
              (unsigned long long)alone.replay.last, (unsigned long long)alone.exporter.first,
              (unsigned long long)alone.exporter.last);
  std::fflush(stdout);

  // Twelve ends from just before the extension state to the last replayed record,
  // each a cycle further on, one in each round, with the books built again for each
  const int count = 12;
  const uint64_t from = alone.extended > 40 ? alone.extended - 40 : 0;
  const uint64_t span = alone.replay.last > from ? alone.replay.last - from : 0;
  EndGroup group;
  int inside = 0;
  for (int k = 0; k < count && !h.aborted(); ++k) {
    uint64_t offset = from + span * uint64_t(k) / uint64_t(count - 1) + uint64_t(k);
    inside += replay_round(h, {offset}, group).inside;
  }
  report_group(h, "ends during a replay and a large export", group);
  char text[160];
  std::snprintf(text, sizeof text, "%d of %d ends inside the replay while the large export runs", inside, count);
  h.note(text);
  std::printf("  %s\n", text);
  h.check(group.ends == count && group.held == count, "every end met the budget's condition at the ports");
  h.check(inside >= count / 2, "at least half of the ends inside the replay while the large export runs");
  h.check_registers();
}

}  // namespace

void add_replay_tests(std::map<std::string, TestFn>& registry) { registry["latency_replay"] = test_latency_replay; }

}  // namespace tb
