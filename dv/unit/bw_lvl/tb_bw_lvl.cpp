// Level table testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vbw_lvl_tb_top.h"
#include "lvl_model.h"
#include "bw_tb.h"

namespace {

using lvl::u128;

constexpr int kLatency = 3;
constexpr int kCmdProbe = 0;
constexpr int kCmdWrite = 1;
constexpr int kCmdRead = 2;
constexpr uint64_t kCaseWatchdogCycles = 2000000;
constexpr uint64_t kWatchdogCyclesPerCreation = 10;
constexpr int kSmallBuckets = 16;
constexpr int kSmallLevels = 120;
constexpr int kFullBuckets = 4096;
constexpr int kFullLevels = 8192;
constexpr int kOldBuckets = 2048;
constexpr int kOldLevels = 8192;
constexpr int kInstruments = 128;
constexpr int kBandTicks = 2048;
constexpr int kChurnCreations = 200000;

struct WalkPorts {
  CData* req_valid;
  CData* req_low;
  CData* req_ready;
  CData* req_instrument;
  CData* req_side;
  SData* req_tick;
  CData* req_io;
  CData* rsp_valid;
  CData* rsp_found;
  SData* rsp_location;
  VlWide<4>* rsp_entry;
  CData* rsp_sibling;
};

struct Ports {
  CData* init_done;
  CData* eng_req_valid;
  CData* eng_req_wanted;
  CData* eng_req_urgent;
  CData* eng_req_ready;
  CData* eng_req_cmd;
  CData* eng_req_instrument;
  SData* eng_req_tick;
  SData* eng_req_location;
  VlWide<4>* eng_req_entry;
  CData* eng_req_create;
  CData* eng_req_price;
  CData* eng_rsp_valid;
  CData* eng_rsp_buy_found;
  SData* eng_rsp_buy_location;
  VlWide<4>* eng_rsp_buy_entry;
  CData* eng_rsp_sell_found;
  SData* eng_rsp_sell_location;
  VlWide<4>* eng_rsp_sell_entry;
  CData* eng_rsp_buy_io_found;
  SData* eng_rsp_buy_io_location;
  VlWide<4>* eng_rsp_buy_io_entry;
  CData* eng_rsp_sell_io_found;
  SData* eng_rsp_sell_io_location;
  VlWide<4>* eng_rsp_sell_io_entry;
  CData* eng_rsp_room;
  CData* eng_rsp_free_valid;
  SData* eng_rsp_free_location;
  VlWide<4>* eng_rsp_read_entry;
  CData* scan_req_valid;
  CData* scan_req_instrument;
  SData* scan_req_tick;
  CData* scan_rsp_valid;
  CData* scan_rsp_buy_found;
  QData* scan_rsp_buy_qty;
  SData* scan_rsp_buy_head;
  CData* scan_rsp_sell_found;
  QData* scan_rsp_sell_qty;
  SData* scan_rsp_sell_head;
  CData* scan_rsp_buy_io_found;
  QData* scan_rsp_buy_io_qty;
  CData* scan_rsp_sell_io_found;
  QData* scan_rsp_sell_io_qty;
  WalkPorts walk[2];
  SData* levels_live;
  CData* stash_used;
};

#define LVL_WALK(p, top, pre, w, name)                  \
  p.walk[w].req_valid = &top->pre##_##name##_req_valid; \
  p.walk[w].req_low = &top->pre##_##name##_req_low;     \
  p.walk[w].req_ready = &top->pre##_##name##_req_ready; \
  p.walk[w].req_instrument = &top->pre##_##name##_req_instrument; \
  p.walk[w].req_side = &top->pre##_##name##_req_side;   \
  p.walk[w].req_tick = &top->pre##_##name##_req_tick;   \
  p.walk[w].req_io = &top->pre##_##name##_req_io;       \
  p.walk[w].rsp_valid = &top->pre##_##name##_rsp_valid; \
  p.walk[w].rsp_found = &top->pre##_##name##_rsp_found; \
  p.walk[w].rsp_location = &top->pre##_##name##_rsp_location; \
  p.walk[w].rsp_entry = &top->pre##_##name##_rsp_entry; \
  p.walk[w].rsp_sibling = &top->pre##_##name##_rsp_sibling;

#define LVL_PORTS(p, top, pre)                                   \
  p.init_done = &top->pre##_init_done;                           \
  p.eng_req_valid = &top->pre##_eng_req_valid;                   \
  p.eng_req_wanted = &top->pre##_eng_req_wanted;                 \
  p.eng_req_urgent = &top->pre##_eng_req_urgent;                 \
  p.eng_req_ready = &top->pre##_eng_req_ready;                   \
  p.eng_req_cmd = &top->pre##_eng_req_cmd;                       \
  p.eng_req_instrument = &top->pre##_eng_req_instrument;         \
  p.eng_req_tick = &top->pre##_eng_req_tick;                     \
  p.eng_req_location = &top->pre##_eng_req_location;             \
  p.eng_req_entry = &top->pre##_eng_req_entry;                   \
  p.eng_req_create = &top->pre##_eng_req_create;                 \
  p.eng_req_price = &top->pre##_eng_req_price;                   \
  p.eng_rsp_valid = &top->pre##_eng_rsp_valid;                   \
  p.eng_rsp_buy_found = &top->pre##_eng_rsp_buy_found;           \
  p.eng_rsp_buy_location = &top->pre##_eng_rsp_buy_location;     \
  p.eng_rsp_buy_entry = &top->pre##_eng_rsp_buy_entry;           \
  p.eng_rsp_sell_found = &top->pre##_eng_rsp_sell_found;         \
  p.eng_rsp_sell_location = &top->pre##_eng_rsp_sell_location;   \
  p.eng_rsp_sell_entry = &top->pre##_eng_rsp_sell_entry;         \
  p.eng_rsp_buy_io_found = &top->pre##_eng_rsp_buy_io_found;     \
  p.eng_rsp_buy_io_location = &top->pre##_eng_rsp_buy_io_location; \
  p.eng_rsp_buy_io_entry = &top->pre##_eng_rsp_buy_io_entry;     \
  p.eng_rsp_sell_io_found = &top->pre##_eng_rsp_sell_io_found;   \
  p.eng_rsp_sell_io_location = &top->pre##_eng_rsp_sell_io_location; \
  p.eng_rsp_sell_io_entry = &top->pre##_eng_rsp_sell_io_entry;   \
  p.eng_rsp_room = &top->pre##_eng_rsp_room;                     \
  p.eng_rsp_free_valid = &top->pre##_eng_rsp_free_valid;         \
  p.eng_rsp_free_location = &top->pre##_eng_rsp_free_location;   \
  p.eng_rsp_read_entry = &top->pre##_eng_rsp_read_entry;         \
  p.scan_req_valid = &top->pre##_scan_req_valid;                 \
  p.scan_req_instrument = &top->pre##_scan_req_instrument;       \
  p.scan_req_tick = &top->pre##_scan_req_tick;                   \
  p.scan_rsp_valid = &top->pre##_scan_rsp_valid;                 \
  p.scan_rsp_buy_found = &top->pre##_scan_rsp_buy_found;         \
  p.scan_rsp_buy_qty = &top->pre##_scan_rsp_buy_qty;             \
  p.scan_rsp_buy_head = &top->pre##_scan_rsp_buy_head;           \
  p.scan_rsp_sell_found = &top->pre##_scan_rsp_sell_found;       \
  p.scan_rsp_sell_qty = &top->pre##_scan_rsp_sell_qty;           \
  p.scan_rsp_sell_head = &top->pre##_scan_rsp_sell_head;         \
  p.scan_rsp_buy_io_found = &top->pre##_scan_rsp_buy_io_found;   \
  p.scan_rsp_buy_io_qty = &top->pre##_scan_rsp_buy_io_qty;       \
  p.scan_rsp_sell_io_found = &top->pre##_scan_rsp_sell_io_found; \
  p.scan_rsp_sell_io_qty = &top->pre##_scan_rsp_sell_io_qty;     \
  LVL_WALK(p, top, pre, 0, walk_buy)                             \
  LVL_WALK(p, top, pre, 1, walk_sell)                            \
  p.levels_live = &top->pre##_levels_live;                       \
  p.stash_used = &top->pre##_stash_used;

u128 FromWide(const VlWide<4>& w) {
  return static_cast<u128>(w[0]) | static_cast<u128>(w[1]) << 32 | static_cast<u128>(w[2]) << 64 |
         static_cast<u128>(w[3]) << 96;
}

void ToWide(u128 v, VlWide<4>* w) {
  for (int i = 0; i < 4; ++i) (*w)[i] = static_cast<uint32_t>(v >> (32 * i));
}

// Traffic mix of one phase
struct Mix {
  int scan = 20;
  int walk = 20;
  int engine = 70;
  int probe = 25;
  int create = 35;
  int update = 15;
  int remove = 15;
  int read = 10;
  int io = 35;
  int low = 40;
  int wanted = 30;
  int urgent = 10;
  bool new_requests = true;
  bool hot_keys = false;
};

struct EngineOp {
  int cmd = kCmdProbe;
  int instrument = 0;
  int tick = 0;
  int location = 0;
  u128 entry = 0;
  bool create = false;
  // A create placed at the slot the reference names when it is sent
  bool at_free_slot = false;
  // A read whose key is that of the level at its location
  bool keyed = false;
};

struct Key {
  int instrument;
  int tick;
};

// Every level of one price, plane 2 * class + side
struct Planes {
  lvl::Found plane[4];
};

struct EngineExpect {
  uint64_t cycle;
  bool is_read;
  Planes found;
  lvl::Slot slot;
  u128 raw;
  int live = 0;
  bool room = false;
  bool keyed = true;
};

struct LookupExpect {
  uint64_t cycle;
  Planes found;
  int side;
  bool io;
};

// Figures of one churn run
struct ChurnStats {
  int64_t fill_creations = 0;
  int64_t creations = 0;
  int64_t removals = 0;
  int64_t probes = 0;
  int64_t limit_probes = 0;
  int64_t rejects = 0;
  int64_t model_rejects = 0;
  int64_t paired = 0;
  int64_t stash_creates = 0;
  int64_t creations_to_limit = 0;
  int64_t stash_seen[lvl::kStash + 1] = {};
  int peak_stash = 0;
  int min_live = kFullLevels;
  int max_live = 0;
};

// Levels come and go as the order store drives them. A new level is probed and then
// created at the slot the design answered, and a level leaves by a write that clears
// the valid bit at its stored location.
class Churn {
 public:
  Churn(const lvl::Model* model, int creations, uint64_t seed)
      : model_(model), creations_(creations), rng_(seed) {}

