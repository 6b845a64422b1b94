// Record path rate per record kind
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_harness.h"
#include "tb_monitor.h"

namespace tb {

namespace {

using bw::RecordFields;

constexpr uint64_t kFarEnd = uint64_t(1) << 62;
constexpr uint32_t kNoIndicatives = 0xFFFFFFFFu;

// Egress opens once ingress has taken no beat for this many cycles, so that the
// backlog is as deep as the block lets it grow
constexpr uint64_t kStallQuiet = 64;
constexpr uint64_t kStallLimit = 20000;

// An acknowledgement leaves egress at most this many cycles after it was made, as
// long as egress is never busy for longer in a row. The window's span is then off by
// at most this much, a few percent of a window.
constexpr uint64_t kLongestBusyRun = 16;

// Fewer acknowledgements in a window than this measure too little
constexpr uint64_t kMinWindow = 8;

// The specification's bounds: any one kind alone, and a mix with modifies in it
constexpr double kKindBound = 8.0;
constexpr double kMixBound = 6.0;

// Orders per level of the deep book
constexpr int kDeepOrdersPerLevel = 9;

enum RateKind { RATE_ADD, RATE_CANCEL, RATE_KEEP, RATE_RAISE, RATE_MOVE };

// Spread: the store at 75% over the prices next to each reference price. Deep: the
// same orders on fewer prices. Alone: one order on every other such price.
enum BookShape { BOOK_SPREAD, BOOK_DEEP, BOOK_ALONE };

// Records of one measurement: a deck of kinds dealt in shuffled order, the book they
// meet, and the bound
struct RateMix {
  const char* name;
  std::vector<RateKind> deck;
  BookShape shape;
  double bound;
  int backlogs;
};

struct Resting {
  int instrument;
  int session;
  uint64_t coid;
  int side;
  int offset;  // ticks away from the reference price, on the passive side
  uint32_t qty;
  bool dead;
};

// The resting book that the test builds, and the records that change it
class RateBook {
 public:
  explicit RateBook(Harness& h)
      : h_(h), resting_(size_t(h.params().num_instruments) * 2 * (bw::kRefIndex + 1), 0) {}

  int live() const { return int(orders_.size()) - dead_; }

  RecordFields add() {
    const int instruments = h_.params().num_instruments;
    int instrument = int(h_.below(uint64_t(instruments)));
    int side = int(h_.below(2));
    int offset = 1 + int(h_.below(uint64_t(levels_per_side_)));

    // Draw again until the price is free, so that every order is alone on its level
    while (alone_ && resting_[place(instrument, side, offset)]) {
      instrument = int(h_.below(uint64_t(instruments)));
      side = int(h_.below(2));
      offset = 1 + int(h_.below(uint64_t(levels_per_side_)));
    }
    uint32_t qty = 100 + uint32_t(h_.below(900));
    int session = int(h_.below(bw::kSessions));
    RecordFields f = add_order(h_, instrument, session, side, price_of(instrument, side, offset), qty);
    orders_.push_back(Resting{instrument, session, f.coid, side, offset, qty, false});
    ++resting_[place(instrument, side, offset)];
    return f;
  }

  // Bring the book to a new set of prices. Orders beyond them move onto them, or are
  // cancelled when every order must be alone, and so is every order but one of a
  // shared price.
  void reshape(int levels_per_side, bool alone) {
    compact();
    levels_per_side_ = levels_per_side;
    alone_ = alone;
    for (Resting& o : orders_) {
      int& here = resting_[place(o.instrument, o.side, o.offset)];
      if (alone_ && (o.offset > levels_per_side_ || here > 1)) {
        --here;
        o.dead = true;
        ++dead_;
        h_.send_record(cancel_order(h_, o.instrument, o.session, o.coid));
      } else if (o.offset > levels_per_side_) {
        h_.send_record(move(o));
      }
    }
    compact();
  }

  // Orders resting before the backlog, each taken at most once in it
  void begin_backlog() {
    compact();
    untouched_ = orders_.size();
  }

  RecordFields next(RateKind kind) {
    if (kind == RATE_ADD || untouched_ == 0) return add();
    size_t k = size_t(h_.below(untouched_));
    std::swap(orders_[k], orders_[untouched_ - 1]);
    Resting& o = orders_[--untouched_];
    if (kind == RATE_CANCEL) {
      --resting_[place(o.instrument, o.side, o.offset)];
      o.dead = true;
      ++dead_;
      return cancel_order(h_, o.instrument, o.session, o.coid);
    }
    if (kind == RATE_KEEP && o.qty > 1) {
      o.qty -= 1 + uint32_t(h_.below(std::min<uint32_t>(o.qty - 1, 10)));
      return modify_order(h_, o.instrument, o.session, o.coid, o.side, price_of(o.instrument, o.side, o.offset),
                          o.qty, 0);
    }

    // Raise the quantity at the same price, so the order goes to the tail of its level
    if (kind == RATE_RAISE) {
      o.qty += 1 + uint32_t(h_.below(10));
      return modify_order(h_, o.instrument, o.session, o.coid, o.side, price_of(o.instrument, o.side, o.offset),
                          o.qty, 0);
    }
    return move(o);
  }

