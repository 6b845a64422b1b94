// Level table testbench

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
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

using lvl::u128;

constexpr int kLatency = 3;
constexpr int kCmdProbe = 0;
constexpr int kCmdWrite = 1;
constexpr int kCmdRead = 2;
constexpr uint64_t kWatchdogCycles = 3000000;
constexpr int kSmallBuckets = 16;
constexpr int kSmallLevels = 120;
constexpr int kFullBuckets = 4096;
constexpr int kFullLevels = 8192;

struct WalkPorts {
  CData* req_valid;
  CData* req_ready;
  CData* req_instrument;
  CData* req_side;
  SData* req_tick;
  CData* rsp_valid;
  CData* rsp_found;
  SData* rsp_location;
  VlWide<4>* rsp_entry;
};

struct Ports {
  CData* init_done;
  CData* eng_req_valid;
  CData* eng_req_ready;
  CData* eng_req_cmd;
  CData* eng_req_instrument;
  SData* eng_req_tick;
  SData* eng_req_location;
  VlWide<4>* eng_req_entry;
  CData* eng_req_create;
  CData* eng_rsp_valid;
  CData* eng_rsp_buy_found;
  SData* eng_rsp_buy_location;
  VlWide<4>* eng_rsp_buy_entry;
  CData* eng_rsp_sell_found;
  SData* eng_rsp_sell_location;
  VlWide<4>* eng_rsp_sell_entry;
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
  WalkPorts walk[2];
  SData* levels_live;
  CData* stash_used;
};

#define LVL_WALK(p, top, pre, w, name)                  \
  p.walk[w].req_valid = &top->pre##_##name##_req_valid; \
  p.walk[w].req_ready = &top->pre##_##name##_req_ready; \
  p.walk[w].req_instrument = &top->pre##_##name##_req_instrument; \
  p.walk[w].req_side = &top->pre##_##name##_req_side;   \
  p.walk[w].req_tick = &top->pre##_##name##_req_tick;   \
  p.walk[w].rsp_valid = &top->pre##_##name##_rsp_valid; \
  p.walk[w].rsp_found = &top->pre##_##name##_rsp_found; \
  p.walk[w].rsp_location = &top->pre##_##name##_rsp_location; \
  p.walk[w].rsp_entry = &top->pre##_##name##_rsp_entry;

#define LVL_PORTS(p, top, pre)                                   \
  p.init_done = &top->pre##_init_done;                           \
  p.eng_req_valid = &top->pre##_eng_req_valid;                   \
  p.eng_req_ready = &top->pre##_eng_req_ready;                   \
  p.eng_req_cmd = &top->pre##_eng_req_cmd;                       \
  p.eng_req_instrument = &top->pre##_eng_req_instrument;         \
  p.eng_req_tick = &top->pre##_eng_req_tick;                     \
  p.eng_req_location = &top->pre##_eng_req_location;             \
  p.eng_req_entry = &top->pre##_eng_req_entry;                   \
  p.eng_req_create = &top->pre##_eng_req_create;                 \
  p.eng_rsp_valid = &top->pre##_eng_rsp_valid;                   \
  p.eng_rsp_buy_found = &top->pre##_eng_rsp_buy_found;           \
  p.eng_rsp_buy_location = &top->pre##_eng_rsp_buy_location;     \
  p.eng_rsp_buy_entry = &top->pre##_eng_rsp_buy_entry;           \
  p.eng_rsp_sell_found = &top->pre##_eng_rsp_sell_found;         \
  p.eng_rsp_sell_location = &top->pre##_eng_rsp_sell_location;   \
  p.eng_rsp_sell_entry = &top->pre##_eng_rsp_sell_entry;         \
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
};

struct Key {
  int instrument;
  int tick;
};

struct EngineExpect {
  uint64_t cycle;
  bool is_read;
  lvl::Found buy;
  lvl::Found sell;
  lvl::Slot slot;
  u128 raw;
};

struct LookupExpect {
  uint64_t cycle;
  lvl::Found buy;
  lvl::Found sell;
  int side;
};