  const ChurnStats& stats() const { return stats_; }
  int target() const { return target_; }
  bool Done() const {
    return filled_ && stats_.creations >= creations_ && !waiting_ && !create_due_;
  }

  void SampleStash(int used) { stats_.peak_stash = std::max(stats_.peak_stash, used); }

  // Next engine request, or none while a probe answer is outstanding
  bool NextOp(EngineOp* op) {
    if (waiting_) return false;
    if (create_due_) {
      IssueCreate(op);
      return true;
    }
    if (filled_ && stats_.creations >= creations_) return false;
    const int limit = model_->num_levels();
    const int live = model_->live();
    if (!filled_ && live >= limit) filled_ = true;
    if (filled_) {
      UpdateTarget();
      if (live >= target_) {
        // Probe now and then with every level live, where free_valid must be low
        if (live == limit && !limit_probed_ && Chance(kLimitProbePercent)) {
          limit_probed_ = true;
          IssueProbe(op, true);
          return true;
        }
        IssueRemove(op);
        return true;
      }
    }
    IssueProbe(op, false);
    return true;
  }

  // Take the design's probe answer, and name the fault if the churn itself went wrong
  const char* OnProbe(bool free_valid, int free_location, bool buy_found, bool sell_found,
                      int stash_used, const EngineExpect& e) {
    waiting_ = false;
    ++stats_.probes;
    ++stats_.stash_seen[std::min(stash_used, lvl::kStash)];
    const bool own_found = pending_.side ? sell_found : buy_found;
    const bool other_found = pending_.side ? buy_found : sell_found;
    if (own_found) return "churn probe found a level it never created";
    if (pending_limit_) {
      ++stats_.limit_probes;
      return free_valid ? "free_valid high with every level live" : nullptr;
    }
    if (e.live >= model_->num_levels()) return "churn probed for a new level at the limit";
    if (filled_) {
      stats_.min_live = std::min(stats_.min_live, e.live);
      stats_.max_live = std::max(stats_.max_live, e.live);
    }
    if (!e.slot.valid) ++stats_.model_rejects;
    if (!free_valid) {
      ++stats_.rejects;
      return nullptr;
    }
    if (other_found) ++stats_.paired;
    create_due_ = true;
    create_location_ = free_location;
    return nullptr;
  }

 private:
  static constexpr int kPairPercent = 40;
  static constexpr int kLimitProbePercent = 6;
  static constexpr int kSegmentCreations = 5000;
  static constexpr int kMaxMargin = 16;

  struct LevelKey {
    int instrument;
    int tick;
    int side;
  };

  struct LiveLevel {
    LevelKey key;
    int location;
    u128 entry;
  };

  bool Chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }

  // Hold two segments in three a small margin below the limit and the third at it
  void UpdateTarget() {
    const int64_t segment = stats_.creations / kSegmentCreations;
    if (segment == segment_) return;
    segment_ = segment;
    const int limit = model_->num_levels();
    target_ = (segment % 3 == 2) ? limit : limit - 1 - static_cast<int>(rng_() % kMaxMargin);
  }

  // Pick a key not yet live, often the other side of a live price
  LevelKey PickNew() {
    for (;;) {
      LevelKey k;
      if (!live_.empty() && Chance(kPairPercent)) {
        const LevelKey& other = live_[rng_() % live_.size()].key;
        k = {other.instrument, other.tick, 1 - other.side};
      } else {
        k = {static_cast<int>(rng_() % kInstruments), static_cast<int>(rng_() % kBandTicks),
             static_cast<int>(rng_() & 1)};
      }
      if (!model_->Lookup(k.instrument, k.tick, k.side).found) return k;
    }
  }

  void IssueProbe(EngineOp* op, bool at_limit) {
    pending_ = PickNew();
    pending_limit_ = at_limit;
    waiting_ = true;
    *op = EngineOp();
    op->cmd = kCmdProbe;
    op->instrument = pending_.instrument;
    op->tick = pending_.tick;
  }

  void IssueCreate(EngineOp* op) {
    lvl::Level l;
    l.valid = true;
    l.instrument = pending_.instrument;
    l.tick = pending_.tick;
    l.side = pending_.side;
    l.qty = rng_() & 0xFFFFFFFFFFFFull;
    l.count = static_cast<int>(rng_() & 0xFFFF);
    l.head = static_cast<int>(rng_() & 0x7FFF);
    l.tail = static_cast<int>(rng_() & 0x7FFF);
    *op = EngineOp();
    op->cmd = kCmdWrite;
    op->create = true;
    op->location = create_location_;
    op->entry = lvl::Pack(l);
    live_.push_back({pending_, create_location_, op->entry});
    create_due_ = false;
    if (create_location_ >> lvl::kLocStash & 1) ++stats_.stash_creates;
    if (model_->live() + 1 == model_->num_levels()) ++stats_.creations_to_limit;
    if (filled_) {
      ++stats_.creations;
    } else {
      ++stats_.fill_creations;
    }
  }