  // Cancel or add until the store holds the target
  void restore(int target) {
    compact();
    while (live() > target) {
      size_t k = size_t(h_.below(orders_.size()));
      std::swap(orders_[k], orders_.back());
      Resting o = orders_.back();
      orders_.pop_back();
      --resting_[place(o.instrument, o.side, o.offset)];
      h_.send_record(cancel_order(h_, o.instrument, o.session, o.coid));
    }
    while (live() < target) h_.send_record(add());
  }

 private:
  int64_t price_of(int instrument, int side, int offset) const {
    return price_at(instrument, side == 0 ? bw::kRefIndex - offset : bw::kRefIndex + offset);
  }

  size_t place(int instrument, int side, int offset) const {
    return (size_t(instrument) * 2 + size_t(side)) * (bw::kRefIndex + 1) + size_t(offset);
  }

  // Modify an order to another price on its side, a free one when orders are alone
  RecordFields move(Resting& o) {
    int offset = 0;
    if (o.offset > levels_per_side_) {
      offset = 1 + int(h_.below(uint64_t(levels_per_side_)));
    } else {
      offset = 1 + int(h_.below(uint64_t(levels_per_side_ - 1)));
      if (offset >= o.offset) ++offset;
    }
    while (alone_ && resting_[place(o.instrument, o.side, offset)]) {
      offset = 1 + int(h_.below(uint64_t(levels_per_side_)));
    }
    --resting_[place(o.instrument, o.side, o.offset)];
    o.offset = offset;
    ++resting_[place(o.instrument, o.side, o.offset)];
    return modify_order(h_, o.instrument, o.session, o.coid, o.side, price_of(o.instrument, o.side, o.offset), o.qty,
                        0);
  }

  void compact() {
    orders_.erase(std::remove_if(orders_.begin(), orders_.end(), [](const Resting& o) { return o.dead; }),
                  orders_.end());
    dead_ = 0;
  }

