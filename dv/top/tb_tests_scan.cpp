// Changes aimed at a running indicative scan
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "tb_cover.h"
#include "tb_harness.h"

namespace tb {

namespace {

using bw::RecordFields;

constexpr int kInstrument = 0;
constexpr uint64_t kFarEnd = uint64_t(1) << 62;
constexpr uint64_t kWaitLimit = 100000;
constexpr int kRecordCycles = bw::kRecordBeats;

// Indices of the crossing pair: the buy level wins, away from the reference
constexpr int kWinIndex = 1030;
constexpr int kSellIndex = 1026;

// Abandoned sweeps allowed beyond the cancel-to-add gap, for the price re-read and
// its retries
constexpr uint64_t kReadSlack = 16;

// Cycles from the first change of a draw sweep to the second, which lands inside
// the scan that the first started
constexpr uint64_t kSecondChange = 80;

int instrument_of(const bw::Msg& m) { return m[4] | (m[5] << 8); }

uint16_t version_of(const bw::Msg& m) { return uint16_t(m[6] | (m[7] << 8)); }

void put64(Harness& h, uint32_t addr, uint64_t value) {
  h.apb_write(addr, uint32_t(value));
  h.apb_write(addr + 4, uint32_t(value >> 32));
}

// Time of day in an earlier cycle
uint64_t time_at(const Harness& h, uint64_t cycle) { return h.now() - (h.cycle() - cycle) * h.tod_step(); }

// Position of the acknowledgement of one record, or -1
long find_ack(const Harness& h, size_t from, int kind, uint64_t coid) {
  for (size_t k = from; k < h.seen().size(); ++k) {
    const bw::Msg& m = h.seen()[k].msg;
    if (m[0] == bw::MSG_ACK && m[2] == kind && bw::msg_u64(m, 16) == coid) return long(k);
  }
  return -1;
}

// Positions of the instrument's messages of one type
std::vector<size_t> find_type(const Harness& h, size_t from, int type) {
  std::vector<size_t> out;
  for (size_t k = from; k < h.seen().size(); ++k)
    if (h.seen()[k].msg[0] == type && instrument_of(h.seen()[k].msg) == kInstrument) out.push_back(k);
  return out;
}

// Tick until a message position is found
long wait_for(Harness& h, const std::function<long()>& find, const std::string& what) {
  uint64_t start = h.cycle();
  long at = find();
  while (at < 0 && h.cycle() - start < kWaitLimit && !h.aborted()) {
    h.tick();
    at = find();
  }
  if (at < 0) h.error("no " + what + " within " + std::to_string(kWaitLimit) + " cycles");
  return at;
}

long wait_ack(Harness& h, size_t from, int kind, uint64_t coid, const std::string& what) {
  return wait_for(h, [&] { return find_ack(h, from, kind, coid); }, "acknowledgement of " + what);
}

long wait_indicative(Harness& h, size_t from) {
  return wait_for(
      h,
      [&]() -> long {
        auto found = find_type(h, from, bw::MSG_INDICATIVE);
        return found.empty() ? -1 : long(found.front());
      },
      "indicative");
}

// Send one record so that its first beat is accepted at a given time of day
uint64_t send_at(Harness& h, const RecordFields& fields, uint64_t time) {
  Frame frame = h.make_frame(fields, Fault());
  frame.not_before = time;
  h.send(frame);
  return time + uint64_t(kRecordCycles - 1) * h.tod_step();
}

// Let every due scan finish, then hold the last published figures against the book
void settle(Harness& h, uint64_t cycles) {
  h.drain();
  h.run(cycles);
  h.drain();
  std::string why;
  h.check(h.model().ind().settled(kInstrument, &why), why);
}

void configure(Harness& h, uint64_t end, uint32_t interval, uint64_t window, uint32_t seed) {
  bw::InstrSetup s = bw::default_setup(ref_of(kInstrument));
  s.end = end;
  h.stage(s);
  h.apb_write(bw::REG_IND_INTERVAL, interval);
  put64(h, bw::REG_RANDOM_WINDOW, window);
  h.apb_write(bw::REG_RANDOM_SEED, seed);
  h.command(kInstrument, bw::CMD_CONFIGURE);
  h.command(kInstrument, bw::CMD_OPEN);
}

// Non-crossing levels on both sides that lengthen every scan, and the crossing
// pair: buy 40 at the winning index against sell 30 four ticks below, so the
// equilibrium is the buy level by market pressure
RecordFields build_book(Harness& h, int levels_per_side) {
  for (int k = 0; k < levels_per_side; ++k) {
    h.send_record(add_order(h, kInstrument, k % 16, 0, price_at(kInstrument, 1000 - 2 * k), 10));
    h.send_record(add_order(h, kInstrument, (k + 5) % 16, 1, price_at(kInstrument, 1060 + 2 * k), 10));
  }
  RecordFields winner = add_order(h, kInstrument, 1, 0, price_at(kInstrument, kWinIndex), 40);
  h.send_record(winner);
  h.send_record(add_order(h, kInstrument, 2, 1, price_at(kInstrument, kSellIndex), 30));
  return winner;
}

// Check the model puts the equilibrium on the winning level
void check_winner(Harness& h, const char* what) {
  bw::IndFigures f = h.model().indicative_figures(kInstrument);
  h.check(f.price == price_at(kInstrument, kWinIndex) && f.volume > 0 && !(f.flags & bw::IND_REFERENCE),
          std::string(what) + ": the equilibrium is not on the winning buy level, model " + bw::describe_figures(f));
}

// ---------------------------------------------------------------------------
// Winning level emptied and created again at the same tick during a scan

struct RecreateSweep {
  long offset = 0;
  uint32_t abandoned = 0;
  bool start_version = false;  // the first indicative carried the start version
  bool after_add = false;      // and left after the add's acknowledgement
  uint64_t gap = 0;            // cycles between the cancel's and the add's acknowledgements
};

void test_ind_recreate(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const uint64_t step = h.tod_step();
  const uint32_t interval = 1000;
  const uint64_t interval_cycles = interval / step + 1;
  const int levels = std::min(120, h.params().num_levels / 4);
  configure(h, kFarEnd, interval, 0, 1);
  RecordFields winner = build_book(h, levels);
  settle(h, 4 * interval_cycles);
  check_winner(h, "built book");
  h.note("book of " + std::to_string(h.model().distinct_prices(kInstrument)) + " distinct prices built");

  // One sweep: a sell of 5 at the sell index changes the figures and publishes
  // (the anchor), its cancel at once makes the instrument due one interval after
  // the anchor, and the winning level's cancel and add land at the offset
  auto sweep = [&](bool aimed, long offset, long* window, long* latency) {
    RecreateSweep r;
    r.offset = offset;
    uint32_t abandoned_before = h.apb_read(bw::REG_IND_ABANDONED);
    size_t mark = h.seen().size();
    RecordFields extra = add_order(h, kInstrument, 3, 1, price_at(kInstrument, kSellIndex), 5);
    h.send_record(extra);
    long anchor = wait_indicative(h, mark);
    if (anchor < 0) return r;
    uint64_t due = time_at(h, h.seen()[size_t(anchor)].cycle) + interval;

    size_t back_mark = h.seen().size();
    RecordFields back = cancel_order(h, kInstrument, 3, extra.coid);
    h.send_record(back);
    long back_at = wait_ack(h, back_mark, bw::KIND_CANCEL, back.coid, "the changing sell's cancel");
    if (back_at < 0) return r;
    uint64_t back_stamp = h.last_stamps.back();
    uint16_t start_version = uint16_t(h.model().book_version(kInstrument));

    long cancel_at = -1;
    long add_at = -1;
    RecordFields renew;
    uint64_t stamp_wanted = 0;
    size_t mark_cancel = h.seen().size();
    if (aimed) {
      uint64_t first_beat = due + uint64_t(int64_t(offset) * int64_t(step));
      h.check(first_beat > h.now(), "sweep offset " + std::to_string(offset) + " lies ahead of the time of day");
      RecordFields cancel = cancel_order(h, kInstrument, winner.session, winner.coid);
      renew = add_order(h, kInstrument, 4, 0, price_at(kInstrument, kWinIndex), 40);
      stamp_wanted = send_at(h, cancel, first_beat);
      h.send_record(renew);
      winner = renew;
      cancel_at = wait_ack(h, mark_cancel, bw::KIND_CANCEL, cancel.coid, "the winning level's cancel");
      add_at = wait_ack(h, mark_cancel, bw::KIND_ADD, renew.coid, "the winning level's new order");
      h.check(h.last_stamps.size() >= 2 && h.last_stamps[h.last_stamps.size() - 2] == stamp_wanted,
              "the winning level's cancel was stamped at the planned time");
      if (cancel_at >= 0 && add_at >= 0) r.gap = h.seen()[size_t(add_at)].cycle - h.seen()[size_t(cancel_at)].cycle;
    }
    settle(h, 2 * interval_cycles);

    // First indicative after the start version
    auto published = find_type(h, mark_cancel, bw::MSG_INDICATIVE);
    if (published.empty()) {
      h.error("sweep offset " + std::to_string(offset) + ": nothing published after the start version");
      return r;
    }
    const Harness::Seen& first = h.seen()[published.front()];
    r.start_version = version_of(first.msg) == start_version;
    r.after_add = add_at >= 0 && long(published.front()) > add_at;
    r.abandoned = h.apb_read(bw::REG_IND_ABANDONED) - abandoned_before;
    if (!aimed) {
      *window = long((time_at(h, first.cycle) - due) / step);
      *latency = long((time_at(h, h.seen()[size_t(back_at)].cycle) - back_stamp) / step);
      h.check(r.start_version && r.abandoned == 0, "the unaimed sweep published its start version");
    }
    return r;
  };

  // Measure the window from the due time to the publication, and the latency
  // from a record's stamp to its acknowledgement
  long window = 0;
  long latency = 0;
  sweep(false, 0, &window, &latency);
  char text[240];
  std::snprintf(text, sizeof text,
                "due time to publication: %ld cycles; stamp to acknowledgement: %ld cycles", window, latency);
  h.note(text);
  h.check(window > levels && window < long(interval_cycles) / 2, "the measured window fits the sweep");
  h.check(latency > 0 && latency < long(interval_cycles) / 4, "the measured latency fits the sweep");
  if (h.errors()) return;

  // Sweep from a commit well ahead of the due time to one past the publication
  const long first_offset = -(latency + 2 * kRecordCycles);
  const long last_offset = window + kRecordCycles;
  std::vector<RecreateSweep> results;
  for (long offset = first_offset; offset <= last_offset && !h.aborted(); ++offset) {
    results.push_back(sweep(true, offset, nullptr, nullptr));
    check_winner(h, "after a sweep");
    if ((offset - first_offset) % 50 == 0)
      std::printf("  sweep offset %ld of %ld\n", offset, last_offset), std::fflush(stdout);
  }

  // The abandoned sweeps are one run no longer than the gap in which the level is empty
  long run_first = -1;
  long run_last = -1;
  uint64_t gap = 0;
  int runs = 0;
  for (size_t k = 0; k < results.size(); ++k) {
    const RecreateSweep& r = results[k];
    gap = std::max(gap, r.gap);
    h.check(r.abandoned <= 1, "sweep offset " + std::to_string(r.offset) + " abandoned more than one scan");
    if (!r.abandoned) continue;
    if (run_last < 0 || r.offset != run_last + 1) {
      ++runs;
      run_first = r.offset;
    }
    run_last = r.offset;
  }
  long run_length = runs ? run_last - run_first + 1 : 0;

  // Sweeps ahead of that run re-read after the add, and those that carried the
  // start version saw the level emptied and created again during the scan
  uint64_t recreated = 0;
  uint64_t late = 0;
  for (const RecreateSweep& r : results) {
    if (runs && r.offset < run_first && r.start_version && r.after_add) ++recreated;
    if (runs && r.offset > run_last && r.start_version) ++late;
  }
  std::snprintf(text, sizeof text,
                "%zu sweeps from offset %ld to %ld; abandoned at offsets %ld to %ld (%d run); cancel-to-add gap %llu "
                "cycles; %llu re-reads of the re-created level published; %llu re-reads ahead of the cancel",
                results.size(), first_offset, last_offset, run_first, run_last, runs, (unsigned long long)gap,
                (unsigned long long)recreated, (unsigned long long)late);
  h.note(text);
  h.check(runs == 1, "the abandoned sweeps form exactly one run");
  h.check(run_length >= 1 && uint64_t(run_length) <= gap + kReadSlack,
          "the abandoned run is no longer than the time the level stays empty");
  h.check(recreated > 0, "some re-reads found the re-created level and published");
  h.check(late > 0, "some re-reads came ahead of the cancel");
  cover_hit("ind_reread_recreated_level", recreated);
  cover_hit("ind_reread_empty_level", uint64_t(run_length));
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Random-end draw during a running scan

struct DrawSweep {
  long offset = 0;
  uint32_t abandoned = 0;
  bool dropped = false;  // the draw left after the book moved on and the start version never published
  bool idle = false;     // the draw left while no scan could run
};

void test_ind_draw(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const uint64_t step = h.tod_step();
  const int levels = std::min(80, h.params().num_levels / 4);
  // The first draw of seed 2^31 lands half a window after the scheduled end, far
  // past each sweep, which closes the instrument before it
  const uint64_t window = uint64_t(1) << 39;
  const uint32_t seed = 0x80000000u;
  uint64_t build_cycles = uint64_t(2 * levels + 2) * kRecordCycles + 12000;

  // One sweep: open with the scheduled end at the offset from the first change's
  // stamp, build the book, then two changes in a row; the first starts a scan and
  // the second moves the book on while it runs
  auto sweep = [&](bool aimed, long offset, long* span) {
    DrawSweep r;
    r.offset = offset;
    uint64_t sweep_start = h.cycle();
    uint64_t first_beat = h.now() + build_cycles * step;
    uint64_t stamp = first_beat + uint64_t(kRecordCycles - 1) * step;
    uint64_t end = aimed ? stamp + uint64_t(int64_t(offset) * int64_t(step)) : stamp + 20 * build_cycles * step;
    configure(h, end, 0, window, seed);
    build_book(h, levels);
    settle(h, 800);
    h.check(h.now() + 200 * step < first_beat, "the book was built before the first change");
    check_winner(h, "built book");
    uint32_t abandoned_before = h.apb_read(bw::REG_IND_ABANDONED);
    if (!aimed) *span = long(h.cycle() - sweep_start);

    size_t mark = h.seen().size();
    RecordFields first = add_order(h, kInstrument, 5, 0, price_at(kInstrument, kWinIndex), 3);
    RecordFields second = add_order(h, kInstrument, 6, 0, price_at(kInstrument, kWinIndex), 2);
    uint64_t stamped = send_at(h, first, first_beat);
    send_at(h, second, first_beat + kSecondChange * step);
    long first_at = wait_ack(h, mark, bw::KIND_ADD, first.coid, "the first change");
    uint16_t start_version = uint16_t(h.model().book_version(kInstrument));
    long second_at = wait_ack(h, mark, bw::KIND_ADD, second.coid, "the second change");
    h.check(h.last_stamps.size() >= 2 && h.last_stamps[h.last_stamps.size() - 2] == stamped &&
                h.last_stamps.back() == stamped + kSecondChange * step,
            "the changes were stamped at the planned times");
    while (h.now() < end + 600 * step && aimed && !h.aborted()) h.tick();
    settle(h, 1200);
    r.abandoned = h.apb_read(bw::REG_IND_ABANDONED) - abandoned_before;

    auto published = find_type(h, mark, bw::MSG_INDICATIVE);
    auto states = find_type(h, mark, bw::MSG_STATE);
    h.check(published.size() >= 1, "the changes were published");
    bool start_seen = false;
    for (size_t k : published) start_seen = start_seen || version_of(h.seen()[k].msg) == start_version;
    if (!aimed) {
      std::string versions;
      for (size_t k : published) versions += " " + std::to_string(version_of(h.seen()[k].msg));
      h.note("unaimed sweep: start version " + std::to_string(start_version) + ", published versions" + versions +
             ", " + std::to_string(r.abandoned) + " abandoned, " + std::to_string(states.size()) + " state messages");
      h.check(start_seen && r.abandoned == 0 && states.empty(), "the unaimed sweep published its start version");
      long setup = *span;
      if (!published.empty()) *span = long((time_at(h, h.seen()[published.back()].cycle) - stamped) / step);
      build_cycles = uint64_t(setup) + 500;
      h.note("setup of a sweep: " + std::to_string(setup) + " cycles");
    } else if (states.size() != 1) {
      h.error("sweep offset " + std::to_string(offset) + ": " + std::to_string(states.size()) +
              " state messages where the draw's alone was expected");
    } else {
      long draw_at = long(states.front());
      h.check(bw::msg_u64(h.seen()[size_t(draw_at)].msg, 16) == end + (window >> 1),
              "the draw's state message carries the drawn end");

      // After a draw that followed the second change, the start version is never published
      for (size_t k : published)
        if (long(k) > draw_at && second_at >= 0 && draw_at > second_at)
          h.check(version_of(h.seen()[k].msg) != start_version,
                  "sweep offset " + std::to_string(offset) + ": an indicative of the start version after the draw");
      r.dropped = second_at >= 0 && draw_at > second_at && !start_seen;
      r.idle = draw_at < first_at || (!published.empty() && draw_at > long(published.back()));
    }

    // Close, so that the drawn end never fires
    h.command(kInstrument, bw::CMD_CLOSE);
    h.drain();
    return r;
  };

  // Measure the time from the first change's stamp to the last publication
  long span = 0;
  sweep(false, 0, &span);
  h.note("first change's stamp to the last publication: " + std::to_string(span) + " cycles");
  h.check(span > levels && span < 4000, "the measured span fits the sweep");
  if (h.errors()) return;

  const long first_offset = -2 * kRecordCycles;
  const long last_offset = span + 2 * kRecordCycles;
  std::vector<DrawSweep> results;
  for (long offset = first_offset; offset <= last_offset && !h.aborted(); ++offset) {
    results.push_back(sweep(true, offset, nullptr));
    if ((offset - first_offset) % 50 == 0)
      std::printf("  sweep offset %ld of %ld\n", offset, last_offset), std::fflush(stdout);
  }

  uint64_t abandoned = 0;
  uint64_t dropped = 0;
  uint64_t idle = 0;
  for (const DrawSweep& r : results) {
    if (r.abandoned) ++abandoned;
    if (r.dropped) ++dropped;
    if (r.idle) {
      ++idle;
      h.check(r.abandoned == 0, "sweep offset " + std::to_string(r.offset) + ": a draw with no scan running abandoned one");
    }
    h.check(r.abandoned <= 1, "sweep offset " + std::to_string(r.offset) + " abandoned more than one scan");
  }
  char text[240];
  std::snprintf(text, sizeof text,
                "%zu sweeps from offset %ld to %ld: %llu draws abandoned a scan, %llu dropped the start version after "
                "the book moved on, %llu met no scan",
                results.size(), first_offset, last_offset, (unsigned long long)abandoned, (unsigned long long)dropped,
                (unsigned long long)idle);
  h.note(text);
  h.check(abandoned > 0, "some draws abandoned a running scan");
  h.check(dropped > 0, "some draws dropped the start version after the book moved on");
  h.check(idle > 0, "some draws met no scan");
  cover_hit("ind_draw_abandoned_scan", abandoned);
  cover_hit("ind_draw_dropped_start", dropped);
  h.check_registers();
}

}  // namespace

void add_scan_tests(std::map<std::string, TestFn>& registry) {
  registry["ind_recreate"] = test_ind_recreate;
  registry["ind_draw"] = test_ind_draw;
}

}  // namespace tb
