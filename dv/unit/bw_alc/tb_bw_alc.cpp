// Allocation, purge and export testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vbw_alc.h"
#include "bw_tb.h"

namespace {

constexpr int kBandTicks = 2048;
constexpr int kRefIndex = 1024;
constexpr int kInstruments = 128;
constexpr int kHandles = 1 << 15;
constexpr uint64_t kWatchdog = 200000;

// Engine op fields
constexpr int kOpCode = 0;
constexpr int kOpInstr = 4;
constexpr int kOpSide = 15;
constexpr int kOpTick = 19;
constexpr int kOpPrice = 126;
constexpr int kOpHandle = 270;
constexpr int kOpFillQty = 285;
constexpr int kOpVolume = 317;
constexpr int kOpAux = 365;
constexpr int kOpFlags = 429;
constexpr int kCodeUncross = 6;
constexpr int kCodeFence = 7;
constexpr int kCodeAuction = 8;
constexpr int kCodeFill = 9;
constexpr int kCodePurge = 10;
constexpr int kCodeExport = 11;
constexpr int kCodeDone = 12;
constexpr int kCodeExtension = 13;
constexpr int kCodeState = 14;

// Commit notice fields
constexpr int kCommitInstr = 4;
constexpr int kCommitPhase = 11;
constexpr int kPhaseClosing = 5;

// Storage entry fields
constexpr int kAggQueueWidth = 94;
constexpr int kAggCount = 30;
constexpr int kAggTotal = 46;
constexpr int kAggInband = 282;
constexpr int kAggIo = 330;
constexpr int kLvlValid = 0;
constexpr int kLvlInstr = 1;
constexpr int kLvlSide = 8;
constexpr int kLvlTick = 9;
constexpr int kLvlQty = 20;
constexpr int kLvlCount = 68;
constexpr int kLvlHead = 84;
constexpr int kLvlTail = 99;
constexpr int kLvlIo = 114;

// Order classes
constexpr int kRegular = 0;
constexpr int kClosingOnly = 1;
constexpr int kImbalanceOnly = 2;

// Flags
constexpr int kFlagNoCross = 1;
constexpr int kFlagRefPrice = 2;
constexpr int kFlagNoTrade = 4;
constexpr int kFlagBeyond = 8;
constexpr int kExportFirst = 1;
constexpr int kExportExpire = 2;
constexpr int kWalkSibling = 4;
constexpr int kDonePurge = 1;
constexpr int kDoneExtend = 2;

// Outcomes
constexpr int kOutTrade = 0;
constexpr int kOutNoCross = 1;
constexpr int kOutExtend = 2;
constexpr int kOutNoTrade = 3;

enum Queue { kMarket = 0, kThrough = 1, kOutside = 2, kLevel = 3 };

template <typename Wide>
void set_bits(Wide& wide, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1)
      wide[bit / 32] |= mask;
    else
      wide[bit / 32] &= ~mask;
  }
}

template <typename Wide>
uint64_t get_bits(const Wide& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    if ((wide[bit / 32] >> (bit % 32)) & 1) value |= 1ull << i;
  }
  return value;
}

template <typename Wide>
void clear_wide(Wide& wide, int words) {
  for (int i = 0; i < words; ++i) wide[i] = 0;
}

struct Order {
  int instrument = 0;
  int side = 0;
  Queue queue = kLevel;
  int tick = 0;
  uint32_t qty = 0;
  uint32_t disp = 0;
  uint64_t price = 0;
  int cls = kRegular;
  bool live = false;
};

// Level key: instrument, side, band index and level class (1 for IO)
using LevelKey = std::tuple<int, int, int, int>;

// Book of every instrument: orders, queues in arrival order and levels
class BookModel {
 public:
  std::vector<Order> orders = std::vector<Order>(kHandles);
  std::map<std::tuple<int, int, int>, std::deque<int>> queues;
  std::map<LevelKey, std::deque<int>> levels;
  std::vector<int> free_handles;

  void reset(std::mt19937_64& rng) {
    orders.assign(kHandles, Order());
    queues.clear();
    levels.clear();
    free_handles.clear();
    for (int h = 0; h < kHandles; ++h) free_handles.push_back(h);
    std::shuffle(free_handles.begin(), free_handles.end(), rng);
  }

  static uint64_t tick_price(int tick) { return 5000000000ull + static_cast<uint64_t>(tick) * 1000000ull; }

  int add(int instrument, int side, Queue queue, int tick, uint32_t qty, uint32_t disp = 0, int cls = kRegular) {
    int handle = free_handles.back();
    free_handles.pop_back();
    Order& order = orders[handle];
    order.instrument = instrument;
    order.side = side;
    order.queue = queue;
    order.tick = tick;
    order.qty = qty;
    order.disp = disp;
    order.cls = cls;
    order.live = true;
    if (queue == kMarket) order.price = 0;
    else if (queue == kLevel) order.price = tick_price(tick);
    else order.price = tick_price(side ? -5 : kBandTicks + 5);
    if (queue == kLevel)
      levels[{instrument, side, tick, cls == kImbalanceOnly}].push_back(handle);
    else
      queues[{instrument, side, queue}].push_back(handle);
    return handle;
  }

  LevelKey key_of(int handle) const {
    const Order& order = orders[handle];
    return {order.instrument, order.side, order.tick, order.cls == kImbalanceOnly};
  }

  std::deque<int>* list_of(int handle) {
    Order& order = orders[handle];
    if (order.queue == kLevel) return &levels[key_of(handle)];
    return &queues[{order.instrument, order.side, order.queue}];
  }

  void remove(int handle) {
    Order& order = orders[handle];
    std::deque<int>* list = list_of(handle);
    list->erase(std::find(list->begin(), list->end(), handle));
    if (order.queue == kLevel && list->empty()) levels.erase(key_of(handle));
    order.live = false;
    free_handles.insert(free_handles.begin(), handle);
  }

  int next_of(int handle, bool* valid) {
    std::deque<int>* list = list_of(handle);
    auto it = std::find(list->begin(), list->end(), handle);
    ++it;
    *valid = (it != list->end());
    return *valid ? *it : 0;
  }

  const std::deque<int>& queue(int instrument, int side, Queue queue_id) {
    return queues[{instrument, side, queue_id}];
  }

  bool level_exists(int instrument, int side, int tick, int io = 0) {
    return levels.count({instrument, side, tick, io}) != 0;
  }

  std::deque<int>& level(int instrument, int side, int tick, int io = 0) { return levels[{instrument, side, tick, io}]; }

  uint64_t level_qty(int instrument, int side, int tick, int io = 0) {
    uint64_t total = 0;
    auto it = levels.find({instrument, side, tick, io});
    if (it != levels.end())
      for (int h : it->second) total += orders[h].qty;
    return total;
  }

  // Nearest level of one class at or beyond the tick in the given direction
  bool search(int instrument, int side, int tick, bool down, int io, int* found) {
    for (int t = tick; t >= 0 && t < kBandTicks; t += down ? -1 : 1) {
      if (level_exists(instrument, side, t, io)) {
        *found = t;
        return true;
      }
    }
    return false;
  }

  uint64_t queue_total(int instrument, int side, Queue queue_id) {
    uint64_t total = 0;
    for (int h : queues[{instrument, side, queue_id}]) total += orders[h].qty;
    return total;
  }

  uint64_t demand(int instrument, int tick) {
    uint64_t total = queue_total(instrument, 0, kMarket) + queue_total(instrument, 0, kThrough);
    for (int t = tick; t < kBandTicks; ++t)
      if (level_exists(instrument, 0, t)) total += level_qty(instrument, 0, t);
    return total;
  }

  uint64_t supply(int instrument, int tick) {
    uint64_t total = queue_total(instrument, 1, kMarket) + queue_total(instrument, 1, kThrough);
    for (int t = 0; t <= tick; ++t)
      if (level_exists(instrument, 1, t)) total += level_qty(instrument, 1, t);
    return total;
  }

  // IO buys at the tick and above, IO sells at the tick and below
  uint64_t io_demand(int instrument, int tick) {
    uint64_t total = 0;
    for (int t = tick; t < kBandTicks; ++t) total += level_qty(instrument, 0, t, 1);
    return total;
  }

  uint64_t io_supply(int instrument, int tick) {
    uint64_t total = 0;
    for (int t = 0; t <= tick; ++t) total += level_qty(instrument, 1, t, 1);
    return total;
  }
};

struct Fill {
  int handle;
  uint32_t qty;
};

// Levels of one class of a side from the best price towards a tick, each in arrival order
void ranked_levels(BookModel& book, int instrument, int side, int io, int tick, std::vector<int>* ranked) {
  for (int i = 0; i < kBandTicks; ++i) {
    int t = side == 0 ? kBandTicks - 1 - i : i;
    if (side == 0 ? t < tick : t > tick) break;
    if (book.level_exists(instrument, side, t, io))
      for (int h : book.level(instrument, side, t, io)) ranked->push_back(h);
  }
}

void fill_in_order(BookModel& book, const std::vector<int>& ranked, uint64_t volume, std::vector<Fill>* fills) {
  uint64_t left = volume;
  for (int h : ranked) {
    if (left == 0) break;
    uint32_t qty = static_cast<uint32_t>(std::min<uint64_t>(left, book.orders[h].qty));
    fills->push_back({h, qty});
    left -= qty;
  }
}

// Independent allocation by the rank rules: the side's regular and CO orders fill its volume less
// the extra volume, and its IO orders, when the side is opposite the surplus, fill the extra volume
std::vector<Fill> reference_allocation(BookModel& book, int instrument, int side, int tick, uint64_t volume,
                                       uint64_t extra = 0) {
  std::vector<int> ranked;
  for (int h : book.queue(instrument, side, kMarket)) ranked.push_back(h);
  for (int h : book.queue(instrument, side, kThrough)) ranked.push_back(h);
  ranked_levels(book, instrument, side, 0, tick, &ranked);
  std::vector<Fill> fills;
  fill_in_order(book, ranked, volume - extra, &fills);
  if (extra != 0) {
    std::vector<int> io_ranked;
    ranked_levels(book, instrument, side, 1, tick, &io_ranked);
    fill_in_order(book, io_ranked, extra, &fills);
  }
  return fills;
}

// An iceberg shows less than its remaining quantity
bool is_iceberg(const Order& order) { return order.disp != 0 && order.disp < order.qty; }

// Apply fills as the engine does: a partly filled iceberg shows at most what remains
void apply_fill(BookModel& book, int handle, uint32_t qty) {
  Order& order = book.orders[handle];
  order.qty -= qty;
  if (order.qty == 0) book.remove(handle);
  else order.disp = std::min(order.disp, order.qty);
}

struct Export {
  int handle;
  bool first;
  bool expire;
};

// Residual export order: buy side first, market, through, regular levels from the best price, IO
// levels from the best price, outside. A CO or IO order is expired in one message.
std::vector<Export> reference_export(BookModel& book, int instrument) {
  std::vector<int> ranked;
  for (int side = 0; side < 2; ++side) {
    for (int h : book.queue(instrument, side, kMarket)) ranked.push_back(h);
    for (int h : book.queue(instrument, side, kThrough)) ranked.push_back(h);
    ranked_levels(book, instrument, side, 0, side == 0 ? 0 : kBandTicks - 1, &ranked);
    ranked_levels(book, instrument, side, 1, side == 0 ? 0 : kBandTicks - 1, &ranked);
    for (int h : book.queue(instrument, side, kOutside)) ranked.push_back(h);
  }
  std::vector<Export> exports;
  for (int h : ranked) {
    if (book.orders[h].cls != kRegular) {
      exports.push_back({h, false, true});
      continue;
    }
    if (is_iceberg(book.orders[h])) exports.push_back({h, true, false});
    exports.push_back({h, false, false});
  }
  return exports;
}

// Close purge order: market, through and outside queues, then regular levels and IO levels, each
// in ascending band index
std::vector<int> reference_purge(BookModel& book, int instrument) {
  std::vector<int> order;
  for (int side = 0; side < 2; ++side) {
    for (Queue q : {kMarket, kThrough, kOutside})
      for (int h : book.queue(instrument, side, q)) order.push_back(h);
    for (int io = 0; io < 2; ++io)
      for (int t = 0; t < kBandTicks; ++t)
        if (book.level_exists(instrument, side, t, io))
          for (int h : book.level(instrument, side, t, io)) order.push_back(h);
  }
  return order;
}