  Harness& h_;
  int levels_per_side_ = 2;
  bool alone_ = false;
  std::vector<Resting> orders_;
  std::vector<int> resting_;  // orders at each instrument, side and offset
  size_t untouched_ = 0;
  int dead_ = 0;
};

// One backlog as the ports show it
struct Window {
  uint64_t queued = 0;    // records accepted behind the blocked egress
  uint64_t records = 0;   // acknowledgement intervals in the window
  uint64_t cycles = 0;    // cycles between the window's first and last acknowledgement
  uint64_t busy = 0;      // window cycles with m_axis_tvalid high
  uint64_t longest = 0;   // longest run of such cycles
  bool ok = false;
};

// Build a backlog behind a blocked egress, open egress and time the acknowledgements.
// Ingress is fed at full rate throughout, and the records behind the backlog keep the
// record path busy past its last record. The window starts at the first
// acknowledgement after egress first goes idle, so that the acknowledgements made
// while egress was blocked are left out, and it ends at the acknowledgement of the
// last record accepted before egress opened. Every record in it was waiting in the
// block, so the acknowledgements come at the record path's own rate.
Window run_backlog(Harness& h, RateBook& book, const RateMix& mix, std::vector<RateKind>& deck, size_t& dealt) {
  Window w;
  h.set_egress(EGRESS_READY);
  h.drain();
  book.begin_backlog();
  auto feed = [&]() {
    if (!h.ingress_idle()) return;
    if (dealt == deck.size()) {
      for (size_t i = deck.size(); i > 1; --i) std::swap(deck[i - 1], deck[size_t(h.below(i))]);
      dealt = 0;
    }
    h.send_record(book.next(deck[dealt++]));
  };

  // Fill the block behind a blocked egress
  const size_t mark = h.seen().size();
  const uint64_t frames_before = h.frames_sent;
  h.set_egress(EGRESS_BLOCK);
  uint64_t quiet = 0;
  const uint64_t stall_start = h.cycle();
  while (quiet < kStallQuiet && !h.aborted()) {
    feed();
    h.tick();
    const Io& p = h.last_cycle();
    quiet = p.s_tvalid && p.s_tready ? 0 : quiet + 1;
    if (h.cycle() - stall_start > kStallLimit) {
      h.error(std::string(mix.name) + ": ingress still takes beats after " + std::to_string(kStallLimit) +
              " cycles behind a blocked egress");
      return w;
    }
  }
  w.queued = h.frames_sent - frames_before;
  h.check(h.seen().size() == mark, "no message leaves a blocked egress");

  // Open egress and follow it until the backlog is answered
  h.set_egress(EGRESS_READY);
  const uint64_t open = h.cycle();
  std::vector<uint8_t> valid;
  uint64_t idle_at = 0;
  while (h.seen().size() - mark < w.queued && !h.aborted()) {
    feed();
    h.tick();
    const Io& p = h.last_cycle();
    valid.push_back(p.m_tvalid);
    if (!p.m_tvalid && !idle_at) idle_at = h.cycle();
    if (h.cycle() - open > 400 * w.queued + 20000) {
      h.error(std::string(mix.name) + ": backlog of " + std::to_string(w.queued) + " records not answered");
      return w;
    }
  }

  // Every message of the backlog is an acknowledgement
  for (size_t k = mark; k < h.seen().size(); ++k) {
    if (h.seen()[k].msg[0] == bw::MSG_ACK) continue;
    h.error(std::string(mix.name) + ": not an acknowledgement: " + bw::describe_msg(h.seen()[k].msg));
    return w;
  }

  // Window from the first acknowledgement after egress went idle to the backlog's last
  size_t first = mark;
  while (first < h.seen().size() && (!idle_at || h.seen()[first].cycle <= idle_at)) ++first;
  const size_t last = mark + size_t(w.queued) - 1;
  if (first >= last || last - first < kMinWindow) {
    char text[200];
    std::snprintf(text, sizeof text,
                  "%s: %llu records queued, but egress caught up only %zu acknowledgements before the last, so the "
                  "window measures too little",
                  mix.name, (unsigned long long)w.queued, first < last ? last - first : size_t(0));
    h.error(text);
    return w;
  }
  const uint64_t from = h.seen()[first].cycle;
  const uint64_t to = h.seen()[last].cycle;
  w.records = uint64_t(last - first);
  w.cycles = to - from;
  uint64_t run = 0;
  for (uint64_t c = from + 1; c <= to; ++c) {
    // valid[i] holds the pins of the cycle that the edge counted as open + i + 1 closed
    bool busy = valid[size_t(c - open - 1)] != 0;
    w.busy += busy;
    run = busy ? run + 1 : 0;
    w.longest = std::max(w.longest, run);
  }
  w.ok = true;

  // Answer the records behind the backlog too
  h.drain();
  return w;
}

void test_record_rate(Harness& h) {
  auto started = std::chrono::steady_clock::now();
  const int instruments = h.params().num_instruments;
  const int target = h.params().num_orders * 3 / 4;
  const int spread_levels = std::max(2, (h.params().num_levels * 7 / 8) / (2 * instruments));
  const int deep_levels =
      std::max(2, (target + kDeepOrdersPerLevel * instruments) / (2 * kDeepOrdersPerLevel * instruments));
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);

  // Open every instrument without indicatives, so that egress carries acknowledgements alone
  for (int i = 0; i < instruments; ++i) {
    bw::InstrSetup s = bw::default_setup(ref_of(i));
    s.end = kFarEnd;
    h.stage(s);
    h.apb_write(bw::REG_IND_INTERVAL, kNoIndicatives);
    h.command(i, bw::CMD_CONFIGURE);
    h.command(i, bw::CMD_OPEN);
  }

  // Alone first, from the empty store, because it holds the fewest orders
  const std::vector<RateMix> mixes = {
      {"modify_move_alone", {RATE_MOVE}, BOOK_ALONE, kKindBound, 12},
      {"add", {RATE_ADD}, BOOK_SPREAD, kKindBound, 12},
      {"cancel", {RATE_CANCEL}, BOOK_SPREAD, kKindBound, 12},
      {"modify_keep", {RATE_KEEP}, BOOK_SPREAD, kKindBound, 12},
      {"modify_raise", {RATE_RAISE}, BOOK_SPREAD, kKindBound, 12},
      {"modify_move", {RATE_MOVE}, BOOK_SPREAD, kKindBound, 12},
      {"mix_40add_20move_20keep_20cancel",
       {RATE_ADD, RATE_ADD, RATE_ADD, RATE_ADD, RATE_MOVE, RATE_MOVE, RATE_KEEP, RATE_KEEP, RATE_CANCEL, RATE_CANCEL},
       BOOK_SPREAD,
       kMixBound,
       24},
      {"mix_50add_30move_20cancel",
       {RATE_ADD, RATE_ADD, RATE_ADD, RATE_ADD, RATE_ADD, RATE_MOVE, RATE_MOVE, RATE_MOVE, RATE_CANCEL, RATE_CANCEL},
       BOOK_SPREAD,
       kMixBound,
       12},
      {"modify_move_deep", {RATE_MOVE}, BOOK_DEEP, kKindBound, 12},
  };