  void IssueRemove(EngineOp* op) {
    const size_t index = rng_() % live_.size();
    *op = EngineOp();
    op->cmd = kCmdWrite;
    op->location = live_[index].location;
    op->entry = live_[index].entry & ~static_cast<u128>(1);
    live_[index] = live_.back();
    live_.pop_back();
    limit_probed_ = false;
    ++stats_.removals;
  }

  const lvl::Model* model_;
  int creations_;
  std::mt19937_64 rng_;
  ChurnStats stats_;
  std::vector<LiveLevel> live_;
  bool filled_ = false;
  bool waiting_ = false;
  bool create_due_ = false;
  bool pending_limit_ = false;
  bool limit_probed_ = false;
  LevelKey pending_{0, 0, 0};
  int create_location_ = 0;
  int64_t segment_ = -1;
  int target_ = 0;
};

// Events a phase must reach to count as covered
struct Coverage {
  int stash_creates = 0;
  int limit_denials = 0;
  int room_denials = 0;
  int hazards = 0;
  int engine_waits = 0;
  int walker_waits = 0;
  int low_walker_waits = 0;
  int low_walker_grants = 0;
  int engine_behind_low_walker = 0;
  int engine_urgent_first = 0;
  int both_sides = 0;
  int both_classes = 0;
  int shared_creates = 0;
  int shared_removals = 0;
  int walk_siblings = 0;
  int read_siblings = 0;
  void Clear() { *this = Coverage(); }
};

class Unit {
 public:
  Unit(const std::string& name, const Ports& ports, int buckets, int levels, uint64_t seed)
      : name_(name), p_(ports), model_(buckets, levels), rng_(seed) {
    for (int i = 0; i < 2048; ++i) all_ticks_.push_back(i);
    std::shuffle(all_ticks_.begin(), all_ticks_.end(), rng_);
    SetSpan(4, 48);
  }

  const std::string& name() const { return name_; }
  lvl::Model& model() { return model_; }
  const lvl::Model& model() const { return model_; }
  int num_levels() const { return model_.num_levels(); }
  Coverage& coverage() { return coverage_; }
  int errors() const { return errors_; }
  void set_mix(const Mix& mix) { mix_ = mix; }
  void set_active(bool active) { active_ = active; }
  void set_churn(Churn* churn) { churn_ = churn; }

  void Error(const std::string& what) {
    ++errors_;
    if (errors_ < 20) {
      std::printf("  error %s cycle %llu: %s\n", name_.c_str(), (unsigned long long)cycle_,
                  what.c_str());
    }
  }
  bool Idle() const {
    return !engine_hold_ && !walk_hold_[0] && !walk_hold_[1] && script_.empty() &&
           (churn_ == nullptr || churn_->Done());
  }
  bool Pending() const {
    return !engine_expect_.empty() || !scan_expect_.empty() || !walk_expect_[0].empty() ||
           !walk_expect_[1].empty();
  }

  // Keys come from a few instruments and a fixed random set of ticks
  void SetSpan(int instruments, int ticks) {
    keys_.clear();
    for (int i = 0; i < instruments; ++i) {
      for (int t = 0; t < ticks; ++t) keys_.push_back({i, all_ticks_[t]});
    }
  }

  // Keys whose buckets all fall in a few buckets, to fill buckets and the stash
  void SetHotSpan(int bucket_count) {
    hot_keys_.clear();
    for (int i = 0; i < 128 && hot_keys_.size() < 64; ++i) {
      for (int t = 0; t < 2048 && hot_keys_.size() < 64; ++t) {
        int b0, b1;
        model_.Buckets(i, t, &b0, &b1);
        if (b0 < bucket_count && b1 < bucket_count) hot_keys_.push_back({i, t});
      }
    }
  }

  void QueueRead(int location) {
    EngineOp op;
    op.cmd = kCmdRead;
    op.location = location;
    script_.push_back(op);
  }

  void QueueProbe(int instrument, int tick) {
    EngineOp op;
    op.cmd = kCmdProbe;
    op.instrument = instrument;
    op.tick = tick;
    script_.push_back(op);
  }

  // Create a level at the slot the reference names when the write is sent
  void QueueCreate(int instrument, int tick, int side, bool io) {
    EngineOp op;
    op.cmd = kCmdWrite;
    op.create = true;
    op.at_free_slot = true;
    op.instrument = instrument;
    op.tick = tick;
    op.entry = lvl::Pack(RandomPayload(instrument, tick, side, io));
    script_.push_back(op);
  }

  // Remove every live level with writes of a cleared valid bit
  void QueueRemoveAll() {
    for (int location : model_.LiveLocations()) {
      EngineOp op;
      op.cmd = kCmdWrite;
      op.location = location;
      op.entry = model_.Read(location) & ~static_cast<u128>(1);
      script_.push_back(op);
    }
  }

  void ResetState() {
    model_.Reset();
    engine_expect_.clear();
    scan_expect_.clear();
    walk_expect_[0].clear();
    walk_expect_[1].clear();
    engine_hold_ = false;
    walk_hold_[0] = walk_hold_[1] = false;
    script_.clear();
    turn_sell_ = false;
    eng_refused_ = false;
    last_write_cycle_ = ~0ull;
    live_before_ = 0;
    stash_before_ = 0;
  }

  // Set this cycle's inputs
  void Drive(bool in_reset) {
    *p_.scan_req_valid = 0;
    const bool init = *p_.init_done && !in_reset;
    if (active_ && mix_.new_requests && init && Chance(mix_.scan)) {
      const Key k = PickKey();
      *p_.scan_req_valid = 1;
      *p_.scan_req_instrument = k.instrument;
      *p_.scan_req_tick = k.tick;
    }
    for (int w = 0; w < 2; ++w) {
      if (!walk_hold_[w] && active_ && mix_.new_requests && Chance(mix_.walk)) {
        const Key k = PickKey();
        walk_hold_[w] = true;
        *p_.walk[w].req_instrument = k.instrument;
        *p_.walk[w].req_tick = k.tick;
        *p_.walk[w].req_side = Chance(80) ? w : 1 - w;
        *p_.walk[w].req_io = Chance(mix_.io) ? 1 : 0;
      }
      *p_.walk[w].req_valid = walk_hold_[w] ? 1 : 0;
      *p_.walk[w].req_low = Chance(mix_.low) ? 1 : 0;
    }
    if (!engine_hold_ && active_) {
      if (!script_.empty()) {
        engine_op_ = script_.front();
        script_.pop_front();
        engine_hold_ = true;
        if (engine_op_.at_free_slot) {
          const lvl::Slot slot = model_.FreeSlot(engine_op_.instrument, engine_op_.tick);
          if (!slot.free) Error("no free entry for a scripted level");
          engine_op_.location = slot.location;
        }
      } else if (churn_ != nullptr && init) {
        engine_hold_ = churn_->NextOp(&engine_op_);
      } else if (mix_.new_requests && Chance(mix_.engine)) {
        engine_op_ = NewEngineOp();
        engine_hold_ = true;
      }
    }
    *p_.eng_req_valid = engine_hold_ ? 1 : 0;
    // The flag follows every refused request and is raised at random otherwise, as an
    // announced request may be gone by the cycle the flag is seen
    *p_.eng_req_wanted = (eng_refused_ || Chance(mix_.wanted)) ? 1 : 0;
    *p_.eng_req_urgent = (*p_.eng_req_wanted && Chance(mix_.urgent)) ? 1 : 0;
    *p_.eng_req_cmd = engine_op_.cmd;
    *p_.eng_req_instrument = engine_op_.instrument;
    *p_.eng_req_tick = engine_op_.tick;
    *p_.eng_req_location = engine_op_.location;
    ToWide(engine_op_.entry, p_.eng_req_entry);
    *p_.eng_req_create = engine_op_.create ? 1 : 0;
    *p_.eng_req_price = model_.PriceFlag(engine_op_.entry) ? 1 : 0;
  }