struct DecisionIn {
  int instrument = 0;
  int outcome = kOutTrade;
  int tick = kRefIndex;
  uint64_t volume = 0;
  bool use_ref = true;
  uint64_t ref_price = 0;
  int head = 0;
  uint64_t aux = 0;
  bool beyond = false;
  uint64_t extra = 0;
  int io_side = 0;
  int serial = -1;
};

struct Expected {
  bool purge = false;
  DecisionIn decision;
  uint64_t price = 0;
  std::deque<Fill> side_fills[2];
  std::deque<int> purges;
  std::deque<Export> exports;
  uint64_t side_total[2] = {0, 0};
  bool head_seen = false;
  bool io_seen[2] = {false, false};
  bool fence_seen = false;
  bool done_seen = false;
  int fences = 0;
  int fences_expected = 0;
};

struct Response {
  uint64_t due;
  std::vector<uint64_t> fields;
};

// Port with in-order responses and a random or fixed latency
class PortModel {
 public:
  int min_latency = 1;
  int max_latency = 3;
  int ready_percent = 100;
  std::deque<Response> pending;
  uint64_t last_due = 0;
  bool ready = true;

  void schedule(uint64_t now, std::mt19937_64& rng, std::vector<uint64_t> fields) {
    uint64_t latency = min_latency + (max_latency > min_latency ? rng() % (max_latency - min_latency + 1) : 0);
    uint64_t due = std::max(now + latency, last_due + 1);
    last_due = due;
    pending.push_back({due, std::move(fields)});
  }

  bool due(uint64_t now) const { return !pending.empty() && pending.front().due == now; }