  // Orders and prices a side of each shape. Alone orders take half of the prices, as
  // many as the spread book has levels.
  const char* shape_names[] = {"spread", "deep", "alone"};
  const int shape_levels[] = {spread_levels, deep_levels, 2 * spread_levels};
  const int shape_target[] = {target, target, std::min(target, 2 * instruments * spread_levels)};

  RateBook book(h);
  char text[300];
  int shape = -1;
  for (const RateMix& mix : mixes) {
    if (h.aborted()) break;

    // Build the book that the kind meets
    if (mix.shape != shape) {
      shape = mix.shape;
      book.reshape(shape_levels[shape], shape == BOOK_ALONE);
      book.restore(shape_target[shape]);
      h.drain();
      h.check(h.model().orders_live() == shape_target[shape], std::string(shape_names[shape]) + " book filled");
      if (shape == BOOK_ALONE) {
        h.check(h.model().levels_live() == h.model().orders_live(), "every order of the alone book alone on its level");
      }
      std::snprintf(text, sizeof text, "%s book: %d orders on %d levels, %.1f orders per level, %d prices a side",
                    shape_names[shape], h.model().orders_live(), h.model().levels_live(),
                    double(h.model().orders_live()) / double(std::max(1, h.model().levels_live())),
                    shape_levels[shape]);
      h.note(text);
      h.monitor->checkpoint(std::string(shape_names[shape]) + " book filled");
    }

    std::vector<RateKind> deck = mix.deck;
    size_t dealt = deck.size();
    uint64_t records = 0;
    uint64_t cycles = 0;
    uint64_t busy = 0;
    uint64_t longest = 0;
    int measured = 0;
    for (int b = 0; b < mix.backlogs && !h.aborted(); ++b) {
      // Start each backlog from the shape's own store count
      book.restore(shape_target[shape]);
      Window w = run_backlog(h, book, mix, deck, dealt);
      if (!w.ok) continue;
      ++measured;
      records += w.records;
      cycles += w.cycles;
      busy += w.busy;
      longest = std::max(longest, w.longest);
      std::snprintf(text, sizeof text,
                    "%s backlog %d: %llu records queued, %llu cycles over %llu records, %.2f cycles per record, egress "
                    "busy on %.0f%% of the window, longest busy run %llu cycles",
                    mix.name, b + 1, (unsigned long long)w.queued, (unsigned long long)w.cycles,
                    (unsigned long long)w.records, double(w.cycles) / double(w.records),
                    100.0 * double(w.busy) / double(std::max<uint64_t>(w.cycles, 1)), (unsigned long long)w.longest);
      std::printf("  %s\n", text);
      std::fflush(stdout);

      // Check that the moves left every order alone
      if (shape == BOOK_ALONE) {
        h.check(h.model().levels_live() == h.model().orders_live(),
                std::string(mix.name) + ": every order alone on its level after the backlog");
      }
    }
    if (!records) {
      h.error(std::string(mix.name) + ": no backlog measured");
      continue;
    }
    double rate = double(cycles) / double(records);
    std::snprintf(text, sizeof text,
                  "record rate %s: %.2f cycles per record over %llu records in %d backlogs (bound %.1f), egress busy "
                  "on %.0f%%, longest busy run %llu cycles",
                  mix.name, rate, (unsigned long long)records, measured, mix.bound,
                  100.0 * double(busy) / double(std::max<uint64_t>(cycles, 1)), (unsigned long long)longest);
    h.note(text);
    h.check(measured == mix.backlogs, std::string(mix.name) + ": every backlog measured");
    h.check(longest <= kLongestBusyRun,
            std::string(mix.name) + ": egress busy for longer than " + std::to_string(kLongestBusyRun) +
                " cycles in a row, so it may limit the measure");
    h.check(rate <= mix.bound, std::string("record rate target missed: ") + text);
    h.monitor->checkpoint(std::string("after ") + mix.name);
  }

  h.drain();
  h.check_registers();
  std::snprintf(text, sizeof text, "record_rate took %.1f s",
                std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count());
  h.note(text);
}

}  // namespace

void add_record_rate_tests(std::map<std::string, TestFn>& registry) { registry["record_rate"] = test_record_rate; }

}  // namespace tb