  // Check outputs before the clock edge and apply this cycle's handshakes
  void Check(uint64_t cycle) {
    cycle_ = cycle;
    CheckResponses();
    const bool init = *p_.init_done;
    // Counters show every write accepted two or more cycles earlier
    if (init) {
      if (*p_.levels_live != live_before_) Error("levels_live differs from the reference");
      if (*p_.stash_used != stash_before_) Error("stash_used differs from the reference");
    }
    live_before_ = model_.live();
    stash_before_ = model_.StashUsed();
    if (churn_ != nullptr && init) churn_->SampleStash(*p_.stash_used);
    const bool scan = *p_.scan_req_valid;
    // The engine goes first while its urgent flag is set. A walker with req_low set ranks below
    // the engine while the engine's flag says it wants the port and above it otherwise, and
    // walkers of one rank take turns.
    const bool wb = *p_.walk[0].req_valid;
    const bool ws = *p_.walk[1].req_valid;
    const bool lb = *p_.walk[0].req_low;
    const bool ls = *p_.walk[1].req_low;
    const bool eng = *p_.eng_req_valid;
    const bool high_b = wb && !lb;
    const bool high_s = ws && !ls;
    const bool sell_competes = ws && (lb || !ls);
    const bool buy_competes = wb && (ls || !lb);
    const bool wanted = *p_.eng_req_wanted;
    const bool urgent = *p_.eng_req_urgent;
    const bool exp_wb = init && !scan && !urgent && (!lb || (!high_s && !wanted)) && !(sell_competes && turn_sell_);
    const bool exp_ws = init && !scan && !urgent && (!ls || (!high_b && !wanted)) && !(buy_competes && !turn_sell_);
    const bool exp_eng = init && !scan && (urgent || (!high_b && !high_s && (wanted || (!wb && !ws))));
    eng_refused_ = eng && !exp_eng;
    if (*p_.walk[0].req_ready != exp_wb) Error("walk_buy_req_ready breaks the port priority");
    if (*p_.walk[1].req_ready != exp_ws) Error("walk_sell_req_ready breaks the port priority");
    if (*p_.eng_req_ready != exp_eng) Error("eng_req_ready breaks the port priority");
    if (engine_hold_ && !*p_.eng_req_ready && init) ++coverage_.engine_waits;
    if ((wb && !*p_.walk[0].req_ready && init) || (ws && !*p_.walk[1].req_ready && init)) {
      ++coverage_.walker_waits;
    }
    if (init && !scan && eng && wanted && ((wb && lb && !high_s) || (ws && ls && !high_b))) {
      ++coverage_.low_walker_waits;
    }
    if (init && !scan && eng && !wanted && !high_b && !high_s && ((wb && lb) || (ws && ls))) {
      ++coverage_.engine_behind_low_walker;
    }
    if (init && !scan && eng && urgent && (high_b || high_s)) ++coverage_.engine_urgent_first;
    if (init && ((wb && lb && *p_.walk[0].req_ready) || (ws && ls && *p_.walk[1].req_ready))) {
      ++coverage_.low_walker_grants;
    }

    if (scan) {
      const int i = *p_.scan_req_instrument;
      const int t = *p_.scan_req_tick;
      NoteLookup(i, t);
      scan_expect_.push_back({cycle + kLatency, LookupAll(i, t), 0, false});
    }
    for (int w = 0; w < 2; ++w) {
      if (*p_.walk[w].req_valid && *p_.walk[w].req_ready) {
        const int i = *p_.walk[w].req_instrument;
        const int t = *p_.walk[w].req_tick;
        const int side = *p_.walk[w].req_side;
        const bool io = *p_.walk[w].req_io;
        NoteLookup(i, t);
        walk_expect_[w].push_back({cycle + kLatency, LookupAll(i, t), side, io});
        walk_hold_[w] = false;
        turn_sell_ = (w == 0);
      }
    }
    if (*p_.eng_req_valid && *p_.eng_req_ready) {
      engine_hold_ = false;
      EngineExpect e{cycle + kLatency, false, {}, {}, 0, 0, false, true};
      switch (engine_op_.cmd) {
        case kCmdProbe:
          NoteLookup(engine_op_.instrument, engine_op_.tick);
          e.found = LookupAll(engine_op_.instrument, engine_op_.tick);
          e.slot = model_.FreeSlot(engine_op_.instrument, engine_op_.tick);
          e.live = model_.live();
          e.room = model_.Room();
          if (e.found.plane[0].found && e.found.plane[1].found) ++coverage_.both_sides;
          if ((e.found.plane[0].found && e.found.plane[2].found) ||
              (e.found.plane[1].found && e.found.plane[3].found)) {
            ++coverage_.both_classes;
          }
          if (!e.slot.valid && e.slot.no_room) ++coverage_.room_denials;
          if (!e.slot.valid && !e.slot.no_room) ++coverage_.limit_denials;
          engine_expect_.push_back(e);
          break;
        case kCmdRead:
          e.is_read = true;
          e.raw = model_.Read(engine_op_.location);
          e.found = LookupAll(engine_op_.instrument, engine_op_.tick);
          e.keyed = engine_op_.keyed;
          engine_expect_.push_back(e);
          break;
        default: {
          if (engine_op_.create && (engine_op_.location >> lvl::kLocStash & 1)) {
            ++coverage_.stash_creates;
          }
          const bool price = model_.PriceFlag(engine_op_.entry);
          if (engine_op_.create && !price) ++coverage_.shared_creates;
          if (!engine_op_.create && !lvl::RawValid(engine_op_.entry) && !price) ++coverage_.shared_removals;
          model_.Write(engine_op_.location, engine_op_.entry, engine_op_.create, price);
          last_write_cycle_ = cycle;
          last_write_key_ = {lvl::RawInstrument(engine_op_.entry), lvl::RawTick(engine_op_.entry)};
          break;
        }
      }
    }
  }