  void clear() {
    pending.clear();
    last_due = 0;
  }
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_.reset(new VerilatedContext);
    top_.reset(new Vbw_alc(context_.get()));
    clock_.reset(new bw_tb::Clock<Vbw_alc>(top_.get(), context_.get()));
    book_.reset(rng_);
    top_->clk = 0;
    apply_reset(4);
  }

  ~Bench() { top_->final(); }

  VerilatedContext* context() { return context_.get(); }

  uint64_t random(uint64_t limit) { return limit ? rng_() % limit : 0; }

  void set_ports(int min_latency, int max_latency, int ready_percent) {
    for (PortModel* port : all_ports()) {
      port->min_latency = min_latency;
      port->max_latency = max_latency;
      port->ready_percent = ready_percent;
    }
  }

  // Fixed latencies per port, as the storage units answer when idle
  void set_unit_latencies(int ost, int lvl, int bmp, int agg) {
    const int latency[4] = {ost, lvl, bmp, agg};
    PortModel* ports[4][2] = {{&ost_[0], &ost_[1]}, {&lvl_[0], &lvl_[1]}, {&bmp_[0], &bmp_[1]}, {&agg_[0], &agg_[1]}};
    for (int kind = 0; kind < 4; ++kind) {
      for (PortModel* port : ports[kind]) {
        port->min_latency = latency[kind];
        port->max_latency = latency[kind];
        port->ready_percent = 100;
      }
    }
  }

  void apply_reset(int cycles) {
    top_->rst_n = 0;
    idle_inputs();
    for (PortModel* port : all_ports()) port->clear();
    engine_.clear();
    for (int i = 0; i < cycles; ++i) step();
    top_->rst_n = 1;
    expected_.clear();
    pending_dec_.clear();
    pending_close_.clear();
    hooks_.clear();
    pair_pending_ = false;
    pending_uncross_ = 0;
    uncross_notice_cycle_ = 0;
    failures_ = 0;
  }

  // Random book for one instrument; about one order in four shows only part of its quantity. With
  // auction-only orders, one order in five is CO and one level in three is an IO level.
  void build_book(int instrument, int levels_per_side, int orders_per_level, int market, int through, int outside,
                  uint32_t qty_max, bool auction_only = false) {
    auto add = [&](int side, Queue queue, int tick, bool io = false) {
      uint32_t qty = 1 + random(qty_max);
      uint32_t disp = random(4) == 0 ? static_cast<uint32_t>(random(static_cast<uint64_t>(qty) + 1)) : 0;
      int cls = io ? kImbalanceOnly : (auction_only && random(5) == 0 ? kClosingOnly : kRegular);
      book_.add(instrument, side, queue, tick, qty, disp, cls);
    };
    for (int side = 0; side < 2; ++side) {
      for (int i = 0; i < market; ++i) add(side, kMarket, 0);
      for (int i = 0; i < through; ++i) add(side, kThrough, 0);
      for (int i = 0; i < outside; ++i) add(side, kOutside, 0);
      for (int i = 0; i < levels_per_side; ++i) {
        int tick = side == 0 ? 900 + random(250) : 850 + random(250);
        int count = 1 + random(orders_per_level);
        bool io = auction_only && random(3) == 0;
        for (int k = 0; k < count; ++k) add(side, kLevel, tick, io);
      }
    }
  }

  void clear_book(int instrument) {
    for (int h = 0; h < kHandles; ++h)
      if (book_.orders[h].live && book_.orders[h].instrument == instrument) book_.remove(h);
  }

  // Trade decision at a candidate with the executable volume
  DecisionIn trade_decision(int instrument, int tick) {
    DecisionIn decision;
    decision.instrument = instrument;
    decision.outcome = kOutTrade;
    decision.tick = tick;
    uint64_t demand = book_.demand(instrument, tick);
    uint64_t supply = book_.supply(instrument, tick);
    decision.volume = std::min(demand, supply);
    decision.use_ref = (tick == kRefIndex);
    decision.ref_price = 0x100000000ull + random(1ull << 40);
    decision.aux = rng_() & ((1ull << 50) - 1);
    if (!decision.use_ref) {
      if (book_.level_exists(instrument, 0, tick)) decision.head = book_.level(instrument, 0, tick).front();
      else if (book_.level_exists(instrument, 1, tick)) decision.head = book_.level(instrument, 1, tick).front();
    }

    // A volume that leaves a through order short is an equilibrium beyond that side's edge
    for (int side = 0; side < 2; ++side) {
      uint64_t fixed = book_.queue_total(instrument, side, kMarket) + book_.queue_total(instrument, side, kThrough);
      if (!book_.queue(instrument, side, kThrough).empty() && decision.volume < fixed) {
        decision.outcome = kOutNoTrade;
        decision.beyond = true;
        decision.use_ref = false;
        decision.tick = side == 0 ? kBandTicks - 1 : 0;
        decision.volume = side == 0 ? book_.supply(instrument, kBandTicks - 1) : book_.demand(instrument, 0);
        ++beyond_decisions_;
        break;
      }
    }

    // IO orders opposite the surplus add the extra volume to a trade
    if (decision.outcome == kOutTrade && decision.volume != 0 && demand != supply) {
      decision.io_side = demand > supply ? 1 : 0;
      uint64_t surplus = demand > supply ? demand - supply : supply - demand;
      uint64_t io = demand > supply ? book_.io_supply(instrument, tick) : book_.io_demand(instrument, tick);
      decision.extra = std::min(surplus, io);
      decision.volume += decision.extra;
      if (decision.extra != 0) ++io_decisions_;
    }
    return decision;
  }

  int io_decisions_ = 0;

  int beyond_decisions_ = 0;

  // Best crossing candidate by volume, enough for a realistic decision
  int crossing_tick(int instrument) {
    int best = kRefIndex;
    uint64_t best_volume = 0;
    for (int t = 0; t < kBandTicks; ++t) {
      if (!book_.level_exists(instrument, 0, t) && !book_.level_exists(instrument, 1, t) && t != kRefIndex) continue;
      uint64_t volume = std::min(book_.demand(instrument, t), book_.supply(instrument, t));
      if (volume > best_volume) {
        best_volume = volume;
        best = t;
      }
    }
    return best;
  }

  int queue_decision(DecisionIn decision) {
    decision.serial = next_serial_++;
    Expected expected;
    expected.decision = decision;
    expected.price = decision.beyond ? 0 : (decision.use_ref ? decision.ref_price : book_.orders[decision.head].price);
    BookModel residual = book_;
    if (decision.outcome == kOutTrade) {
      for (int side = 0; side < 2; ++side) {
        auto fills = reference_allocation(book_, decision.instrument, side, decision.tick, decision.volume,
                                          side == decision.io_side ? decision.extra : 0);
        expected.side_fills[side].assign(fills.begin(), fills.end());
        for (const Fill& fill : fills) apply_fill(residual, fill.handle, fill.qty);
      }
    }
    if (decision.outcome != kOutExtend) {
      auto exports = reference_export(residual, decision.instrument);
      expected.exports.assign(exports.begin(), exports.end());
    }
    expected.fences_expected = decision.outcome == kOutTrade ? 2 : (decision.outcome == kOutExtend ? 0 : 1);
    expected_.push_back(expected);
    pending_dec_.push_back(decision);
    return decision.serial;
  }

  int queue_purge(int instrument) {
    Expected expected;
    expected.purge = true;
    expected.fences_expected = 1;
    expected.decision.instrument = instrument;
    expected.decision.serial = next_serial_++;
    auto order = reference_purge(book_, instrument);
    expected.purges.assign(order.begin(), order.end());
    expected_.push_back(expected);
    pending_close_.push_back(instrument);
    return expected.decision.serial;
  }

  // Work injected during a run once its condition holds, and the cycles at which each job's
  // decision was offered, taken, published, fenced and done
  void at(std::function<bool()> when, std::function<void()> what) { hooks_.push_back({when, what, false}); }

  struct Times {
    uint64_t offered = 0;
    uint64_t taken = 0;
    uint64_t head = 0;
    uint64_t first_fence = 0;
    uint64_t last_fence = 0;
    uint64_t done = 0;
  };
  std::map<int, Times> times_;
  uint64_t cycle() const { return cycle_; }
  int purges_seen() const { return purges_seen_; }

  // An UNCROSS notice on the commit bus, and the most export or purge ops seen between
  // one and the next auction or extension op
  void notice_uncross() { ++pending_uncross_; }
  int max_light_after_notice() const { return max_light_after_notice_; }
  void clear_light_after_notice() {
    max_light_after_notice_ = 0;
    due_expected_ = due_missing_ = due_stray_ = 0;
  }
  uint64_t due_expected() const { return due_expected_; }
  uint64_t due_missing() const { return due_missing_; }
  uint64_t due_stray() const { return due_stray_; }
  bool head_seen(int serial) const { return times_.count(serial) && times_.at(serial).head != 0; }

  // Run until every queued job is done
  bool run(const std::string& name, int op_ready_percent, int reset_after_fills = -1, int reset_after_exports = -1) {
    name_ = name;
    failures_ = 0;
    fills_seen_ = 0;
    exports_seen_ = 0;
    purges_seen_ = 0;
    pair_pending_ = false;
    side_fills_[0] = side_fills_[1] = 0;
    io_fills_[0] = io_fills_[1] = 0;
    io_searches_[0] = io_searches_[1] = 0;
    first_io_fill_[0] = first_io_fill_[1] = 0;
    last_io_fill_[0] = last_io_fill_[1] = 0;
    first_regular_fill_[0] = first_regular_fill_[1] = 0;
    last_regular_fill_[0] = last_regular_fill_[1] = 0;
    expiries_seen_ = 0;
    first_fill_ = 0;
    last_fill_ = 0;
    bw_tb::Watchdog watchdog(kWatchdog);
    watchdog.Start(cycle_);
    while (!expected_.empty() || !pending_dec_.empty() || !pending_close_.empty() || !engine_.empty()) {
      if (watchdog.Expired(cycle_)) {
        fail("watchdog: job did not finish");
        return false;
      }
      if (reset_after_fills >= 0 && fills_seen_ >= reset_after_fills) {
        printf("  reset after %d fills\n", fills_seen_);
        apply_reset(2);
        return true;
      }
      if (reset_after_exports >= 0 && exports_seen_ >= reset_after_exports) {
        printf("  reset after %d export ops\n", exports_seen_);
        apply_reset(2);
        return true;
      }
      for (Hook& hook : hooks_) {
        if (!hook.done && hook.when()) {
          hook.done = true;
          hook.what();
        }
      }
      idle_inputs();
      drive_ports();
      drive_engine();
      if (!pending_dec_.empty()) {
        const DecisionIn& d = pending_dec_.front();
        if (times_[d.serial].offered == 0) times_[d.serial].offered = cycle_;
        top_->dec_valid = 1;
        top_->dec_instrument = d.instrument;
        top_->dec_outcome = d.outcome;
        top_->dec_tick = d.tick;
        top_->dec_volume = d.volume;
        top_->dec_use_ref = d.use_ref;
        top_->dec_ref_price = d.ref_price;
        top_->dec_head = d.head;
        top_->dec_aux = d.aux;
        top_->dec_beyond = d.beyond;
        top_->dec_extra = d.extra;
        top_->dec_io_side = d.io_side;
      }
      if (pending_uncross_ > 0 && !top_->commit_valid) {
        clear_wide(top_->commit_data, 5);
        set_bits(top_->commit_data, 0, 4, kCodeUncross);
        set_bits(top_->commit_data, kCommitInstr, 7, random(kInstruments));
        top_->commit_valid = 1;
        --pending_uncross_;
        uncross_notice_cycle_ = cycle_;
        light_after_notice_ = 0;
      } else if (!pending_close_.empty() && !top_->commit_valid) {
        clear_wide(top_->commit_data, 5);
        set_bits(top_->commit_data, 0, 4, kCodeState);
        set_bits(top_->commit_data, kCommitInstr, 7, pending_close_.front());
        set_bits(top_->commit_data, kCommitPhase, 3, kPhaseClosing);
        top_->commit_valid = 1;
        pending_close_.pop_front();
      } else if (!top_->commit_valid && random(16) == 0) {
        // Notices of other ops and phases must be ignored
        clear_wide(top_->commit_data, 5);
        set_bits(top_->commit_data, 0, 4, random(2) ? kCodeState : 3);
        set_bits(top_->commit_data, kCommitInstr, 7, random(kInstruments));
        set_bits(top_->commit_data, kCommitPhase, 3, 1 + random(4));
        top_->commit_valid = 1;
      }
      top_->m_op_ready = static_cast<int>(random(100)) < op_ready_percent;
      top_->eval();
      sample_ports();
      if (top_->dec_valid && top_->dec_ready) {
        times_[pending_dec_.front().serial].taken = cycle_;
        pending_dec_.pop_front();
      }
      if (top_->m_op_valid) ++offered_cycles_;

      // The engine is told an uncross is due from the cycle after its notice until it
      // takes the auction or extension op
      if (uncross_notice_cycle_ != 0 && cycle_ > uncross_notice_cycle_) {
        ++due_expected_;
        if (!top_->uncross_due) ++due_missing_;
      }
      if (uncross_notice_cycle_ == 0 && pending_uncross_ == 0 && top_->uncross_due && !top_->m_op_valid &&
          top_->dec_ready)
        ++due_stray_;
      if (top_->m_op_valid && top_->m_op_ready) take_op();
      step();
    }
    for (int i = 0; i < 8; ++i) {
      idle_inputs();
      drive_ports();
      top_->eval();
      step();
    }
    if (top_->busy) fail("busy after the last job");
    for (const Hook& hook : hooks_)
      if (!hook.done) fail("injected work never started");
    hooks_.clear();
    return failures_ == 0;
  }

  double fill_rate() const {
    if (fills_seen_ < 2) return 0.0;
    return static_cast<double>(fills_seen_) / static_cast<double>(last_fill_ - first_fill_ + 1);
  }

  int fills_seen() const { return fills_seen_; }

  // Share of the cycles between the first and the last fill in which an op was offered
  double offered_share() const {
    if (fills_seen_ < 2) return 0.0;
    return static_cast<double>(offered_at_last_fill_ - offered_at_first_fill_) /
           static_cast<double>(last_fill_ - first_fill_);
  }

  // Export messages per cycle between the first and the last
  double export_rate() const {
    if (exports_seen_ < 2) return 0.0;
    return static_cast<double>(exports_seen_ - 1) / static_cast<double>(last_export_ - first_export_);
  }

  int exports_seen() const { return exports_seen_; }
  uint64_t export_span() const { return last_export_ - first_export_; }

  BookModel book_;

 private:
  struct EngineOp {
    uint64_t due;
    int code;
    int instrument;
    int side;
    int handle;
    uint32_t fill_qty;
    int flags;
  };

  std::vector<PortModel*> all_ports() {
    std::vector<PortModel*> ports;
    for (int side = 0; side < 2; ++side) {
      ports.push_back(&ost_[side]);
      ports.push_back(&lvl_[side]);
      ports.push_back(&bmp_[side]);
      ports.push_back(&agg_[side]);
    }
    return ports;
  }

  void fail(const std::string& what) {
    printf("  FAIL %s: %s (cycle %llu)\n", name_.c_str(), what.c_str(), static_cast<unsigned long long>(cycle_));
    ++failures_;
  }

  void idle_inputs() {
    top_->dec_valid = 0;
    top_->dec_instrument = random(kInstruments);
    top_->dec_outcome = random(4);
    top_->dec_beyond = random(2);
    top_->dec_extra = rng_() & ((1ull << 48) - 1);
    top_->dec_io_side = random(2);
    top_->commit_valid = 0;
    clear_wide(top_->commit_data, 5);
    top_->m_op_ready = 0;
    top_->lvl_walk_buy_rsp_valid = 0;
    top_->lvl_walk_sell_rsp_valid = 0;
    top_->bmp_walk_buy_rsp_valid = 0;
    top_->bmp_walk_sell_rsp_valid = 0;
    top_->agg_walk_buy_rsp_valid = 0;
    top_->agg_walk_sell_rsp_valid = 0;
    top_->ost_walk_buy_rsp_valid = 0;
    top_->ost_walk_sell_rsp_valid = 0;
    top_->ost_walk_buy_rsp_next = random(kHandles);
    top_->ost_walk_sell_rsp_next = random(kHandles);
    top_->ost_walk_buy_rsp_qty = rng_();
    top_->ost_walk_sell_rsp_qty = rng_();
    top_->ost_walk_buy_rsp_disp = rng_();
    top_->ost_walk_sell_rsp_disp = rng_();
    top_->ost_walk_buy_rsp_class = random(4);
    top_->ost_walk_sell_rsp_class = random(4);
    top_->lvl_walk_buy_rsp_sibling = random(2);
    top_->lvl_walk_sell_rsp_sibling = random(2);
  }

  // Present responses due now and random readies
  void drive_ports() {
    for (int side = 0; side < 2; ++side) {
      for (PortModel* port : {&ost_[side], &lvl_[side], &bmp_[side], &agg_[side]})
        port->ready = static_cast<int>(random(100)) < port->ready_percent;
    }
    top_->ost_walk_buy_req_ready = ost_[0].ready;
    top_->ost_walk_sell_req_ready = ost_[1].ready;
    top_->lvl_walk_buy_req_ready = lvl_[0].ready;
    top_->lvl_walk_sell_req_ready = lvl_[1].ready;
    top_->bmp_walk_buy_req_ready = bmp_[0].ready;
    top_->bmp_walk_sell_req_ready = bmp_[1].ready;
    top_->agg_walk_buy_req_ready = agg_[0].ready;
    top_->agg_walk_sell_req_ready = agg_[1].ready;

    for (int side = 0; side < 2; ++side) {
      if (ost_[side].due(cycle_)) {
        auto& f = ost_[side].pending.front().fields;
        if (side == 0) {
          top_->ost_walk_buy_rsp_valid = 1;
          top_->ost_walk_buy_rsp_next_valid = f[0];
          top_->ost_walk_buy_rsp_next = f[1];
          top_->ost_walk_buy_rsp_qty = f[2];
          top_->ost_walk_buy_rsp_price = f[3];
          top_->ost_walk_buy_rsp_disp = f[4];
          top_->ost_walk_buy_rsp_class = f[5];
        } else {
          top_->ost_walk_sell_rsp_valid = 1;
          top_->ost_walk_sell_rsp_next_valid = f[0];
          top_->ost_walk_sell_rsp_next = f[1];
          top_->ost_walk_sell_rsp_qty = f[2];
          top_->ost_walk_sell_rsp_price = f[3];
          top_->ost_walk_sell_rsp_disp = f[4];
          top_->ost_walk_sell_rsp_class = f[5];
        }
        ost_[side].pending.pop_front();
      }
      if (lvl_[side].due(cycle_)) {
        auto& f = lvl_[side].pending.front().fields;
        auto& entry = side ? top_->lvl_walk_sell_rsp_entry : top_->lvl_walk_buy_rsp_entry;
        clear_wide(entry, 4);
        set_bits(entry, kLvlIo, 1, f[7]);
        set_bits(entry, kLvlValid, 1, f[0]);
        set_bits(entry, kLvlInstr, 7, f[1]);
        set_bits(entry, kLvlSide, 1, side);
        set_bits(entry, kLvlTick, 11, f[2]);
        set_bits(entry, kLvlQty, 48, f[3]);
        set_bits(entry, kLvlCount, 16, f[4]);
        set_bits(entry, kLvlHead, 15, f[5]);
        set_bits(entry, kLvlTail, 15, f[6]);
        if (side) {
          top_->lvl_walk_sell_rsp_valid = 1;
          top_->lvl_walk_sell_rsp_found = f[0];
          top_->lvl_walk_sell_rsp_location = random(1 << 16);
          top_->lvl_walk_sell_rsp_sibling = f[8];
        } else {
          top_->lvl_walk_buy_rsp_valid = 1;
          top_->lvl_walk_buy_rsp_found = f[0];
          top_->lvl_walk_buy_rsp_location = random(1 << 16);
          top_->lvl_walk_buy_rsp_sibling = f[8];
        }
        lvl_[side].pending.pop_front();
      }
      if (bmp_[side].due(cycle_)) {
        auto& f = bmp_[side].pending.front().fields;
        if (side) {
          top_->bmp_walk_sell_rsp_valid = 1;
          top_->bmp_walk_sell_rsp_found = f[0];
          top_->bmp_walk_sell_rsp_tick = f[1];
        } else {
          top_->bmp_walk_buy_rsp_valid = 1;
          top_->bmp_walk_buy_rsp_found = f[0];
          top_->bmp_walk_buy_rsp_tick = f[1];
        }
        bmp_[side].pending.pop_front();
      }
      if (agg_[side].due(cycle_)) {
        auto& f = agg_[side].pending.front().fields;
        auto& entry = side ? top_->agg_walk_sell_rsp_entry : top_->agg_walk_buy_rsp_entry;
        clear_wide(entry, 12);
        for (int q = 0; q < 3; ++q) {
          int lsb = q * kAggQueueWidth;
          set_bits(entry, lsb, 15, f[q * 4 + 0]);
          set_bits(entry, lsb + 15, 15, f[q * 4 + 1]);
          set_bits(entry, lsb + kAggCount, 16, f[q * 4 + 2]);
          set_bits(entry, lsb + kAggTotal, 48, f[q * 4 + 3]);
        }
        set_bits(entry, kAggInband, 48, f[12]);
        set_bits(entry, kAggIo, 48, f[13]);
        if (side) top_->agg_walk_sell_rsp_valid = 1;
        else top_->agg_walk_buy_rsp_valid = 1;
        agg_[side].pending.pop_front();
      }
    }
  }

  // A job may start reading while the done op of the one before still waits
  bool job_instrument(int instrument) const {
    for (const Expected& e : expected_)
      if (e.decision.instrument == instrument) return true;
    return false;
  }

  // Accept requests and answer from the book as it stands now
  void sample_ports() {
    // DR-01: between a trade's fence and its commit the walkers are done, and the export must wait
    if (!expected_.empty() && !expected_.front().purge && expected_.front().fences == 1 &&
        expected_.front().fences_expected == 2 && fence_commit_cycle_ == 0) {
      bool any = top_->ost_walk_buy_req_valid || top_->ost_walk_sell_req_valid || top_->lvl_walk_buy_req_valid ||
                 top_->lvl_walk_sell_req_valid || top_->bmp_walk_buy_req_valid || top_->bmp_walk_sell_req_valid ||
                 top_->agg_walk_buy_req_valid || top_->agg_walk_sell_req_valid;
      if (any) fail("DR-01: walker read before the allocation's fence committed");
    }
    for (int side = 0; side < 2; ++side) {
      bool ost_valid = side ? top_->ost_walk_sell_req_valid : top_->ost_walk_buy_req_valid;
      int handle = side ? top_->ost_walk_sell_req_handle : top_->ost_walk_buy_req_handle;
      if (ost_valid && ost_[side].ready) {
        Order& order = book_.orders[handle];
        if (!order.live) {
          fail("DR-01: read of order " + std::to_string(handle) + ", which is no longer in the book");
          ost_[side].schedule(cycle_, rng_,
                              {random(2), random(kHandles), rng_() & 0xffffffff, rng_(), rng_() & 0xffffffff, random(3)});
        } else {
          bool next_valid = false;
          int next = book_.next_of(handle, &next_valid);
          ost_[side].schedule(cycle_, rng_, {next_valid, next_valid ? static_cast<uint64_t>(next) : random(kHandles),
                                             order.qty, order.price, order.disp, static_cast<uint64_t>(order.cls)});
        }
      }
      bool lvl_valid = side ? top_->lvl_walk_sell_req_valid : top_->lvl_walk_buy_req_valid;
      if (lvl_valid && lvl_[side].ready) {
        int instrument = side ? top_->lvl_walk_sell_req_instrument : top_->lvl_walk_buy_req_instrument;
        int req_side = side ? top_->lvl_walk_sell_req_side : top_->lvl_walk_buy_req_side;
        int tick = side ? top_->lvl_walk_sell_req_tick : top_->lvl_walk_buy_req_tick;
        int io = side ? top_->lvl_walk_sell_req_io : top_->lvl_walk_buy_req_io;
        if (!job_instrument(instrument) || req_side != side) fail("level read of the wrong instrument or side");
        if (!book_.level_exists(instrument, req_side, tick, io)) {
          fail("DR-01: read of level " + std::to_string(tick) + (io ? " (IO)" : "") +
               ", which is not in the book");
          lvl_[side].schedule(cycle_, rng_, {0, 0, 0, 0, 0, 0, 0, static_cast<uint64_t>(io), 0});
        } else {
          auto& list = book_.level(instrument, req_side, tick, io);
          bool sibling = book_.level_exists(instrument, req_side, tick, !io);
          lvl_[side].schedule(cycle_, rng_,
                              {1, static_cast<uint64_t>(instrument), static_cast<uint64_t>(tick),
                               book_.level_qty(instrument, req_side, tick, io), list.size(),
                               static_cast<uint64_t>(list.front()), static_cast<uint64_t>(list.back()),
                               static_cast<uint64_t>(io), sibling});
        }
      }
      bool bmp_valid = side ? top_->bmp_walk_sell_req_valid : top_->bmp_walk_buy_req_valid;
      if (bmp_valid && bmp_[side].ready) {
        int instrument = side ? top_->bmp_walk_sell_req_instrument : top_->bmp_walk_buy_req_instrument;
        int req_side = side ? top_->bmp_walk_sell_req_side : top_->bmp_walk_buy_req_side;
        int tick = side ? top_->bmp_walk_sell_req_tick : top_->bmp_walk_buy_req_tick;
        bool down = side ? top_->bmp_walk_sell_req_down : top_->bmp_walk_buy_req_down;
        int io = side ? top_->bmp_walk_sell_req_io : top_->bmp_walk_buy_req_io;
        if (!job_instrument(instrument) || req_side != side) fail("bitmap search of the wrong instrument or side");
        // Count IO plane searches of an allocation, before its first fence
        if (io && !expected_.empty() && !expected_.front().purge && expected_.front().fences == 0)
          ++io_searches_[side];
        int found = 0;
        bool any = book_.search(instrument, req_side, tick, down, io, &found);
        bmp_[side].schedule(cycle_, rng_, {any, any ? static_cast<uint64_t>(found) : random(kBandTicks)});
      }
      bool agg_valid = side ? top_->agg_walk_sell_req_valid : top_->agg_walk_buy_req_valid;
      if (agg_valid && agg_[side].ready) {
        int instrument = side ? top_->agg_walk_sell_req_instrument : top_->agg_walk_buy_req_instrument;
        int req_side = side ? top_->agg_walk_sell_req_side : top_->agg_walk_buy_req_side;
        if (!job_instrument(instrument) || req_side != side) fail("totals read of the wrong instrument or side");
        std::vector<uint64_t> fields;
        uint64_t inband = 0;
        for (Queue q : {kMarket, kThrough, kOutside}) {
          const auto& list = book_.queue(instrument, req_side, q);
          // An empty queue carries stale head and tail values
          fields.push_back(list.empty() ? random(kHandles) : list.front());
          fields.push_back(list.empty() ? random(kHandles) : list.back());
          fields.push_back(list.size());
          fields.push_back(book_.queue_total(instrument, req_side, q));
        }
        for (auto& level : book_.levels)
          if (std::get<0>(level.first) == instrument && std::get<1>(level.first) == req_side &&
              std::get<3>(level.first) == 0)
            inband += book_.level_qty(instrument, req_side, std::get<2>(level.first));
        fields.push_back(inband);
        fields.push_back(req_side == 0 ? book_.io_demand(instrument, 0) : book_.io_supply(instrument, kBandTicks - 1));
        agg_[side].schedule(cycle_, rng_, fields);
      }
    }
  }

  // The sibling flag of a walker op must say whether a level of the other class sits at the order's
  // instrument, side and band index as the op commits
  void check_sibling(const EngineOp& op) {
    if (op.handle < 0 || op.handle >= kHandles || !book_.orders[op.handle].live) return;
    const Order& order = book_.orders[op.handle];
    bool want = order.queue == kLevel &&
                book_.level_exists(order.instrument, order.side, order.tick, order.cls != kImbalanceOnly);
    bool seen = (op.flags & kWalkSibling) != 0;
    if (seen != want)
      fail(std::string("sibling flag ") + (seen ? "set" : "clear") + " on op " + std::to_string(op.code) +
           " of order " + std::to_string(op.handle) + " at band index " + std::to_string(order.tick));
  }

  // Commit ops in order after a delay, with a notice for those that have one
  void drive_engine() {
    if (engine_.empty() || engine_.front().due > cycle_) return;
    EngineOp op = engine_.front();
    engine_.pop_front();
    if (op.code == kCodeFill || op.code == kCodePurge || op.code == kCodeExport) check_sibling(op);
    if (op.code == kCodeFill) {
      Order& order = book_.orders[op.handle];
      if (!order.live || op.fill_qty > order.qty) {
        fail("fill of " + std::to_string(op.fill_qty) + " on order " + std::to_string(op.handle) +
             " beyond its quantity");
      } else {
        apply_fill(book_, op.handle, op.fill_qty);
      }
    } else if (op.code == kCodePurge) {
      if (book_.orders[op.handle].live) book_.remove(op.handle);
      else fail("purge of an order not in the book");
    } else if (op.code == kCodeExport) {
      if (!book_.orders[op.handle].live) fail("export of an order not in the book");
      else if (!(op.flags & kExportFirst)) book_.remove(op.handle);
      else if (op.flags & kExportExpire) fail("expiry sent as the first of two messages");
    } else {
      clear_wide(top_->commit_data, 5);
      set_bits(top_->commit_data, 0, 4, op.code);
      set_bits(top_->commit_data, kCommitInstr, 7, op.instrument);
      top_->commit_valid = 1;
      if (op.code == kCodeFence) fence_commit_cycle_ = cycle_;
    }
  }

  // Check each op against the expected sequence of the running job
  void take_op() {
    auto& data = top_->m_op_data;
    int code = get_bits(data, kOpCode, 4);
    if (uncross_notice_cycle_ != 0) {
      if (code == kCodeAuction || code == kCodeExtension) {
        max_light_after_notice_ = std::max(max_light_after_notice_, light_after_notice_);
        uncross_notice_cycle_ = 0;
      } else if (code == kCodeExport || code == kCodePurge) {
        ++light_after_notice_;
      }
    }
    int instrument = get_bits(data, kOpInstr, 7);
    int side = get_bits(data, kOpSide, 1);
    int handle = get_bits(data, kOpHandle, 15);
    uint32_t fill_qty = get_bits(data, kOpFillQty, 32);
    int op_flags = get_bits(data, kOpFlags, 8);
    uint64_t delay = 1 + random(engine_delay_);
    uint64_t due = std::max(cycle_ + delay, engine_.empty() ? 0 : engine_.back().due + 1);
    engine_.push_back({due, code, instrument, side, handle, fill_qty, op_flags});

    // Nothing goes between an iceberg's two export messages
    if (pair_pending_ && !(code == kCodeExport && handle == pair_handle_))
      fail("op " + std::to_string(code) + " between an iceberg's two export messages");
    pair_pending_ = code == kCodeExport && (op_flags & kExportFirst);
    pair_handle_ = handle;

    // An auction or extension op belongs to the oldest decision not yet published, every other op
    // to the running job
    bool head_op = code == kCodeAuction || code == kCodeExtension;
    Expected* match = nullptr;
    for (Expected& candidate : expected_) {
      if (!head_op || (!candidate.purge && !candidate.head_seen)) {
        match = &candidate;
        break;
      }
    }
    if (match == nullptr) {
      fail("op " + std::to_string(code) + (head_op ? " with no decision waiting" : " with no job running"));
      return;
    }
    Expected& e = *match;
    const DecisionIn& d = e.decision;
    Times& t = times_[d.serial];
    if (instrument != d.instrument) fail("op for the wrong instrument");
    auto expect = [&](bool condition, const std::string& what) {
      if (!condition) fail(what);
    };

    if (code == kCodeAuction || code == kCodeExtension) {
      e.head_seen = true;
      t.head = cycle_;
      uint64_t price = get_bits(data, kOpPrice, 64);
      if (code == kCodeExtension) {
        expect(d.outcome == kOutExtend, "extension op for another outcome");
        expect(get_bits(data, kOpAux, 64) == d.aux, "extension aux");
        expect(price == e.price, "extension candidate price");
      } else {
        expect(d.outcome != kOutExtend, "auction op for an extension");
        int flags = get_bits(data, kOpFlags, 8);
        int want = (d.outcome == kOutNoCross ? kFlagNoCross : 0) | (d.use_ref ? kFlagRefPrice : 0) |
                   (d.outcome == kOutNoTrade ? kFlagNoTrade : 0) | (d.beyond ? kFlagBeyond : 0);
        expect(flags == want, "auction flags " + std::to_string(flags) + " expected " + std::to_string(want));
        expect(static_cast<int>(get_bits(data, kOpTick, 11)) == d.tick, "auction tick");
        expect(get_bits(data, kOpVolume, 48) == d.volume, "auction volume");
        expect(price == e.price, "auction price");
      }
    } else if (code == kCodeFill) {
      expect(!e.purge && e.head_seen && !e.fence_seen, "fill out of place");
      if (fills_seen_ == 0) {
        first_fill_ = cycle_;
        offered_at_first_fill_ = offered_cycles_;
      }
      offered_at_last_fill_ = offered_cycles_;
      if (side_fills_[side] == 0) side_first_[side] = cycle_;
      side_last_[side] = cycle_;
      ++side_fills_[side];
      expect((op_flags & (kExportFirst | kExportExpire)) == 0, "fill op with an export flag");
      bool io_order = book_.orders[handle].cls == kImbalanceOnly;
      if (io_order) {
        if (io_fills_[side] == 0) first_io_fill_[side] = cycle_;
        last_io_fill_[side] = cycle_;
        ++io_fills_[side];
        e.io_seen[side] = true;
      } else {
        if (e.io_seen[side]) fail("regular fill after an IO fill on one side");
        if (last_regular_fill_[side] == 0) first_regular_fill_[side] = cycle_;
        last_regular_fill_[side] = cycle_;
      }
      last_fill_ = cycle_;
      ++fills_seen_;
      if (e.side_fills[side].empty()) {
        fail(std::string(side ? "sell" : "buy") + " fill beyond the reference allocation");
      } else {
        e.side_total[side] += fill_qty;
        Fill want = e.side_fills[side].front();
        e.side_fills[side].pop_front();
        expect(handle == want.handle && fill_qty == want.qty,
               std::string(side ? "sell" : "buy") + " fill of order " + std::to_string(handle) + " qty " +
                   std::to_string(fill_qty) + ", reference order " + std::to_string(want.handle) + " qty " +
                   std::to_string(want.qty));
      }
      expect(get_bits(data, kOpPrice, 64) == e.price, "fill price");
    } else if (code == kCodePurge) {
      expect(e.purge && !e.fence_seen, "purge op out of place");
      expect((op_flags & (kExportFirst | kExportExpire)) == 0, "purge op with an export flag");
      ++purges_seen_;
      if (e.purges.empty()) {
        fail("purge beyond the book");
      } else {
        expect(handle == e.purges.front(), "purge of order " + std::to_string(handle) + ", reference order " +
                                               std::to_string(e.purges.front()));
        e.purges.pop_front();
      }
    } else if (code == kCodeExport) {
      expect(!e.purge && e.head_seen && d.outcome != kOutExtend, "export op out of place");
      expect(d.outcome != kOutTrade || (e.fences == 1 && fence_commit_cycle_ != 0),
             "export before the allocation's fence committed");
      expect(get_bits(data, kOpPrice, 64) == 0 && fill_qty == 0, "export op with a price or quantity");
      if (exports_seen_ == 0) first_export_ = cycle_;
      last_export_ = cycle_;
      ++exports_seen_;
      if (e.exports.empty()) {
        fail("export beyond the residual book");
      } else {
        Export want = e.exports.front();
        e.exports.pop_front();
        bool first = (op_flags & kExportFirst) != 0;
        bool expire = (op_flags & kExportExpire) != 0;
        if (expire) ++expiries_seen_;
        expect(handle == want.handle && first == want.first && expire == want.expire,
               "export of order " + std::to_string(handle) + (first ? " (first of two)" : "") +
                   (expire ? " (expiry)" : "") + ", reference order " + std::to_string(want.handle) +
                   (want.first ? " (first of two)" : "") + (want.expire ? " (expiry)" : ""));
        expect(side == book_.orders[want.handle].side, "export side");
      }
    } else if (code == kCodeFence) {
      expect(e.fences < e.fences_expected, "fence beyond those expected");
      expect(e.purge || (d.outcome != kOutExtend && e.head_seen), "fence out of place");
      expect(e.side_fills[0].empty() && e.side_fills[1].empty(), "fence before the whole allocation");
      if (!e.purge && d.outcome == kOutTrade && e.fences == 0)
        for (int s = 0; s < 2; ++s)
          expect(e.side_total[s] == d.volume, std::string(s ? "sell" : "buy") + " side allocated " +
                                                  std::to_string(e.side_total[s]) + " of volume " +
                                                  std::to_string(d.volume));
      if (e.fences + 1 == e.fences_expected) expect(e.exports.empty(), "fence before the whole export");
      expect(e.purges.empty(), "fence before the whole purge");
      ++e.fences;
      e.fence_seen = true;
      if (t.first_fence == 0) t.first_fence = cycle_;
      t.last_fence = cycle_;
      fence_commit_cycle_ = 0;
    } else if (code == kCodeDone) {
      int flags = get_bits(data, kOpFlags, 8);
      if (e.purge) {
        expect(flags == kDonePurge, "purge done flags");
      } else {
        expect(e.head_seen, "done before the auction op");
        expect(flags == (d.outcome == kOutExtend ? kDoneExtend : 0), "done flags");
        expect(get_bits(data, kOpAux, 64) == d.aux, "done aux");
      }
      expect(e.fences == e.fences_expected,
             "done after " + std::to_string(e.fences) + " fences, expected " + std::to_string(e.fences_expected));
      if (e.fences_expected != 0)
        expect(fence_commit_cycle_ != 0 && fence_commit_cycle_ < cycle_, "done before the fence notice");
      expect(e.exports.empty(), "done before the whole export");
      t.done = cycle_;
      expected_.pop_front();
    } else {
      fail("unexpected op code " + std::to_string(code));
    }
  }

  void step() {
    clock_->Rise();
    clock_->Fall();
    ++cycle_;
  }

 public:
  int engine_delay_ = 8;

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbw_alc> top_;
  std::unique_ptr<bw_tb::Clock<Vbw_alc>> clock_;
  uint64_t cycle_ = 0;
  PortModel ost_[2];
  PortModel lvl_[2];
  PortModel bmp_[2];
  PortModel agg_[2];
  std::deque<EngineOp> engine_;
  std::deque<Expected> expected_;
  std::deque<DecisionIn> pending_dec_;
  std::deque<int> pending_close_;
  struct Hook {
    std::function<bool()> when;
    std::function<void()> what;
    bool done;
  };
  std::vector<Hook> hooks_;
  int next_serial_ = 0;
  int pending_uncross_ = 0;
  uint64_t uncross_notice_cycle_ = 0;
  uint64_t due_expected_ = 0, due_missing_ = 0, due_stray_ = 0;
  int light_after_notice_ = 0;
  int max_light_after_notice_ = 0;
  int purges_seen_ = 0;
  bool pair_pending_ = false;
  int pair_handle_ = 0;
  uint64_t fence_commit_cycle_ = 0;
  std::string name_;
  int failures_ = 0;
  int fills_seen_ = 0;
  uint64_t first_fill_ = 0;
  uint64_t last_fill_ = 0;
  uint64_t offered_cycles_ = 0;
  uint64_t offered_at_first_fill_ = 0;
  uint64_t offered_at_last_fill_ = 0;
  int exports_seen_ = 0;
  uint64_t first_export_ = 0;
  uint64_t last_export_ = 0;

 public:
  int side_fills_[2] = {0, 0};
  uint64_t side_first_[2] = {0, 0};
  uint64_t side_last_[2] = {0, 0};
  int io_fills_[2] = {0, 0};
  int io_searches_[2] = {0, 0};
  uint64_t first_io_fill_[2] = {0, 0};
  uint64_t last_io_fill_[2] = {0, 0};
  uint64_t first_regular_fill_[2] = {0, 0};
  uint64_t last_regular_fill_[2] = {0, 0};
  int expiries_seen_ = 0;

  // Cycles between a side's last regular fill and its first IO fill, less the 2 cycles of the rate
  int io_switch_cost(int side) const {
    return static_cast<int>(first_io_fill_[side] - last_regular_fill_[side]) - 2;
  }

  // Fills per cycle of one walker between its first and last fill
  double side_rate(int side) const {
    if (side_fills_[side] < 2) return 0.0;
    return static_cast<double>(side_fills_[side] - 1) / static_cast<double>(side_last_[side] - side_first_[side]);
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("bw_alc testbench", seed);
  Bench bench(seed);
  bw_tb::Tally tally;
  auto report = [&](const std::string& name, bool ok) { tally.Record(name, ok); };
  std::mt19937_64 pick(seed * 7919 + 1);
  auto instrument = [&]() { return static_cast<int>(pick() % kInstruments); };

  // Trade on a random book and export what is left, then purge a fresh book
  bench.set_ports(1, 4, 70);
  {
    int id = instrument();
    bench.build_book(id, 30, 4, 2, 2, 2, 1000);
    int tick = bench.crossing_tick(id);
    bench.queue_decision(bench.trade_decision(id, tick));
    report("trade_and_export_random_book", bench.run("trade_and_export_random_book", 70));
    bench.build_book(id, 30, 4, 2, 2, 2, 1000);
    bench.queue_purge(id);
    report("purge_random_book", bench.run("purge_random_book", 70));
  }

  // DR-04: through orders fill before the in-band orders at the band edge
  {
    int id = instrument();
    for (int side = 0; side < 2; ++side) {
      bench.book_.add(id, side, kLevel, side ? 0 : 2047, 40);
      bench.book_.add(id, side, kThrough, 0, 30);
      bench.book_.add(id, side, kLevel, side ? 0 : 2047, 50);
      bench.book_.add(id, side, kThrough, 0, 25);
      bench.book_.add(id, side, kMarket, 0, 10);
      bench.book_.add(id, side, kLevel, 1024, 100);
    }
    auto decision = bench.trade_decision(id, kRefIndex);
    decision.volume = 90;
    bench.queue_decision(decision);
    report("dr04_through_orders_before_in_band", bench.run("dr04_through_orders_before_in_band", 80));
  }

  // DR-01: ops commit at once, so a read behind them would find freed orders and levels
  {
    bench.engine_delay_ = 1;
    int id = instrument();
    bench.build_book(id, 40, 3, 1, 1, 1, 200);
    bench.queue_decision(bench.trade_decision(id, bench.crossing_tick(id)));
    report("dr01_walker_reads_ahead_of_its_fills", bench.run("dr01_walker_reads_ahead_of_its_fills", 100));
    bench.build_book(id, 40, 3, 1, 1, 1, 200);
    bench.queue_purge(id);
    report("dr01_purge_reads_ahead_of_its_purges", bench.run("dr01_purge_reads_ahead_of_its_purges", 100));
    bench.build_book(id, 40, 3, 2, 2, 2, 200);
    auto no_cross = bench.trade_decision(id, kRefIndex);
    no_cross.outcome = kOutNoCross;
    no_cross.volume = 0;
    bench.queue_decision(no_cross);
    report("dr01_export_reads_ahead_of_its_exports", bench.run("dr01_export_reads_ahead_of_its_exports", 100));
    bench.engine_delay_ = 8;
  }

  // Partial fill of the marginal order on both sides, an iceberg on the buy side
  {
    int id = instrument();
    bench.book_.add(id, 0, kLevel, 1030, 100);
    bench.book_.add(id, 0, kLevel, 1030, 100, 20);
    bench.book_.add(id, 0, kLevel, 1010, 60, 10);
    bench.book_.add(id, 1, kLevel, 1010, 70);
    bench.book_.add(id, 1, kLevel, 1020, 200, 150);
    auto decision = bench.trade_decision(id, 1020);
    bench.queue_decision(decision);
    report("partial_marginal_fill_then_export", bench.run("partial_marginal_fill_then_export", 60));

    // The marginal iceberg keeps more than it shows, so it still exports in two messages
    bench.book_.add(id, 0, kLevel, 1030, 100);
    bench.book_.add(id, 0, kLevel, 1030, 300, 40);
    bench.book_.add(id, 1, kLevel, 1010, 150);
    bench.book_.add(id, 1, kLevel, 1005, 30, 5);
    decision = bench.trade_decision(id, 1010);
    bench.queue_decision(decision);
    report("partial_marginal_iceberg_then_export", bench.run("partial_marginal_iceberg_then_export", 60));
  }

  // Export order over every queue: market, through, levels from the best price, outside
  {
    int id = instrument();
    for (int side = 0; side < 2; ++side) {
      bench.book_.add(id, side, kOutside, 0, 11, 3);
      bench.book_.add(id, side, kLevel, 1000, 12);
      bench.book_.add(id, side, kThrough, 0, 13, 13);
      bench.book_.add(id, side, kLevel, 1040, 14, 4);
      bench.book_.add(id, side, kMarket, 0, 15, 1);
      bench.book_.add(id, side, kLevel, 1000, 16);
      bench.book_.add(id, side, kOutside, 0, 17);
      bench.book_.add(id, side, kThrough, 0, 18, 6);
      bench.book_.add(id, side, kLevel, 20, 19);
      bench.book_.add(id, side, kLevel, 2000, 20, 19);
      bench.book_.add(id, side, kMarket, 0, 21);
    }
    DecisionIn decision;
    decision.instrument = id;
    decision.outcome = kOutNoCross;
    decision.tick = kRefIndex;
    decision.use_ref = true;
    decision.ref_price = 777;
    bench.queue_decision(decision);
    report("export_order_every_queue", bench.run("export_order_every_queue", 60));
  }

  // Volume beyond 32 bits, with orders near the largest quantity
  {
    int id = instrument();
    bench.build_book(id, 12, 3, 3, 2, 0, 0xffffffffu);
    bench.queue_decision(bench.trade_decision(id, bench.crossing_tick(id)));
    report("volume_beyond_32_bits", bench.run("volume_beyond_32_bits", 80));
  }

  // Outcomes without allocation: no cross and no trade export, an extension keeps the book
  {
    int id = instrument();
    bench.build_book(id, 10, 2, 1, 0, 1, 100);
    DecisionIn decision;
    decision.instrument = id;
    decision.outcome = kOutNoCross;
    decision.tick = kRefIndex;
    decision.volume = 0;
    decision.use_ref = true;
    decision.ref_price = 123456789;
    decision.aux = 0x3456;
    bench.queue_decision(decision);
    report("no_cross", bench.run("no_cross", 50));
    bench.build_book(id, 10, 2, 1, 0, 1, 100);
    auto trade = bench.trade_decision(id, bench.crossing_tick(id));
    trade.outcome = kOutNoTrade;
    bench.queue_decision(trade);
    report("no_trade", bench.run("no_trade", 50));
    bench.build_book(id, 10, 2, 1, 1, 1, 100);
    trade = bench.trade_decision(id, bench.crossing_tick(id));
    trade.outcome = kOutExtend;
    trade.beyond = false;
    trade.aux = (1ull << 49) | (3ull << 22) | 0x123 | (1100ull << 50);
    bench.queue_decision(trade);
    report("extension_without_export", bench.run("extension_without_export", 50));
    trade.beyond = true;
    trade.use_ref = false;
    trade.tick = kBandTicks - 1;
    trade.aux = (1ull << 61) | (2047ull << 50) | (1ull << 49) | (4ull << 22);
    bench.queue_decision(trade);
    report("extension_beyond_band_without_export", bench.run("extension_beyond_band_without_export", 50));
    trade.outcome = kOutNoTrade;
    trade.tick = 0;
    trade.volume = 12345;
    bench.queue_decision(trade);
    report("no_trade_beyond_band", bench.run("no_trade_beyond_band", 50));
    bench.build_book(id, 10, 2, 1, 0, 1, 100);
    bench.queue_purge(id);
    report("purge_with_outside_queue", bench.run("purge_with_outside_queue", 50));
  }

  // Empty books, and decisions and purges queued together
  {
    int id = instrument();
    bench.queue_purge(id);
    report("purge_empty_book", bench.run("purge_empty_book", 100));
    DecisionIn empty;
    empty.instrument = id;
    empty.outcome = kOutNoCross;
    empty.ref_price = 99;
    bench.queue_decision(empty);
    report("export_empty_book", bench.run("export_empty_book", 100));
    int first = instrument();
    int second = (first + 1) % kInstruments;
    bench.build_book(first, 20, 3, 1, 1, 0, 500);
    bench.build_book(second, 20, 3, 1, 1, 2, 500);
    bench.queue_decision(bench.trade_decision(first, bench.crossing_tick(first)));
    bench.queue_purge(second);
    report("trade_and_purge_queued", bench.run("trade_and_purge_queued", 75));
  }

  // Decisions of several instruments queued back to back, with a close among them
  {
    int ids[4];
    ids[0] = instrument();
    for (int k = 1; k < 4; ++k) ids[k] = (ids[k - 1] + 5) % kInstruments;
    for (int k = 0; k < 4; ++k) bench.build_book(ids[k], 15, 3, 1, 1, 1, 5000);
    bench.queue_decision(bench.trade_decision(ids[0], bench.crossing_tick(ids[0])));
    auto extend = bench.trade_decision(ids[1], bench.crossing_tick(ids[1]));
    extend.outcome = kOutExtend;
    extend.beyond = false;
    bench.queue_decision(extend);
    bench.queue_decision(bench.trade_decision(ids[2], bench.crossing_tick(ids[2])));
    bench.queue_purge(ids[3]);
    report("decisions_back_to_back", bench.run("decisions_back_to_back", 70));
    bench.clear_book(ids[1]);
  }

  // Decisions published while another instrument's job runs: the head op comes within a few
  // cycles of the offer and before the running job's done op, and the job waits its turn
  {
    bench.set_ports(1, 4, 70);
    const uint64_t kHeadLatency = 16;
    auto published_early = [&](const std::string& name, int running, int waiting, uint64_t before) {
      const Bench::Times& r = bench.times_[running];
      const Bench::Times& w = bench.times_[waiting];
      bool ok = w.head != 0 && w.head < before && w.head - w.offered <= kHeadLatency && w.done > r.done;
      printf("  %s: offered at %llu, published %llu cycles later, running job done at %llu, waiting job done at "
             "%llu\n",
             name.c_str(), static_cast<unsigned long long>(w.offered),
             static_cast<unsigned long long>(w.head - w.offered), static_cast<unsigned long long>(r.done),
             static_cast<unsigned long long>(w.done));
      if (!ok) printf("  FAIL %s: decision not published while the other job ran\n", name.c_str());
      return ok;
    };

    // During an export walk
    int a = instrument();
    int b = (a + 3) % kInstruments;
    bench.build_book(a, 60, 4, 2, 2, 2, 1000);
    bench.build_book(b, 20, 3, 1, 1, 1, 1000);
    DecisionIn no_cross;
    no_cross.instrument = a;
    no_cross.outcome = kOutNoCross;
    int running = bench.queue_decision(no_cross);
    int waiting = -1;
    uint64_t notice_at = 0;
    bench.clear_light_after_notice();
    bench.at([&]() { return bench.exports_seen() >= 20; },
             [&]() {
               bench.notice_uncross();
               notice_at = bench.cycle();
             });
    bench.at([&]() { return notice_at != 0 && bench.cycle() >= notice_at + 30; },
             [&]() { waiting = bench.queue_decision(bench.trade_decision(b, bench.crossing_tick(b))); });
    bool ok = bench.run("decision_during_export", 100);
    ok = published_early("decision_during_export", running, waiting, bench.times_[running].last_fence) && ok;
    printf("  decision_during_export: %d export ops between the UNCROSS notice and the auction op\n",
           bench.max_light_after_notice());
    if (bench.max_light_after_notice() > 4) {
      printf("  FAIL decision_during_export: export ops went on after the UNCROSS notice\n");
      ok = false;
    }
    printf("  decision_during_export: uncross due in %llu of %llu cycles from the notice to the auction op, "
           "%llu cycles due with nothing open\n",
           static_cast<unsigned long long>(bench.due_expected() - bench.due_missing()),
           static_cast<unsigned long long>(bench.due_expected()), static_cast<unsigned long long>(bench.due_stray()));
    if (bench.due_expected() < 20 || bench.due_missing() != 0 || bench.due_stray() != 0) {
      printf("  FAIL decision_during_export: the engine was not told the uncross is due\n");
      ok = false;
    }
    report("decision_during_export", ok);

    // An extension during an export
    bench.build_book(a, 60, 4, 2, 2, 2, 1000);
    running = bench.queue_decision(no_cross);
    bench.at([&]() { return bench.exports_seen() >= 20; },
             [&]() {
               auto extend = bench.trade_decision(b, bench.crossing_tick(b));
               extend.outcome = kOutExtend;
               extend.beyond = false;
               extend.aux = (1ull << 49) | (2ull << 22) | 0x77;
               waiting = bench.queue_decision(extend);
             });
    ok = bench.run("extension_during_export", 100);
    ok = published_early("extension_during_export", running, waiting, bench.times_[running].last_fence) && ok;
    report("extension_during_export", ok);

    // During a purge
    bench.build_book(a, 60, 4, 2, 2, 2, 1000);
    running = bench.queue_purge(a);
    bench.at([&]() { return bench.purges_seen() >= 20; },
             [&]() { waiting = bench.queue_decision(bench.trade_decision(b, bench.crossing_tick(b))); });
    ok = bench.run("decision_during_purge", 100);
    ok = published_early("decision_during_purge", running, waiting, bench.times_[running].last_fence) && ok;
    report("decision_during_purge", ok);

    // During a long fill walk
    bench.build_book(a, 80, 5, 2, 2, 0, 1000);
    bench.build_book(b, 20, 3, 1, 1, 1, 1000);
    running = bench.queue_decision(bench.trade_decision(a, bench.crossing_tick(a)));
    bench.at([&]() { return bench.fills_seen() >= 20; },
             [&]() { waiting = bench.queue_decision(bench.trade_decision(b, bench.crossing_tick(b))); });
    ok = bench.run("decision_during_fill_walk", 100);
    ok = published_early("decision_during_fill_walk", running, waiting, bench.times_[running].first_fence) && ok;
    report("decision_during_fill_walk", ok);
    bench.clear_book(a);
    bench.clear_book(b);

    // 17 decisions behind one large export: 16 wait in the job queue and the last is held
    int big = instrument();
    bench.build_book(big, 150, 6, 3, 3, 3, 1000);
    no_cross.instrument = big;
    running = bench.queue_decision(no_cross);
    std::vector<int> queued;
    bench.at([&]() { return bench.exports_seen() >= 10; },
             [&]() {
               for (int k = 1; k <= 17; ++k) bench.notice_uncross();
               for (int k = 1; k <= 17; ++k) {
                 int id = (big + k) % kInstruments;
                 bench.build_book(id, 4, 2, 1, 0, 1, 300);
                 if (k % 3 == 0) {
                   DecisionIn nc;
                   nc.instrument = id;
                   nc.outcome = kOutNoCross;
                   nc.ref_price = 1000 + k;
                   queued.push_back(bench.queue_decision(nc));
                 } else {
                   queued.push_back(bench.queue_decision(bench.trade_decision(id, bench.crossing_tick(id))));
                 }
               }
             });
    // An UNCROSS notice with the job queue full must not hold the export that frees it; its
    // decision follows the 17th, as the scan unit would give it
    bench.at([&]() { return queued.size() == 17 && bench.head_seen(queued[15]); },
             [&]() {
               bench.notice_uncross();
               int id = (big + 18) % kInstruments;
               bench.build_book(id, 4, 2, 1, 0, 1, 300);
               queued.push_back(bench.queue_decision(bench.trade_decision(id, bench.crossing_tick(id))));
             });
    ok = bench.run("seventeen_decisions_behind_export", 100);
    // A run cut short by its watchdog may not have queued the decisions
    while (queued.size() < 17) queued.push_back(-1);
    const Bench::Times& r = bench.times_[running];
    int early = 0;
    for (int k = 0; k < 16; ++k)
      if (bench.times_[queued[k]].head != 0 && bench.times_[queued[k]].head < r.last_fence) ++early;
    const Bench::Times& last = bench.times_[queued[16]];
    printf("  seventeen_decisions_behind_export: %d of 16 published before the export ended at %llu, the 17th "
           "taken at %llu\n",
           early, static_cast<unsigned long long>(r.last_fence), static_cast<unsigned long long>(last.taken));
    if (early != 16 || last.taken <= r.last_fence) {
      printf("  FAIL seventeen_decisions_behind_export: the job queue did not hold exactly 16 decisions\n");
      ok = false;
    }
    report("seventeen_decisions_behind_export", ok);
    for (int k = 0; k <= 18; ++k) bench.clear_book((big + k) % kInstruments);

    // A close queued behind decided uncrosses purges after them
    bench.build_book(a, 60, 4, 2, 2, 2, 1000);
    bench.build_book(b, 10, 3, 1, 1, 1, 1000);
    int c = (b + 3) % kInstruments;
    int d = (c + 3) % kInstruments;
    bench.build_book(c, 10, 3, 1, 1, 1, 1000);
    bench.build_book(d, 30, 3, 1, 1, 1, 1000);
    no_cross.instrument = a;
    running = bench.queue_decision(no_cross);
    int purge = -1;
    int second = -1;
    bench.at([&]() { return bench.exports_seen() >= 10; },
             [&]() {
               waiting = bench.queue_decision(bench.trade_decision(b, bench.crossing_tick(b)));
               second = bench.queue_decision(bench.trade_decision(c, bench.crossing_tick(c)));
             });
    bench.at([&]() { return waiting >= 0 && bench.head_seen(second); }, [&]() { purge = bench.queue_purge(d); });
    ok = bench.run("close_behind_decided_uncrosses", 100);
    printf("  close_behind_decided_uncrosses: jobs done at %llu, %llu and %llu, purge done at %llu\n",
           static_cast<unsigned long long>(bench.times_[running].done),
           static_cast<unsigned long long>(bench.times_[waiting].done),
           static_cast<unsigned long long>(bench.times_[second].done),
           static_cast<unsigned long long>(bench.times_[purge].done));
    if (!(bench.times_[purge].done > bench.times_[second].done)) {
      printf("  FAIL close_behind_decided_uncrosses: purge ran ahead of a decided uncross\n");
      ok = false;
    }
    report("close_behind_decided_uncrosses", ok);
    for (int id : {a, b, c}) bench.clear_book(id);
  }

  // Reset in mid-allocation and in mid-export, then a decision in the first cycle after reset
  {
    int id = instrument();
    bench.build_book(id, 50, 4, 2, 2, 0, 1000);
    bench.queue_decision(bench.trade_decision(id, bench.crossing_tick(id)));
    bench.run("reset_mid_allocation", 100, 12, -1);
    bench.clear_book(id);
    bench.build_book(id, 50, 4, 2, 2, 2, 1000);
    DecisionIn no_cross;
    no_cross.instrument = id;
    no_cross.outcome = kOutNoCross;
    bench.queue_decision(no_cross);
    bench.run("reset_mid_export", 100, -1, 25);
    bench.clear_book(id);
    id = instrument();
    bench.build_book(id, 20, 3, 1, 1, 1, 1000);
    bench.queue_decision(bench.trade_decision(id, bench.crossing_tick(id)));
    report("reset_mid_allocation_and_export_then_first_cycle_decision", bench.run("first_cycle_after_reset", 100));
    bench.build_book(id, 20, 3, 1, 1, 1, 1000);
    bench.queue_purge(id);
    report("purge_after_reset", bench.run("purge_after_reset", 100));
  }

  // Export rate with the op port always ready and the storage units' latencies
  {
    bench.set_unit_latencies(1, 3, 2, 2);
    struct ExportCase {
      const char* name;
      int levels;
      int per_level;
      bool icebergs;
    };
    for (ExportCase ec : {ExportCase{"export_rate_deep_levels", 40, 10, false},
                          ExportCase{"export_rate_single_order_levels", 300, 1, false},
                          ExportCase{"export_rate_icebergs", 60, 4, true}}) {
      int id = instrument();
      for (int side = 0; side < 2; ++side) {
        for (int k = 0; k < 5; ++k) bench.book_.add(id, side, kMarket, 0, 10 + bench.random(100));
        for (int i = 0; i < ec.levels; ++i)
          for (int k = 0; k < ec.per_level; ++k) {
            uint32_t qty = 10 + bench.random(1000);
            bench.book_.add(id, side, kLevel, side ? 1030 + i : 1020 - i, qty,
                            ec.icebergs && (k % 2) ? qty / 3 : 0);
          }
        for (int k = 0; k < 5; ++k) bench.book_.add(id, side, kOutside, 0, 10 + bench.random(100));
      }
      DecisionIn decision;
      decision.instrument = id;
      decision.outcome = kOutNoCross;
      bench.queue_decision(decision);
      bool ok = bench.run(ec.name, 100);
      double rate = bench.export_rate();
      printf("  %s: %d export messages, %.3f per cycle (target 0.5)\n", ec.name, bench.exports_seen(), rate);
      if (bench.exports_seen() < 100 || rate < 0.5) {
        printf("  FAIL %s: below one export message every 2 cycles\n", ec.name);
        ok = false;
      }
      report(ec.name, ok);
    }
    bench.set_ports(1, 4, 70);
  }

  // Rate with the op port always ready and fixed port latencies
  {
    bench.set_ports(2, 2, 100);
    struct RateCase {
      const char* name;
      int levels;
      int per_level;
      bool one_sided;
    };
    for (RateCase rc : {RateCase{"rate_both_sides", 60, 6, false}, RateCase{"rate_one_side", 60, 6, true},
                        RateCase{"rate_single_order_levels", 150, 1, false},
                        RateCase{"rate_one_side_single_order_levels", 300, 1, true}}) {
      int id = instrument();
      if (rc.one_sided) {
        bench.book_.add(id, 0, kMarket, 0, 4000000000u);
        for (int i = 0; i < rc.levels; ++i)
          for (int k = 0; k < rc.per_level; ++k) bench.book_.add(id, 1, kLevel, 700 + i, 1 + bench.random(1000));
      } else if (rc.per_level == 1) {
        for (int i = 0; i < rc.levels; ++i) {
          bench.book_.add(id, 0, kLevel, 1100 - i, 1 + bench.random(1000));
          bench.book_.add(id, 1, kLevel, 950 + i, 1 + bench.random(1000));
        }
      } else {
        bench.build_book(id, rc.levels, rc.per_level * 2, 0, 0, 0, 1000);
      }
      int tick = rc.one_sided ? 700 + rc.levels - 1 : bench.crossing_tick(id);
      bench.queue_decision(bench.trade_decision(id, tick));
      bool ok = bench.run(rc.name, 100);
      double rate = bench.fill_rate();
      printf("  %s: %d buy and %d sell fills, %.3f fills per cycle over the allocation, %.3f and %.3f per walker\n",
             rc.name, bench.side_fills_[0], bench.side_fills_[1], rate, bench.side_rate(0), bench.side_rate(1));
      // A one-sided book is bounded by its busy walker, so that walker alone must hold the rate
      double measured = rc.one_sided ? bench.side_rate(1) : rate;
      if (bench.fills_seen() < 100 || measured < 0.5) {
        printf("  FAIL %s: below one fill every 2 cycles\n", rc.name);
        ok = false;
      }
      report(rc.name, ok);
      bench.clear_book(id);
    }
    bench.set_ports(1, 4, 70);
  }

  // Both walkers keep the op port supplied while the engine takes an op in about 70% of the cycles
  {
    bench.set_ports(2, 2, 100);
    int id = instrument();
    bench.build_book(id, 60, 12, 0, 0, 0, 1000);
    bench.queue_decision(bench.trade_decision(id, bench.crossing_tick(id)));
    bool ok = bench.run("rate_under_backpressure", 70);
    double share = bench.offered_share();
    printf("  rate_under_backpressure: %d buy and %d sell fills, an op offered in %.3f of the cycles of the "
           "allocation\n",
           bench.side_fills_[0], bench.side_fills_[1], share);
    if (bench.side_fills_[0] < 100 || bench.side_fills_[1] < 100 || share < 0.95) {
      printf("  FAIL rate_under_backpressure: the op port went without an op while the walkers had work\n");
      ok = false;
    }
    report("rate_under_backpressure", ok);
    bench.clear_book(id);
    bench.set_ports(1, 4, 70);
  }

  // Every order alone on its level, with the latencies of the storage units: an order read in 1
  // cycle, a level lookup in 3, a bitmap search from the held row in 2 and a totals read in 2
  {
    bench.set_unit_latencies(1, 3, 2, 2);
    int id = instrument();
    for (int i = 0; i < 300; ++i) {
      bench.book_.add(id, 0, kLevel, 1400 - i, 1 + bench.random(1000));
      bench.book_.add(id, 1, kLevel, 700 + i, 1 + bench.random(1000));
    }
    bench.queue_decision(bench.trade_decision(id, bench.crossing_tick(id)));
    bool ok = bench.run("rate_single_order_levels_unit_latencies", 100);
    double rate = bench.fill_rate();
    printf("  rate_single_order_levels_unit_latencies: %d buy and %d sell fills, %.3f fills per cycle, "
           "%.3f and %.3f per walker\n",
           bench.side_fills_[0], bench.side_fills_[1], rate, bench.side_rate(0), bench.side_rate(1));
    if (bench.fills_seen() < 100 || rate < 0.5) {
      printf("  FAIL rate_single_order_levels_unit_latencies: below one fill every 2 cycles\n");
      ok = false;
    }
    report("rate_single_order_levels_unit_latencies", ok);
    bench.clear_book(id);
    bench.set_ports(1, 4, 70);
  }


  // IO pass on the sell side of a buy surplus, with the IO supply below the surplus: every IO sell
  // up to p0 fills, the one beyond p0 and the IO buy on the surplus side do not. The CO sell rests
  // at 1,025 beside an IO level, so its fill carries the sibling flag and the IO fill there does
  // not.
  auto io_sell_book = [&](int id, uint32_t io_at_1025, uint32_t io_at_1028) {
    bench.book_.add(id, 0, kLevel, 1030, 500);
    bench.book_.add(id, 0, kLevel, 1040, 200, 50);
    bench.book_.add(id, 1, kLevel, 1020, 300);
    bench.book_.add(id, 1, kLevel, 1025, 100, 0, kClosingOnly);
    bench.book_.add(id, 1, kLevel, 1025, io_at_1025, 0, kImbalanceOnly);
    bench.book_.add(id, 1, kLevel, 1028, io_at_1028, 0, kImbalanceOnly);
    bench.book_.add(id, 1, kLevel, 1035, 100, 0, kImbalanceOnly);
    bench.book_.add(id, 0, kLevel, 1031, 80, 0, kImbalanceOnly);
  };
  auto io_case = [&](const std::string& name, DecisionIn decision, uint64_t want_extra, uint64_t want_volume,
                     int want_io_side, int want_io_fills) {
    bool ok = decision.extra == want_extra && decision.volume == want_volume &&
              (want_extra == 0 || decision.io_side == want_io_side);
    if (!ok)
      printf("  FAIL %s: bench decision extra %llu volume %llu, worked by hand as %llu and %llu\n", name.c_str(),
             static_cast<unsigned long long>(decision.extra), static_cast<unsigned long long>(decision.volume),
             static_cast<unsigned long long>(want_extra), static_cast<unsigned long long>(want_volume));
    bench.queue_decision(decision);
    ok = bench.run(name, 80) && ok;
    int other = 1 - want_io_side;
    printf("  %s: V %llu, extra %llu, %d IO fills on the %s side, %d on the other, %d IO searches there\n",
           name.c_str(), static_cast<unsigned long long>(decision.volume),
           static_cast<unsigned long long>(decision.extra), bench.io_fills_[want_io_side],
           want_io_side ? "sell" : "buy", bench.io_fills_[other], bench.io_searches_[other]);
    if (bench.io_fills_[want_io_side] != want_io_fills || bench.io_fills_[other] != 0 ||
        bench.io_searches_[other] != 0) {
      printf("  FAIL %s: IO fills differ from the worked case\n", name.c_str());
      ok = false;
    }
    report(name, ok);
  };
  {
    bench.set_ports(1, 4, 70);
    int id = instrument();
    io_sell_book(id, 150, 60);
    io_case("io_sells_fill_buy_surplus_fully", bench.trade_decision(id, 1030), 210, 610, 1, 2);
    io_sell_book(id, 250, 100);
    io_case("io_sells_fill_buy_surplus_partly", bench.trade_decision(id, 1030), 300, 700, 1, 2);

    // The mirror: IO buys from the highest index down fill a sell surplus at 1,020
    auto io_buy_book = [&](uint32_t io_at_1025, uint32_t io_at_1022) {
      bench.book_.add(id, 1, kLevel, 1020, 500);
      bench.book_.add(id, 1, kLevel, 1010, 200, 50);
      bench.book_.add(id, 0, kLevel, 1030, 300);
      bench.book_.add(id, 0, kLevel, 1025, 100, 0, kClosingOnly);
      bench.book_.add(id, 0, kLevel, 1025, io_at_1025, 0, kImbalanceOnly);
      bench.book_.add(id, 0, kLevel, 1022, io_at_1022, 0, kImbalanceOnly);
      bench.book_.add(id, 0, kLevel, 1015, 100, 0, kImbalanceOnly);
      bench.book_.add(id, 1, kLevel, 1019, 80, 0, kImbalanceOnly);
    };
    io_buy_book(150, 60);
    io_case("io_buys_fill_sell_surplus_fully", bench.trade_decision(id, 1020), 210, 610, 0, 2);
    io_buy_book(250, 100);
    io_case("io_buys_fill_sell_surplus_partly", bench.trade_decision(id, 1020), 300, 700, 0, 2);

    // IO orders beyond p0 and on the surplus side only: no extra volume, and no IO plane search
    bench.book_.add(id, 0, kLevel, 1030, 500);
    bench.book_.add(id, 1, kLevel, 1020, 300);
    bench.book_.add(id, 1, kLevel, 1031, 400, 0, kImbalanceOnly);
    bench.book_.add(id, 1, kLevel, 1040, 400, 0, kImbalanceOnly);
    for (int t = 1021; t <= 1035; ++t) bench.book_.add(id, 0, kLevel, t, 7, 0, kImbalanceOnly);
    io_case("io_beyond_p0_and_on_surplus_side", bench.trade_decision(id, 1030), 0, 300, 1, 0);

    // No surplus: IO orders on both sides at p0 stay out
    bench.book_.add(id, 0, kLevel, 1030, 300);
    bench.book_.add(id, 1, kLevel, 1020, 300);
    bench.book_.add(id, 0, kLevel, 1030, 50, 0, kImbalanceOnly);
    bench.book_.add(id, 1, kLevel, 1020, 50, 0, kImbalanceOnly);
    io_case("io_with_no_surplus", bench.trade_decision(id, 1030), 0, 300, 1, 0);
  }

  // DR-37: regular buys 500 at 2,000 and 500 at 1,030, a regular sell of 600 at 1,030 and one IO
  // buy at every index from 1,031 to 1,999. The IO buys sit on the surplus side, so the buy walker
  // goes from 2,000 to 1,030 without an IO search, and the export expires all 969.
  {
    bench.set_unit_latencies(1, 3, 2, 2);
    int id = instrument();
    bench.book_.add(id, 0, kLevel, 2000, 500);
    bench.book_.add(id, 0, kLevel, 1030, 500);
    bench.book_.add(id, 1, kLevel, 1030, 600);
    for (int t = 1031; t <= 1999; ++t) bench.book_.add(id, 0, kLevel, t, 1, 0, kImbalanceOnly);
    auto decision = bench.trade_decision(id, 1030);
    bench.queue_decision(decision);
    bool ok = bench.run("dr37_book", 100);
    printf("  dr37_book: %d fills (%d IO), %d IO searches in the allocation, %d expiries, %d export messages "
           "in %llu cycles\n",
           bench.fills_seen(), bench.io_fills_[0] + bench.io_fills_[1], bench.io_searches_[0] + bench.io_searches_[1],
           bench.expiries_seen_, bench.exports_seen(), static_cast<unsigned long long>(bench.export_span()));
    // One message every 2 cycles, and at most 8 more for the turn to the IO plane
    if (decision.extra != 0 || bench.fills_seen() != 3 || bench.io_searches_[0] + bench.io_searches_[1] != 0 ||
        bench.expiries_seen_ != 969 || bench.export_span() > 2ull * (bench.exports_seen() - 1) + 8) {
      printf("  FAIL dr37_book: allocation touched the IO plane, or the export fell behind egress\n");
      ok = false;
    }
    report("dr37_book", ok);
    bench.set_ports(1, 4, 70);
  }

  // Rates with IO orders: regular levels 5 band indices apart with IO-only indices between them on
  // both sides, and a sell side of alternating regular and IO indices (or a market sell and IO
  // indices) behind one large market buy. Each pass of the IO side's walker holds one fill every 2
  // cycles. The switch to the IO orders costs at most 8 cycles: the gap between the last regular
  // and the first IO fill beyond the 2 cycles of the rate, or, where the walk starts with the IO
  // orders, the allocation's length beyond that of the same book with those orders regular.
  {
    bench.set_unit_latencies(1, 3, 2, 2);
    struct IoRateCase {
      const char* name;
      bool alternating;
      bool market_only;
    };
    for (IoRateCase rc : {IoRateCase{"io_rate_regular_levels_apart", false, false},
                          IoRateCase{"io_rate_alternating_sell_side", true, false},
                          IoRateCase{"io_rate_regular_market_only", true, true}}) {
      int id = instrument();
      std::mt19937_64 sizes(seed * 31 + 5);
      auto qty = [&](uint32_t max) { return 1 + static_cast<uint32_t>(sizes() % max); };
      auto build = [&](int io_class) {
        sizes.seed(seed * 31 + 5);
        if (!rc.alternating) {
          bench.book_.add(id, 0, kMarket, 0, 20000);
          for (int k = 0; k < 150; ++k) {
            bench.book_.add(id, 0, kLevel, 1200 + 5 * k, qty(1000));
            bench.book_.add(id, 1, kLevel, 300 + 5 * k, qty(1000));
            for (int j = 1; j < 5; ++j) {
              bench.book_.add(id, 0, kLevel, 1200 + 5 * k + j, qty(100), 0, io_class);
              bench.book_.add(id, 1, kLevel, 300 + 5 * k + j, qty(100), 0, io_class);
            }
          }
          return bench.crossing_tick(id);
        }
        bench.book_.add(id, 0, kMarket, 0, 4000000000u);
        if (rc.market_only) bench.book_.add(id, 1, kMarket, 0, 5000);
        else
          for (int k = 0; k < 100; ++k) bench.book_.add(id, 1, kLevel, 800 + 2 * k, qty(1000));
        for (int k = 0; k < 150; ++k) bench.book_.add(id, 1, kLevel, 801 + 2 * k, qty(1000), 0, io_class);
        return rc.market_only ? kRefIndex : 998;
      };

      // The same book with the IO orders regular, where the walk starts with them
      uint64_t regular_length = 0;
      if (rc.alternating) {
        int tick = build(kRegular);
        int serial = bench.queue_decision(bench.trade_decision(id, tick));
        bool ok = bench.run(std::string(rc.name) + "_as_regular", 100);
        regular_length = bench.times_[serial].first_fence - bench.times_[serial].taken;
        if (!ok) report(std::string(rc.name) + "_as_regular", false);
      }

      int tick = build(kImbalanceOnly);
      auto decision = bench.trade_decision(id, tick);
      int serial = bench.queue_decision(decision);
      bool ok = bench.run(rc.name, 100);
      int s = decision.io_side;
      uint64_t length = bench.times_[serial].first_fence - bench.times_[serial].taken;
      int regular_fills = bench.side_fills_[s] - bench.io_fills_[s];
      double regular_rate = regular_fills < 2 ? 1.0
                                              : static_cast<double>(regular_fills - 1) /
                                                    (bench.last_regular_fill_[s] - bench.first_regular_fill_[s]);
      double io_rate = static_cast<double>(bench.io_fills_[s] - 1) / (bench.last_io_fill_[s] - bench.first_io_fill_[s]);
      int cost = rc.alternating ? static_cast<int>(length - regular_length) : bench.io_switch_cost(s);
      printf("  %s: %d buy and %d sell fills, %d IO, %.3f fills per cycle, %.3f and %.3f per walker, IO side "
             "%.3f in its regular pass and %.3f in its IO pass, switch %d cycles",
             rc.name, bench.side_fills_[0], bench.side_fills_[1], bench.io_fills_[s], bench.fill_rate(),
             bench.side_rate(0), bench.side_rate(1), regular_rate, io_rate, cost);
      if (rc.alternating)
        printf(" (%llu cycles to the fence, %llu as regular)", static_cast<unsigned long long>(length),
               static_cast<unsigned long long>(regular_length));
      printf("\n");
      if (decision.extra == 0 || bench.io_fills_[s] < 20 || bench.fills_seen() < 100 || regular_rate < 0.5 ||
          io_rate < 0.5 || cost > 8) {
        printf("  FAIL %s: below one fill every 2 cycles, or the switch to the IO pass took too long\n", rc.name);
        ok = false;
      }
      report(rc.name, ok);
      bench.clear_book(id);
    }
    bench.set_ports(1, 4, 70);
  }

  // Expiry at hand-off mixed with residual export: CO orders in every queue and among the regular
  // orders of a level, CO and IO icebergs, IO levels beside and apart from regular ones
  {
    int id = instrument();
    auto expiry_book = [&]() {
      for (int side = 0; side < 2; ++side) {
        bench.book_.add(id, side, kMarket, 0, 15);
        bench.book_.add(id, side, kMarket, 0, 16, 4, kClosingOnly);
        bench.book_.add(id, side, kThrough, 0, 17, 0, kClosingOnly);
        bench.book_.add(id, side, kThrough, 0, 18, 6);
        bench.book_.add(id, side, kOutside, 0, 19, 0, kClosingOnly);
        bench.book_.add(id, side, kOutside, 0, 20, 5);
        for (int t : {600, 1000, 1500}) {
          bench.book_.add(id, side, kLevel, t, 21, 7);
          bench.book_.add(id, side, kLevel, t, 22, 3, kClosingOnly);
          bench.book_.add(id, side, kLevel, t, 23);
          bench.book_.add(id, side, kLevel, t, 24, 0, kImbalanceOnly);
          bench.book_.add(id, side, kLevel, t, 25, 5, kImbalanceOnly);
        }
        for (int t : {700, 1300}) bench.book_.add(id, side, kLevel, t, 26, 0, kImbalanceOnly);
      }
    };
    expiry_book();
    DecisionIn no_cross;
    no_cross.instrument = id;
    no_cross.outcome = kOutNoCross;
    no_cross.ref_price = 4242;
    bench.queue_decision(no_cross);
    bool ok = bench.run("expiry_mixed_with_export", 70);
    printf("  expiry_mixed_with_export: %d export messages, %d expiries\n", bench.exports_seen(),
           bench.expiries_seen_);
    if (bench.expiries_seen_ != 2 * (3 + 3 * 3 + 2)) ok = false;
    report("expiry_mixed_with_export", ok);

    // An extension expires nothing, a no-trade result expires everything
    expiry_book();
    auto extend = bench.trade_decision(id, kRefIndex);
    extend.outcome = kOutExtend;
    extend.beyond = false;
    extend.volume -= extend.extra;
    extend.extra = 0;
    bench.queue_decision(extend);
    ok = bench.run("extension_keeps_co_and_io", 70);
    if (bench.expiries_seen_ != 0 || bench.exports_seen() != 0) ok = false;
    report("extension_keeps_co_and_io", ok);
    auto no_trade = extend;
    no_trade.outcome = kOutNoTrade;
    bench.queue_decision(no_trade);
    ok = bench.run("no_trade_expires_co_and_io", 70);
    if (bench.expiries_seen_ != 2 * (3 + 3 * 3 + 2)) ok = false;
    report("no_trade_expires_co_and_io", ok);

    // A trade with an IO pass, then the residual export expires what is left of the IO and CO orders
    io_sell_book(id, 250, 100);
    bench.book_.add(id, 0, kLevel, 1035, 40, 10, kClosingOnly);
    bench.book_.add(id, 1, kOutside, 0, 30, 0, kClosingOnly);
    bench.queue_decision(bench.trade_decision(id, 1030));
    ok = bench.run("expiry_after_io_trade", 70);
    printf("  expiry_after_io_trade: %d IO fills, %d expiries\n", bench.io_fills_[1], bench.expiries_seen_);
    if (bench.io_fills_[1] != 2 || bench.expiries_seen_ != 4) ok = false;
    report("expiry_after_io_trade", ok);

    // A close purges IO levels after the regular ones, each in ascending band index
    expiry_book();
    bench.queue_purge(id);
    report("purge_with_io_levels", bench.run("purge_with_io_levels", 70));
  }

  // Trades with IO passes of several instruments queued back to back, and a reset in mid IO pass
  {
    int ids[3];
    ids[0] = instrument();
    for (int k = 1; k < 3; ++k) ids[k] = (ids[k - 1] + 7) % kInstruments;
    for (int k = 0; k < 3; ++k) bench.build_book(ids[k], 25, 3, 1, 1, 1, 2000, true);
    int with_io = 0;
    for (int k = 0; k < 3; ++k) {
      auto decision = bench.trade_decision(ids[k], bench.crossing_tick(ids[k]));
      if (decision.extra != 0) ++with_io;
      bench.queue_decision(decision);
    }
    printf("  io_decisions_back_to_back: %d of 3 decisions with an IO pass\n", with_io);
    report("io_decisions_back_to_back", bench.run("io_decisions_back_to_back", 70));

    int id = instrument();
    bench.book_.add(id, 0, kMarket, 0, 4000000000u);
    for (int k = 0; k < 40; ++k) bench.book_.add(id, 1, kLevel, 800 + 2 * k, 1 + bench.random(1000));
    for (int k = 0; k < 40; ++k) bench.book_.add(id, 1, kLevel, 801 + 2 * k, 1 + bench.random(1000), 0, kImbalanceOnly);
    bench.queue_decision(bench.trade_decision(id, 878));
    bench.run("reset_mid_io_pass", 100, 55, -1);
    bench.clear_book(id);
    io_sell_book(id, 250, 100);
    bench.queue_decision(bench.trade_decision(id, 1030));
    report("reset_mid_io_pass_then_first_cycle_decision", bench.run("io_after_reset", 100));
  }

  // Random books, latencies and backpressure
  for (int i = 0; i < 40; ++i) {
    int id = instrument();
    bench.set_ports(1, 1 + static_cast<int>(pick() % 5), 40 + static_cast<int>(pick() % 61));
    bench.engine_delay_ = 1 + static_cast<int>(pick() % 12);
    bool auction_only = (i % 2) == 1;
    bench.build_book(id, 1 + pick() % 40, 1 + pick() % 5, pick() % 3, pick() % 3, pick() % 3,
                     1 + static_cast<uint32_t>(pick() % 100000), auction_only);
    bench.queue_decision(bench.trade_decision(id, bench.crossing_tick(id)));
    std::string name = "random_trade_" + std::to_string(i);
    report(name, bench.run(name, 30 + static_cast<int>(pick() % 71)));
    bench.build_book(id, 1 + pick() % 40, 1 + pick() % 5, pick() % 3, pick() % 3, pick() % 3,
                     1 + static_cast<uint32_t>(pick() % 100000), auction_only);
    bench.queue_purge(id);
    name = "random_purge_" + std::to_string(i);
    report(name, bench.run(name, 30 + static_cast<int>(pick() % 71)));
    if (i % 10 == 9) printf("  %d random books done\n", i + 1);
  }

  printf("%d random trade decisions became no trade beyond the band\n", bench.beyond_decisions_);
  printf("%d trade decisions had an IO pass\n", bench.io_decisions_);
  return tally.Finish(bench.context());
}