// Events a phase must reach to count as covered
struct Coverage {
  int stash_creates = 0;
  int limit_denials = 0;
  int room_denials = 0;
  int hazards = 0;
  int engine_waits = 0;
  int walker_waits = 0;
  int both_sides = 0;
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
  Coverage& coverage() { return coverage_; }
  int errors() const { return errors_; }
  void set_mix(const Mix& mix) { mix_ = mix; }
  void set_active(bool active) { active_ = active; }
  bool Idle() const { return !engine_hold_ && !walk_hold_[0] && !walk_hold_[1] && script_.empty(); }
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
      }
      *p_.walk[w].req_valid = walk_hold_[w] ? 1 : 0;
    }
    if (!engine_hold_ && active_) {
      if (!script_.empty()) {
        engine_op_ = script_.front();
        script_.pop_front();
        engine_hold_ = true;
      } else if (mix_.new_requests && Chance(mix_.engine)) {
        engine_op_ = NewEngineOp();
        engine_hold_ = true;
      }
    }
    *p_.eng_req_valid = engine_hold_ ? 1 : 0;
    *p_.eng_req_cmd = engine_op_.cmd;
    *p_.eng_req_instrument = engine_op_.instrument;
    *p_.eng_req_tick = engine_op_.tick;
    *p_.eng_req_location = engine_op_.location;
    ToWide(engine_op_.entry, p_.eng_req_entry);
    *p_.eng_req_create = engine_op_.create ? 1 : 0;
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
    const bool scan = *p_.scan_req_valid;
    const bool wb = *p_.walk[0].req_valid;
    const bool ws = *p_.walk[1].req_valid;
    const bool exp_wb = init && !scan && !(ws && turn_sell_);
    const bool exp_ws = init && !scan && !(wb && !turn_sell_);
    const bool exp_eng = init && !scan && !wb && !ws;
    if (*p_.walk[0].req_ready != exp_wb) Error("walk_buy_req_ready breaks the port priority");
    if (*p_.walk[1].req_ready != exp_ws) Error("walk_sell_req_ready breaks the port priority");
    if (*p_.eng_req_ready != exp_eng) Error("eng_req_ready breaks the port priority");
    if (engine_hold_ && !*p_.eng_req_ready && init) ++coverage_.engine_waits;
    if ((wb && !*p_.walk[0].req_ready && init) || (ws && !*p_.walk[1].req_ready && init)) {
      ++coverage_.walker_waits;
    }

    if (scan) {
      const int i = *p_.scan_req_instrument;
      const int t = *p_.scan_req_tick;
      NoteLookup(i, t);
      scan_expect_.push_back({cycle + kLatency, model_.Lookup(i, t, 0), model_.Lookup(i, t, 1), 0});
    }
    for (int w = 0; w < 2; ++w) {
      if (*p_.walk[w].req_valid && *p_.walk[w].req_ready) {
        const int i = *p_.walk[w].req_instrument;
        const int t = *p_.walk[w].req_tick;
        const int side = *p_.walk[w].req_side;
        NoteLookup(i, t);
        walk_expect_[w].push_back(
            {cycle + kLatency, model_.Lookup(i, t, 0), model_.Lookup(i, t, 1), side});
        walk_hold_[w] = false;
        turn_sell_ = (w == 0);
      }
    }
    if (*p_.eng_req_valid && *p_.eng_req_ready) {
      engine_hold_ = false;
      EngineExpect e{cycle + kLatency, false, {}, {}, {}, 0};
      switch (engine_op_.cmd) {
        case kCmdProbe:
          NoteLookup(engine_op_.instrument, engine_op_.tick);
          e.buy = model_.Lookup(engine_op_.instrument, engine_op_.tick, 0);
          e.sell = model_.Lookup(engine_op_.instrument, engine_op_.tick, 1);
          e.slot = model_.FreeSlot(engine_op_.instrument, engine_op_.tick);
          if (e.buy.found && e.sell.found) ++coverage_.both_sides;
          if (!e.slot.valid && e.slot.no_room) ++coverage_.room_denials;
          if (!e.slot.valid && !e.slot.no_room) ++coverage_.limit_denials;
          engine_expect_.push_back(e);
          break;
        case kCmdRead:
          e.is_read = true;
          e.raw = model_.Read(engine_op_.location);
          engine_expect_.push_back(e);
          break;
        default:
          if (engine_op_.create && (engine_op_.location >> lvl::kLocStash & 1)) {
            ++coverage_.stash_creates;
          }
          model_.Write(engine_op_.location, engine_op_.entry, engine_op_.create);
          last_write_cycle_ = cycle;
          last_write_key_ = {lvl::RawInstrument(engine_op_.entry), lvl::RawTick(engine_op_.entry)};
          break;
      }
    }
  }

 private:
  bool Chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }

  Key PickKey() {
    const auto& keys = (mix_.hot_keys && !hot_keys_.empty()) ? hot_keys_ : keys_;
    return keys[rng_() % keys.size()];
  }

  void Error(const std::string& what) {
    ++errors_;
    if (errors_ < 20) {
      std::printf("  error %s cycle %llu: %s\n", name_.c_str(), (unsigned long long)cycle_,
                  what.c_str());
    }
  }

  void NoteLookup(int instrument, int tick) {
    if (last_write_cycle_ + 1 == cycle_ && last_write_key_.instrument == instrument &&
        last_write_key_.tick == tick) {
      ++coverage_.hazards;
    }
  }

  lvl::Level RandomPayload(int instrument, int tick, int side) {
    lvl::Level l;
    l.valid = true;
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
  bool PickLive(Key* key, int* side, lvl::Found* found) {
    for (int tries = 0; tries < 16; ++tries) {
      const Key k = PickKey();
      const int s = static_cast<int>(rng_() & 1);
      const lvl::Found f = model_.Lookup(k.instrument, k.tick, s);
      if (f.found) {
        *key = k;
        *side = s;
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
      const lvl::Slot slot = model_.FreeSlot(k.instrument, k.tick);
      if (model_.Lookup(k.instrument, k.tick, side).found || !slot.valid) {
        op.cmd = kCmdProbe;
        return op;
      }
      op.cmd = kCmdWrite;
      op.create = true;
      op.location = slot.location;
      op.entry = lvl::Pack(RandomPayload(k.instrument, k.tick, side));
      return op;
    }
    Key live_key{0, 0};
    int side = 0;
    lvl::Found found;
    const bool have_live = PickLive(&live_key, &side, &found);
    if ((pick -= mix_.update) < 0) {
      if (!have_live) return op;
      op.cmd = kCmdWrite;
      op.location = found.location;
      op.entry = lvl::Pack(RandomPayload(live_key.instrument, live_key.tick, side));
      return op;
    }
    if ((pick -= mix_.remove) < 0) {
      if (!have_live) return op;
      op.cmd = kCmdWrite;
      op.location = found.location;
      lvl::Level gone = RandomPayload(live_key.instrument, live_key.tick, side);
      gone.valid = false;
      op.entry = lvl::Pack(gone);
      return op;
    }
    op.cmd = kCmdRead;
    if (have_live && Chance(70)) {
      op.location = found.location;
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
      if (e.is_read) {
        if (FromWide(*p_.eng_rsp_read_entry) != e.raw) Error("read entry wrong");
      } else {
        CheckFound("probe buy", *p_.eng_rsp_buy_found, *p_.eng_rsp_buy_location,
                   FromWide(*p_.eng_rsp_buy_entry), e.buy);
        CheckFound("probe sell", *p_.eng_rsp_sell_found, *p_.eng_rsp_sell_location,
                   FromWide(*p_.eng_rsp_sell_entry), e.sell);
        if (*p_.eng_rsp_free_valid != e.slot.valid) Error("free_valid wrong");
        if (e.slot.valid && *p_.eng_rsp_free_location != e.slot.location) {
          Error("free_location breaks the placement rule");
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
      if (*p_.scan_rsp_buy_found != e.buy.found || *p_.scan_rsp_sell_found != e.sell.found) {
        Error("scan found flags wrong");
      }
      if (e.buy.found && (*p_.scan_rsp_buy_qty != lvl::RawQty(e.buy.entry) ||
                          *p_.scan_rsp_buy_head != lvl::RawHead(e.buy.entry))) {
        Error("scan buy quantity or head wrong");
      }
      if (e.sell.found && (*p_.scan_rsp_sell_qty != lvl::RawQty(e.sell.entry) ||
                           *p_.scan_rsp_sell_head != lvl::RawHead(e.sell.entry))) {
        Error("scan sell quantity or head wrong");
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
        CheckFound(w ? "walk sell" : "walk buy", *p_.walk[w].rsp_found, *p_.walk[w].rsp_location,
                   FromWide(*p_.walk[w].rsp_entry), e.side ? e.sell : e.buy);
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
    Ports small_ports;
    Ports full_ports;
    LVL_PORTS(small_ports, top_, small)
    LVL_PORTS(full_ports, top_, full)
    small_ = std::make_unique<Unit>("small", small_ports, kSmallBuckets, kSmallLevels, seed * 2 + 1);
    full_ = std::make_unique<Unit>("full", full_ports, kFullBuckets, kFullLevels, seed * 2 + 2);
    top_->rst_n = 0;
  }

  ~Bench() { top_->final(); }

  Unit& small() { return *small_; }
  Unit& full() { return *full_; }

  template <typename F>
  void RunCase(const std::string& name, F body) {
    const int before = Errors();
    std::printf("case %s\n", name.c_str());
    body();
    if (Errors() == before && !context_->gotError()) {
      ++passed_;
      std::printf("  pass %s at cycle %llu\n", name.c_str(), (unsigned long long)cycle_);
    } else {
      ++failed_;
      std::printf("  FAIL %s\n", name.c_str());
    }
  }

  void Fail(const std::string& what) {
    ++bench_errors_;
    std::printf("  error: %s\n", what.c_str());
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

  void Step() {
    const bool in_reset = !top_->rst_n;
    small_->Drive(in_reset);
    full_->Drive(in_reset);
    top_->clk = 0;
    top_->eval();
    if (!in_reset) {
      small_->Check(cycle_);
      full_->Check(cycle_);
    }
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    if (context_->gotError() && !assertion_seen_) {
      assertion_seen_ = true;
      Fail("assertion failed");
    }
    if (cycle_ > kWatchdogCycles) {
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

  // Reset both sizes; requests are offered throughout and must wait for init_done
  void Reset(int cycles, Unit& unit) {
    top_->rst_n = 0;
    small_->ResetState();
    full_->ResetState();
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
  CData* InitDone(Unit& unit) { return &unit == small_.get() ? &top_->small_init_done : &top_->full_init_done; }
  int Errors() const { return small_->errors() + full_->errors() + bench_errors_; }

  VerilatedContext* context_;
  std::unique_ptr<Vbw_lvl_tb_top> top_;
  std::unique_ptr<Unit> small_;
  std::unique_ptr<Unit> full_;
  uint64_t cycle_ = 0;
  int passed_ = 0;
  int failed_ = 0;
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

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  uint64_t seed = 1;
  const char* arg = context->commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = std::stoull(std::string(arg).substr(std::string("+seed=").size()));
  std::printf("bw_lvl testbench, seed %llu\n", (unsigned long long)seed);

  Bench bench(context.get(), seed);
  Unit& small = bench.small();
  Unit& full = bench.full();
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
      full.set_mix(mix);
      int guard = 0;
      while (full.model().live() < full.model().num_levels() && ++guard < 200000) bench.Step();
      bench.Run(2000);
      bench.Drain(full);
      Require(bench, full.model().live() == full.model().num_levels(), "table at the level limit");
      Require(bench, full.coverage().limit_denials > 0, "free_valid low at the limit");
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
  } catch (const std::exception& e) {
    std::printf("stopped: %s\n", e.what());
  }
  const int failed = bench.failed() + ((context->gotError() && bench.failed() == 0) ? 1 : 0);
  std::printf("%d passed, %d failed\n", bench.passed(), failed);
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  return failed > 0 ? 1 : 0;
}