 private:
  bool Chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }

  Planes LookupAll(int instrument, int tick) const {
    Planes p;
    for (int plane = 0; plane < 4; ++plane) {
      p.plane[plane] = model_.Lookup(instrument, tick, plane & 1, plane >= 2);
    }
    return p;
  }

  Key PickKey() {
    const auto& keys = (mix_.hot_keys && !hot_keys_.empty()) ? hot_keys_ : keys_;
    return keys[rng_() % keys.size()];
  }

  void NoteLookup(int instrument, int tick) {
    if (last_write_cycle_ + 1 == cycle_ && last_write_key_.instrument == instrument &&
        last_write_key_.tick == tick) {
      ++coverage_.hazards;
    }
  }

  lvl::Level RandomPayload(int instrument, int tick, int side, bool io) {
    lvl::Level l;
    l.valid = true;
    l.io = io;
    l.instrument = instrument;
    l.tick = tick;
    l.side = side;
    l.qty = rng_() & 0xFFFFFFFFFFFFull;
    l.count = static_cast<int>(rng_() & 0xFFFF);
    l.head = static_cast<int>(rng_() & 0x7FFF);
    l.tail = static_cast<int>(rng_() & 0x7FFF);
    return l;
  }

  // Pick a live level from the keys in use
  bool PickLive(Key* key, int* side, bool* io, lvl::Found* found) {
    for (int tries = 0; tries < 16; ++tries) {
      const Key k = PickKey();
      const int s = static_cast<int>(rng_() & 1);
      const bool c = Chance(mix_.io);
      const lvl::Found f = model_.Lookup(k.instrument, k.tick, s, c);
      if (f.found) {
        *key = k;
        *side = s;
        *io = c;
        *found = f;
        return true;
      }
    }
    return false;
  }

  // Build the next engine request from the reference, as the order store would
  EngineOp NewEngineOp() {
    EngineOp op;
    const int total = mix_.probe + mix_.create + mix_.update + mix_.remove + mix_.read;
    int pick = static_cast<int>(rng_() % total);
    const Key k = PickKey();
    op.instrument = k.instrument;
    op.tick = k.tick;
    if ((pick -= mix_.probe) < 0) {
      op.cmd = kCmdProbe;
      return op;
    }
    if ((pick -= mix_.create) < 0) {
      const int side = static_cast<int>(rng_() & 1);
      const bool io = Chance(mix_.io);
      const lvl::Slot slot = model_.FreeSlot(k.instrument, k.tick);
      // A level beside the other class's level of its price needs no room for a price level
      const bool shared = model_.Lookup(k.instrument, k.tick, side, !io).found;
      if (model_.Lookup(k.instrument, k.tick, side, io).found || !slot.free || (!shared && !slot.valid)) {
        op.cmd = kCmdProbe;
        return op;
      }
      op.cmd = kCmdWrite;
      op.create = true;
      op.location = slot.location;
      op.entry = lvl::Pack(RandomPayload(k.instrument, k.tick, side, io));
      return op;
    }
    Key live_key{0, 0};
    int side = 0;
    bool io = false;
    lvl::Found found;
    const bool have_live = PickLive(&live_key, &side, &io, &found);
    if ((pick -= mix_.update) < 0) {
      if (!have_live) return op;
      op.cmd = kCmdWrite;
      op.location = found.location;
      op.entry = lvl::Pack(RandomPayload(live_key.instrument, live_key.tick, side, io));
      return op;
    }
    if ((pick -= mix_.remove) < 0) {
      if (!have_live) return op;
      op.cmd = kCmdWrite;
      op.location = found.location;
      lvl::Level gone = RandomPayload(live_key.instrument, live_key.tick, side, io);
      gone.valid = false;
      op.entry = lvl::Pack(gone);
      return op;
    }
    // A read names its level's key, so it finds the other levels of that price too
    op.cmd = kCmdRead;
    if (have_live && Chance(70)) {
      op.location = found.location;
      op.instrument = live_key.instrument;
      op.tick = live_key.tick;
      op.keyed = true;
    } else {
      op.location = RandomLocation();
    }
    return op;
  }

  int RandomLocation() {
    if (Chance(10)) return lvl::Model::StashLocation(static_cast<int>(rng_() % lvl::kStash));
    return lvl::Model::WayLocation(static_cast<int>(rng_() & 1),
                                   static_cast<int>(rng_() % model_.buckets()),
                                   static_cast<int>(rng_() % lvl::kWays));
  }

  void CheckFound(const char* what, bool found, int location, u128 entry, const lvl::Found& e) {
    if (found != e.found) {
      Error(std::string(what) + (e.found ? " missed a level" : " found a level that is absent"));
      return;
    }
    if (e.found && location != e.location) Error(std::string(what) + " location wrong");
    if (e.found && entry != e.entry) Error(std::string(what) + " entry wrong");
  }

  // Each response must come exactly when due, with the reference's data
  void CheckResponses() {
    const bool eng_due = !engine_expect_.empty() && engine_expect_.front().cycle == cycle_;
    if (*p_.eng_rsp_valid != eng_due) {
      Error(*p_.eng_rsp_valid ? "engine response not expected" : "engine response missing");
    }
    if (eng_due && *p_.eng_rsp_valid) {
      const EngineExpect& e = engine_expect_.front();
      const char* what = e.is_read ? "read" : "probe";
      // A read finds the other levels of its price only when it names its level's key
      if (e.keyed) {
      CheckFound((std::string(what) + " buy").c_str(), *p_.eng_rsp_buy_found, *p_.eng_rsp_buy_location,
                 FromWide(*p_.eng_rsp_buy_entry), e.found.plane[0]);
      CheckFound((std::string(what) + " sell").c_str(), *p_.eng_rsp_sell_found, *p_.eng_rsp_sell_location,
                 FromWide(*p_.eng_rsp_sell_entry), e.found.plane[1]);
      CheckFound((std::string(what) + " IO buy").c_str(), *p_.eng_rsp_buy_io_found,
                 *p_.eng_rsp_buy_io_location, FromWide(*p_.eng_rsp_buy_io_entry), e.found.plane[2]);
      CheckFound((std::string(what) + " IO sell").c_str(), *p_.eng_rsp_sell_io_found,
                 *p_.eng_rsp_sell_io_location, FromWide(*p_.eng_rsp_sell_io_entry), e.found.plane[3]);
      }
      if (e.is_read) {
        if (FromWide(*p_.eng_rsp_read_entry) != e.raw) Error("read entry wrong");
        if (e.keyed && lvl::RawValid(e.raw)) {
          const int other = (lvl::RawIo(e.raw) ? 0 : 2) + lvl::RawSide(e.raw);
          if (e.found.plane[other].found) ++coverage_.read_siblings;
        }
      } else {
        if (*p_.eng_rsp_free_valid != e.slot.free) Error("free_valid wrong");
        if (*p_.eng_rsp_room != e.room) Error("room wrong");
        const bool free_valid = *p_.eng_rsp_free_valid && *p_.eng_rsp_room;
        if (e.slot.valid && *p_.eng_rsp_free_location != e.slot.location) {
          Error("free_location breaks the placement rule");
        }
        if (churn_ != nullptr) {
          const char* problem = churn_->OnProbe(free_valid, *p_.eng_rsp_free_location,
                                                *p_.eng_rsp_buy_found, *p_.eng_rsp_sell_found,
                                                *p_.stash_used, e);
          if (problem != nullptr) Error(problem);
        }
      }
    }
    if (eng_due) engine_expect_.pop_front();

    const bool scan_due = !scan_expect_.empty() && scan_expect_.front().cycle == cycle_;
    if (*p_.scan_rsp_valid != scan_due) {
      Error(*p_.scan_rsp_valid ? "scan response not expected" : "scan response missing");
    }
    if (scan_due && *p_.scan_rsp_valid) {
      const LookupExpect& e = scan_expect_.front();
      const lvl::Found& buy = e.found.plane[0];
      const lvl::Found& sell = e.found.plane[1];
      const lvl::Found& buy_io = e.found.plane[2];
      const lvl::Found& sell_io = e.found.plane[3];
      if (*p_.scan_rsp_buy_found != buy.found || *p_.scan_rsp_sell_found != sell.found ||
          *p_.scan_rsp_buy_io_found != buy_io.found || *p_.scan_rsp_sell_io_found != sell_io.found) {
        Error("scan found flags wrong");
      }
      if (buy.found && (*p_.scan_rsp_buy_qty != lvl::RawQty(buy.entry) ||
                        *p_.scan_rsp_buy_head != lvl::RawHead(buy.entry))) {
        Error("scan buy quantity or head wrong");
      }
      if (sell.found && (*p_.scan_rsp_sell_qty != lvl::RawQty(sell.entry) ||
                         *p_.scan_rsp_sell_head != lvl::RawHead(sell.entry))) {
        Error("scan sell quantity or head wrong");
      }
      if (buy_io.found && *p_.scan_rsp_buy_io_qty != lvl::RawQty(buy_io.entry)) {
        Error("scan IO buy quantity wrong");
      }
      if (sell_io.found && *p_.scan_rsp_sell_io_qty != lvl::RawQty(sell_io.entry)) {
        Error("scan IO sell quantity wrong");
      }
    }
    if (scan_due) scan_expect_.pop_front();

    for (int w = 0; w < 2; ++w) {
      auto& queue = walk_expect_[w];
      const bool due = !queue.empty() && queue.front().cycle == cycle_;
      if (*p_.walk[w].rsp_valid != due) {
        Error(*p_.walk[w].rsp_valid ? "walker response not expected" : "walker response missing");
      }
      if (due && *p_.walk[w].rsp_valid) {
        const LookupExpect& e = queue.front();
        const int own = (e.io ? 2 : 0) + e.side;
        const int other = (e.io ? 0 : 2) + e.side;
        CheckFound(w ? "walk sell" : "walk buy", *p_.walk[w].rsp_found, *p_.walk[w].rsp_location,
                   FromWide(*p_.walk[w].rsp_entry), e.found.plane[own]);
        if (*p_.walk[w].rsp_sibling != e.found.plane[other].found) Error("walker sibling flag wrong");
        if (e.found.plane[other].found) ++coverage_.walk_siblings;
      }
      if (due) queue.pop_front();
    }
  }

  std::string name_;
  Ports p_;
  lvl::Model model_;
  std::mt19937_64 rng_;
  Mix mix_;
  bool active_ = false;
  Churn* churn_ = nullptr;
  std::vector<int> all_ticks_;
  std::vector<Key> keys_;
  std::vector<Key> hot_keys_;
  bool engine_hold_ = false;
  EngineOp engine_op_;
  bool walk_hold_[2] = {false, false};
  std::deque<EngineOp> script_;
  std::deque<EngineExpect> engine_expect_;
  std::deque<LookupExpect> scan_expect_;
  std::deque<LookupExpect> walk_expect_[2];
  bool turn_sell_ = false;
  bool eng_refused_ = false;
  uint64_t last_write_cycle_ = ~0ull;
  Key last_write_key_{0, 0};
  uint64_t cycle_ = 0;
  int live_before_ = 0;
  int stash_before_ = 0;
  Coverage coverage_;
  int errors_ = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : context_(context) {
    top_ = std::make_unique<Vbw_lvl_tb_top>(context_);
    clock_ = std::make_unique<bw_tb::Clock<Vbw_lvl_tb_top>>(top_.get(), context_);
    Ports small_ports;
    Ports full_ports;
    Ports old_ports;
    LVL_PORTS(small_ports, top_, small)
    LVL_PORTS(full_ports, top_, full)
    LVL_PORTS(old_ports, top_, old)
    small_ =
        std::make_unique<Unit>("small", small_ports, kSmallBuckets, kSmallLevels, seed * 3 + 1);
    full_ = std::make_unique<Unit>("full", full_ports, kFullBuckets, kFullLevels, seed * 3 + 2);
    old_ = std::make_unique<Unit>("old", old_ports, kOldBuckets, kOldLevels, seed * 3 + 3);
    top_->rst_n = 0;
  }

  ~Bench() { top_->final(); }

  Unit& small() { return *small_; }
  Unit& full() { return *full_; }
  Unit& old() { return *old_; }

  template <typename F>
  void RunCase(const std::string& name, F body) {
    const int before = Errors();
    std::printf("case %s\n", name.c_str());
    watchdog_.Start(cycle_);
    try {
      body();
    } catch (...) {
      tally_.Record(name, false);
      throw;
    }
    tally_.Record(name, Errors() == before && !context_->gotError());
  }

  void Fail(const std::string& what) {
    ++bench_errors_;
    std::printf("  error: %s\n", what.c_str());
  }

  void set_watchdog(uint64_t cycles) { watchdog_ = bw_tb::Watchdog(cycles); }
  int Finish() { return tally_.Finish(context_); }
  void Stop(const std::string& why) { tally_.Record("stopped: " + why, false); }

  void Step() {
    const bool in_reset = !top_->rst_n;
    small_->Drive(in_reset);
    full_->Drive(in_reset);
    old_->Drive(in_reset);
    clock_->Fall();
    if (!in_reset) {
      small_->Check(cycle_);
      full_->Check(cycle_);
      old_->Check(cycle_);
    }
    clock_->Rise();
    ++cycle_;
    if (context_->gotError() && !assertion_seen_) {
      assertion_seen_ = true;
      Fail("assertion failed");
    }
    if (watchdog_.Expired(cycle_)) {
      Fail("watchdog expired");
      throw std::runtime_error("watchdog");
    }
  }

  void Run(int cycles) {
    for (int i = 0; i < cycles; ++i) Step();
  }

  // Let queued requests and responses finish
  void Drain(Unit& unit) {
    Mix quiet;
    quiet.new_requests = false;
    unit.set_mix(quiet);
    int guard = 0;
    while (!unit.Idle() || unit.Pending()) {
      Step();
      if (++guard > 100000) {
        Fail("requests never drained");
        break;
      }
    }
    Run(2);
  }

  // Run cases that share their cycles, each judged on the errors of its own unit
  template <typename F>
  void RunJointCases(const std::vector<std::pair<std::string, Unit*>>& cases, F body) {
    std::vector<int> before;
    const int bench_before = bench_errors_;
    for (const auto& c : cases) {
      std::printf("case %s\n", c.first.c_str());
      before.push_back(c.second->errors());
    }
    watchdog_.Start(cycle_);
    try {
      body();
    } catch (...) {
      for (const auto& c : cases) tally_.Record(c.first, false);
      throw;
    }
    for (size_t i = 0; i < cases.size(); ++i) {
      tally_.Record(cases[i].first, cases[i].second->errors() == before[i] &&
                                        bench_errors_ == bench_before && !context_->gotError());
    }
  }

  // Run churns side by side to their end, with progress every so many creations
  void RunChurns(const std::vector<std::pair<Unit*, Churn*>>& churns) {
    constexpr int64_t kProgressCreations = 25000;
    Mix quiet;
    quiet.new_requests = false;
    for (const auto& c : churns) {
      c.first->set_mix(quiet);
      c.first->set_churn(c.second);
    }
    std::vector<int64_t> next_report(churns.size(), 0);
    std::vector<bool> filled(churns.size(), false);
    bool busy = true;
    while (busy) {
      Step();
      busy = false;
      for (size_t i = 0; i < churns.size(); ++i) {
        const Unit& unit = *churns[i].first;
        const Churn& churn = *churns[i].second;
        const ChurnStats& s = churn.stats();
        busy = busy || !unit.Idle() || unit.Pending();
        if (!filled[i] && unit.model().live() == unit.num_levels()) {
          filled[i] = true;
          std::printf("  %s: %d levels live after %lld creations, stash %d, rejects %lld\n",
                      unit.name().c_str(), unit.model().live(), (long long)s.fill_creations,
                      unit.model().StashUsed(), (long long)s.rejects);
        }
        if (s.creations >= next_report[i] + kProgressCreations) {
          next_report[i] += kProgressCreations;
          std::printf("  %s: %lld creations, target %d, live %d, stash %d, rejects %lld\n",
                      unit.name().c_str(), (long long)s.creations, churn.target(),
                      unit.model().live(), unit.model().StashUsed(), (long long)s.rejects);
        }
      }
    }
    Run(2);
    for (const auto& c : churns) c.first->set_churn(nullptr);
  }

  // Reset every size; requests are offered throughout and must wait for init_done
  void Reset(int cycles, Unit& unit) {
    top_->rst_n = 0;
    small_->ResetState();
    full_->ResetState();
    old_->ResetState();
    for (int i = 0; i < cycles; ++i) Step();
    top_->rst_n = 1;
    Mix offer;
    offer.scan = 0;
    offer.walk = 100;
    offer.engine = 100;
    unit.set_mix(offer);
    int guard = 0;
    while (!*InitDone(unit)) {
      Step();
      if (++guard > 5000) {
        Fail("init_done never rose");
        break;
      }
    }
  }

 private:
  CData* InitDone(Unit& unit) {
    if (&unit == small_.get()) return &top_->small_init_done;
    if (&unit == full_.get()) return &top_->full_init_done;
    return &top_->old_init_done;
  }
  int Errors() const { return small_->errors() + full_->errors() + old_->errors() + bench_errors_; }

  VerilatedContext* context_;
  std::unique_ptr<Vbw_lvl_tb_top> top_;
  std::unique_ptr<bw_tb::Clock<Vbw_lvl_tb_top>> clock_;
  bw_tb::Watchdog watchdog_{kCaseWatchdogCycles};
  bw_tb::Tally tally_;
  std::unique_ptr<Unit> small_;
  std::unique_ptr<Unit> full_;
  std::unique_ptr<Unit> old_;
  uint64_t cycle_ = 0;
  int bench_errors_ = 0;
  bool assertion_seen_ = false;
};

// Read every way and stash location of a unit and expect cleared entries
void SweepAll(Bench& bench, Unit& unit) {
  for (int table = 0; table < lvl::kTables; ++table) {
    for (int bucket = 0; bucket < unit.model().buckets(); ++bucket) {
      for (int way = 0; way < lvl::kWays; ++way) {
        unit.QueueRead(lvl::Model::WayLocation(table, bucket, way));
      }
    }
  }
  for (int i = 0; i < lvl::kStash; ++i) unit.QueueRead(lvl::Model::StashLocation(i));
  bench.Drain(unit);
}

void Empty(Bench& bench, Unit& unit) {
  unit.QueueRemoveAll();
  bench.Drain(unit);
  if (unit.model().live() != 0) bench.Fail("table not empty after removing every level");
}

void Require(Bench& bench, bool condition, const std::string& what) {
  if (!condition) bench.Fail("not covered: " + what);
}

// Print what a churn measured
void ReportChurn(const Unit& unit, const Churn& churn) {
  const ChurnStats& s = churn.stats();
  int64_t stash_sum = 0;
  for (int used = 0; used <= lvl::kStash; ++used) stash_sum += s.stash_seen[used] * used;
  std::printf("  %s: %lld creations after a fill of %lld, %lld removals, %lld probes\n",
              unit.name().c_str(), (long long)s.creations, (long long)s.fill_creations,
              (long long)s.removals, (long long)s.probes);
  std::printf("  %s: live count %d to %d while churning, %lld creations reached %d\n",
              unit.name().c_str(), s.min_live, s.max_live, (long long)s.creations_to_limit,
              unit.num_levels());
  std::printf("  %s: %lld probes with every level live, %lld creations placed in the stash\n",
              unit.name().c_str(), (long long)s.limit_probes, (long long)s.stash_creates);
  std::printf("  %s: %lld creations beside a live level of the other side\n", unit.name().c_str(),
              (long long)s.paired);
  std::printf("  %s: stash peak %d, mean %.3f, probes seen at 0..8 entries:", unit.name().c_str(),
              s.peak_stash, s.probes ? static_cast<double>(stash_sum) / s.probes : 0.0);
  for (int used = 0; used <= lvl::kStash; ++used) {
    std::printf(" %lld", (long long)s.stash_seen[used]);
  }
  std::printf("\n");
  const int64_t attempts = s.fill_creations + s.creations + s.rejects;
  std::printf("  %s: capacity rejects %lld by the design, %lld by the reference, %.3f%% of tries",
              unit.name().c_str(), (long long)s.rejects, (long long)s.model_rejects,
              attempts ? 100.0 * static_cast<double>(s.rejects) / attempts : 0.0);
  if (s.rejects > 0) std::printf(" (one in %lld)", (long long)(attempts / s.rejects));
  std::printf("\n");

  // Bucket loads at the end of the run
  const lvl::Model& model = unit.model();
  int64_t load_seen[lvl::kWays + 1] = {};
  for (int table = 0; table < lvl::kTables; ++table) {
    for (int bucket = 0; bucket < model.buckets(); ++bucket) {
      int load = 0;
      for (int way = 0; way < lvl::kWays; ++way) {
        load += lvl::RawValid(model.Read(lvl::Model::WayLocation(table, bucket, way))) ? 1 : 0;
      }
      ++load_seen[load];
    }
  }
  std::printf("  %s: buckets holding 0..4 levels at the end:", unit.name().c_str());
  for (int load = 0; load <= lvl::kWays; ++load) std::printf(" %lld", (long long)load_seen[load]);
  const int all_buckets = lvl::kTables * model.buckets();
  std::printf(" (%.2f%% full)\n", 100.0 * static_cast<double>(load_seen[lvl::kWays]) / all_buckets);
}

// Coverage every churn must reach, and its rejects against the reference
void RequireChurn(Unit& unit, const Churn& churn) {
  const ChurnStats& s = churn.stats();
  const auto require = [&unit](bool condition, const char* what) {
    if (!condition) unit.Error(std::string("not covered: ") + what);
  };
  require(s.creations >= kChurnCreations, "churn creations");
  require(s.fill_creations >= unit.num_levels(), "fill to the level limit");
  require(s.creations_to_limit > s.creations / 10, "churn at exactly the level limit");
  require(s.min_live < unit.num_levels() - 1, "churn below the level limit");
  require(s.limit_probes > 0, "probe with every level live");
  require(s.paired * 5 > s.creations, "both sides of a price live together");
  if (s.rejects != s.model_rejects) unit.Error("capacity rejects differ from the reference");
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  // Take a longer churn for measurements outside CI
  int churn_creations = kChurnCreations;
  const char* churn_arg = context->commandArgsPlusMatch("churn=");
  if (churn_arg && *churn_arg) {
    churn_creations = std::max(kChurnCreations,
                               std::stoi(std::string(churn_arg).substr(std::string("+churn=").size())));
  }
  std::printf("bw_lvl testbench, seed %llu, %d churn creations\n", (unsigned long long)seed,
              churn_creations);

  Bench bench(context.get(), seed);
  bench.set_watchdog(std::max<uint64_t>(kCaseWatchdogCycles,
                                        kWatchdogCyclesPerCreation * churn_creations));
  Unit& small = bench.small();
  Unit& full = bench.full();
  Unit& old = bench.old();
  try {
    bench.RunCase("reference CRC check values", [&] {
      const uint8_t text[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
      if (lvl::Crc32(text, 9, lvl::kPolyIeee) != 0xCBF43926u) bench.Fail("CRC-32 check value");
      if (lvl::Crc32(text, 9, lvl::kPolyCastagnoli) != 0xE3069283u) bench.Fail("CRC-32C check value");
    });

    small.set_active(true);
    bench.RunCase("small: reset clears every entry", [&] {
      bench.Reset(5, small);
      bench.Drain(small);
      SweepAll(bench, small);
    });

    bench.RunCase("small: random mix on all ports", [&] {
      small.coverage().Clear();
      small.SetSpan(4, 48);
      Mix mix;
      small.set_mix(mix);
      bench.Run(30000);
      bench.Drain(small);
      Require(bench, small.coverage().hazards > 0, "lookup right after a write");
      Require(bench, small.coverage().both_sides > 0, "probe finding both sides");
      Require(bench, small.coverage().engine_waits > 0, "engine waiting for priority");
      Require(bench, small.coverage().walker_waits > 0, "walker waiting for priority");
      Require(bench, small.coverage().low_walker_waits > 0, "walker with heads in hand waiting for the engine");
      Require(bench, small.coverage().low_walker_grants > 0, "walker with heads in hand granted");
      Require(bench, small.coverage().engine_behind_low_walker > 0,
              "engine waiting a cycle behind a walker with heads in hand");
      Require(bench, small.coverage().engine_urgent_first > 0, "urgent engine ahead of a walker short of heads");
    });

    bench.RunCase("small: buckets and stash fill, no room", [&] {
      Empty(bench, small);
      small.coverage().Clear();
      small.SetHotSpan(3);
      Mix mix;
      mix.hot_keys = true;
      mix.create = 70;
      mix.remove = 5;
      mix.update = 5;
      small.set_mix(mix);
      bench.Run(6000);
      mix.create = 20;
      mix.remove = 50;
      small.set_mix(mix);
      bench.Run(6000);
      bench.Drain(small);
      Require(bench, small.coverage().stash_creates > 0, "level placed in the stash");
      Require(bench, small.coverage().room_denials > 0, "no free slot");
    });

    bench.RunCase("small: level limit", [&] {
      Empty(bench, small);
      small.coverage().Clear();
      small.SetSpan(16, 64);
      Mix mix;
      mix.create = 80;
      mix.remove = 3;
      mix.io = 0;
      small.set_mix(mix);
      int guard = 0;
      while (small.model().live() < small.model().num_levels() && ++guard < 50000) bench.Step();
      bench.Run(1000);
      bench.Drain(small);
      Require(bench, small.model().live() == small.model().num_levels(), "table at the level limit");
      Require(bench, small.coverage().limit_denials > 0, "free_valid low at the limit");
    });

    bench.RunCase("small: back-to-back on one entry", [&] {
      Empty(bench, small);
      small.coverage().Clear();
      small.SetSpan(1, 2);
      Mix mix;
      mix.scan = 30;
      mix.engine = 100;
      small.set_mix(mix);
      bench.Run(4000);
      bench.Drain(small);
      Require(bench, small.coverage().hazards > 20, "lookups right after writes");
    });

    bench.RunCase("small: IO levels beside regular ones at one tick", [&] {
      Empty(bench, small);
      small.coverage().Clear();
      small.SetSpan(2, 8);
      Mix mix;
      mix.io = 50;
      mix.read = 20;
      small.set_mix(mix);
      bench.Run(20000);
      bench.Drain(small);
      Require(bench, small.coverage().both_classes > 0, "probe finding a regular and an IO level of one side");
      Require(bench, small.coverage().shared_creates > 0, "level created beside the other class's level");
      Require(bench, small.coverage().shared_removals > 0, "level removed beside the other class's level");
      Require(bench, small.coverage().walk_siblings > 0, "walker lookup with a live level of the other class");
      Require(bench, small.coverage().read_siblings > 0, "read finding the level of the other class");
    });

    bench.RunCase("small: scan every cycle", [&] {
      small.SetSpan(4, 48);
      Mix mix;
      mix.scan = 100;
      small.set_mix(mix);
      bench.Run(300);
      bench.Drain(small);
    });

    bench.RunCase("small: reset in mid-traffic", [&] {
      small.SetSpan(4, 48);
      Mix mix;
      small.set_mix(mix);
      bench.Run(3000);
      bench.Reset(3, small);
      small.set_mix(mix);
      bench.Run(3000);
      bench.Drain(small);
      SweepAll(bench, small);
      bench.Reset(1, small);
      bench.Drain(small);
      SweepAll(bench, small);
    });
    small.set_active(false);

    full.set_active(true);
    bench.RunCase("full: reset clears every entry", [&] {
      bench.Reset(5, full);
      bench.Drain(full);
      SweepAll(bench, full);
    });

    bench.RunCase("full: random mix on all ports", [&] {
      full.coverage().Clear();
      full.SetSpan(128, 256);
      Mix mix;
      full.set_mix(mix);
      bench.Run(20000);
      full.SetSpan(4, 8);
      bench.Run(5000);
      bench.Drain(full);
      Require(bench, full.coverage().hazards > 0, "lookup right after a write");
    });

    bench.RunCase("full: level limit", [&] {
      full.coverage().Clear();
      full.SetSpan(128, 1024);
      Mix mix;
      mix.scan = 5;
      mix.walk = 5;
      mix.engine = 100;
      mix.probe = 10;
      mix.create = 85;
      mix.update = 2;
      mix.remove = 1;
      mix.read = 2;
      mix.io = 0;
      full.set_mix(mix);
      int guard = 0;
      while (full.model().live() < full.model().num_levels() && ++guard < 200000) bench.Step();
      bench.Run(2000);
      bench.Drain(full);
      Require(bench, full.model().live() == full.model().num_levels(), "table at the level limit");
      Require(bench, full.coverage().limit_denials > 0, "free_valid low at the limit");
    });

    // Every price level holds a regular and an IO level, half of them created IO first:
    // 128 instruments with buys at band indices 992 to 1023 and sells at 1024 to 1055
    bench.RunCase("full: 8,192 price levels with a regular and an IO level each", [&] {
      Empty(bench, full);
      full.coverage().Clear();
      Mix quiet;
      quiet.new_requests = false;
      full.set_mix(quiet);
      int price_levels = 0;
      for (int instrument = 0; instrument < 128; ++instrument) {
        for (int tick = 992; tick < 1056; ++tick) {
          const int side = tick >= 1024 ? 1 : 0;
          const bool io_first = ((instrument + tick) & 1) != 0;
          full.QueueProbe(instrument, tick);
          full.QueueCreate(instrument, tick, side, io_first);
          full.QueueProbe(instrument, tick);
          full.QueueCreate(instrument, tick, side, !io_first);
          ++price_levels;
        }
        bench.Drain(full);
      }
      std::printf("  %d price levels live in %d entries, stash %d\n", full.model().live(),
                  static_cast<int>(full.model().LiveLocations().size()), full.model().StashUsed());
      if (full.model().live() != price_levels) bench.Fail("price levels missing");
      if (static_cast<int>(full.model().LiveLocations().size()) != 2 * price_levels) {
        bench.Fail("levels missing");
      }
      // The next new price level finds a free entry and no room
      full.QueueProbe(5, 7);
      bench.Drain(full);
      Require(bench, full.coverage().shared_creates == price_levels, "second level of every price level");
      Require(bench, full.coverage().limit_denials > 0, "no room for a new price level with entries free");
      Empty(bench, full);
      Require(bench, full.coverage().shared_removals > 0, "removal beside the other class's level");
    });

    bench.RunCase("full: reset in mid-traffic", [&] {
      Mix mix;
      full.set_mix(mix);
      bench.Run(2000);
      bench.Reset(2, full);
      full.set_mix(mix);
      bench.Run(3000);
      bench.Drain(full);
    });

    // Churn both sizes in the same cycles. The full size must never refuse a slot below
    // the level limit, and the old size must refuse exactly where the reference does.
    old.set_active(true);
    Churn full_churn(&full.model(), churn_creations, seed * 5 + 1);
    Churn old_churn(&old.model(), churn_creations, seed * 5 + 2);
    bench.RunJointCases(
        {{"full: churn at the level limit", &full}, {"old size: churn at the level limit", &old}},
        [&] {
          bench.Reset(2, full);
          bench.Drain(full);
          bench.Drain(old);
          Empty(bench, full);
          Empty(bench, old);
          bench.RunChurns({{&full, &full_churn}, {&old, &old_churn}});
          ReportChurn(full, full_churn);
          ReportChurn(old, old_churn);
          RequireChurn(full, full_churn);
          RequireChurn(old, old_churn);
          if (full_churn.stats().rejects != 0) full.Error("capacity rejects below the level limit");
          if (old_churn.stats().model_rejects == 0) {
            old.Error("not covered: capacity rejects at the old size");
          }
        });
    full.set_active(false);
    old.set_active(false);
  } catch (const std::exception& e) {
    bench.Stop(e.what());
  }
  return bench.Finish();
}
