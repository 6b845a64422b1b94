// Occupancy bitmap testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vbw_bmp.h"
#include "Vbw_bmp__Dpi.h"
#include "bw_tb.h"

namespace {

// Bitmap RAM reads and writes, counted by the RAM tap
uint64_t ram_reads = 0;
uint64_t ram_writes = 0;

}  // namespace

void bw_bmp_ram_access(int write) {
  if (write) {
    ++ram_writes;
  } else {
    ++ram_reads;
  }
}

namespace {

constexpr int kInstruments = 128;
constexpr int kPlanes = 4;
constexpr int kTicks = 2048;
constexpr int kRows = 32;
constexpr int kRowBits = 64;
constexpr int kScanLatency = 2;
constexpr int kSummaryLatency = 1;
constexpr int kWalkBound = 12;
constexpr int kHeldLatency = 2;
constexpr uint64_t kRegularBound = 8;
constexpr int kEngineBound = 400;
constexpr uint64_t kWatchdogCycles = 2000000;

// Reference bitmap of every instrument and plane (2 * class + side)
class Model {
 public:
  Model() { Reset(); }
  void Reset() { bits_.assign(kInstruments * kPlanes * kTicks, 0); }
  bool Get(int instrument, int plane, int tick) const { return bits_[Index(instrument, plane, tick)]; }
  void Set(int instrument, int plane, int tick, bool value) {
    bits_[Index(instrument, plane, tick)] = value ? 1 : 0;
  }
  uint64_t Word(int instrument, int plane, int row) const {
    uint64_t word = 0;
    for (int k = 0; k < kRowBits; ++k) {
      if (Get(instrument, plane, row * kRowBits + k)) word |= 1ull << k;
    }
    return word;
  }
  uint32_t Summary(int instrument, int plane) const {
    uint32_t summary = 0;
    for (int r = 0; r < kRows; ++r) {
      if (Word(instrument, plane, r)) summary |= 1u << r;
    }
    return summary;
  }
  // Ticks of a row with a bit in any plane, as the scan walks them
  uint64_t Union(int instrument, int row) const {
    uint64_t word = 0;
    for (int p = 0; p < kPlanes; ++p) word |= Word(instrument, p, row);
    return word;
  }
  // Brute-force nearest set bit of one plane at or beyond the start tick
  bool Search(int instrument, int plane, int tick, bool down, int* found) const {
    for (int t = tick; t >= 0 && t < kTicks; t += down ? -1 : 1) {
      if (Get(instrument, plane, t)) {
        *found = t;
        return true;
      }
    }
    return false;
  }
  int Count() const {
    int count = 0;
    for (auto b : bits_) count += b;
    return count;
  }

 private:
  static int Index(int instrument, int plane, int tick) { return (instrument * kPlanes + plane) * kTicks + tick; }
  std::vector<uint8_t> bits_;
};

struct Mix {
  int scan = 15;
  int walk = 20;
  int engine = 70;
  int set = 60;
  int same_row = 60;
  int instruments = 3;
  int rows = 8;
  int chain = 0;
  int io = 0;
  // Continue from a found tick in the cycle of its answer, as the allocation walker does
  int follow = 0;
  // Clear a found tick a few cycles after its answer, as the export does
  int clear_found = 0;
  // Place a random change within two rows of a walker's last answer, in its plane
  int near_walk = 0;
  bool new_requests = true;
};

struct ScanExpect {
  uint64_t cycle;
  uint64_t words[kPlanes];
  uint64_t all;
};

struct SummaryExpect {
  uint64_t cycle;
  uint32_t sums[kPlanes];
};

struct WalkExpect {
  int budget;
  bool found;
  int tick;
  int instrument;
  int plane;
  int start;
  bool down;
  uint64_t issued = 0;
};

// What the walker answered to the last search, and how long it took
struct LastWalkView {
  bool found;
  int tick;
  uint64_t cycles;
};

// A change the case orders
struct BitChange {
  int plane;
  int tick;
  bool set;
};

// A search the case orders, in place of a random one
struct WalkOrder {
  int instrument;
  int plane;
  int tick;
  bool down;
};

struct Coverage {
  int follows = 0;
  int found_clears = 0;
  int hits_found = 0;
  int misses = 0;
  int next_row_found = 0;
  int forwarded_scans = 0;
  int forwarded_walks = 0;
  int engine_waits = 0;
  int changes_during_search = 0;
  int quick_answers = 0;
  int searches = 0;
  uint64_t search_cycles = 0;
  uint64_t slowest_search = 0;
  int io_searches = 0;
  int io_changes = 0;
  int other_plane_changes = 0;
  int changes_beside_search = 0;
  int mixed_rows = 0;
  void Clear() { *this = Coverage(); }
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : context_(context), rng_(seed) {
    dut_ = std::make_unique<Vbw_bmp>(context_);
    clock_ = std::make_unique<bw_tb::Clock<Vbw_bmp>>(dut_.get(), context_);
    dut_->rst_n = 0;
    for (int r = 0; r < kRows; ++r) row_pool_.push_back(r);
  }
  ~Bench() { dut_->final(); }

  Model& model() { return model_; }
  Coverage& coverage() { return coverage_; }
  void set_mix(const Mix& mix) {
    mix_ = mix;
    std::shuffle(row_pool_.begin(), row_pool_.end(), rng_);
  }

  template <typename F>
  void RunCase(const std::string& name, F body) {
    const int before = errors_;
    std::printf("case %s\n", name.c_str());
    body();
    tally_.Record(name, errors_ == before && !context_->gotError());
  }

  int Finish() { return tally_.Finish(context_); }
  void Stop(const std::string& why) { tally_.Record("stopped: " + why, false); }

  void Error(const std::string& what) {
    ++errors_;
    if (errors_ < 20) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
  }

  void Run(int cycles) {
    for (int i = 0; i < cycles; ++i) Step();
  }

  void Drain() {
    const bool saved = mix_.new_requests;
    mix_.new_requests = false;
    int guard = 0;
    while (engine_hold_ || walk_hold_[0] || walk_hold_[1] || !walk_expect_[0].empty() ||
           !walk_expect_[1].empty() || !scan_expect_.empty() || !script_.empty() || !found_clears_.empty()) {
      Step();
      if (++guard > 100000) {
        Error("requests never drained");
        break;
      }
    }
    Run(3);
    mix_.new_requests = saved;
  }

  // Hold reset, then offer requests that must wait for init_done
  void Reset(int cycles) {
    dut_->rst_n = 0;
    model_.Reset();
    scan_expect_.clear();
    summary_expect_.clear();
    walk_expect_[0].clear();
    walk_expect_[1].clear();
    walk_orders_[0].clear();
    walk_orders_[1].clear();
    change_list_.clear();
    found_clears_.clear();
    engine_hold_ = false;
    walk_hold_[0] = walk_hold_[1] = false;
    script_.clear();
    for (int i = 0; i < cycles; ++i) Step();
    dut_->rst_n = 1;
    int guard = 0;
    offer_during_init_ = true;
    while (true) {
      Step();
      if (dut_->init_done) break;
      if (++guard > 100) {
        Error("init_done never rose");
        break;
      }
    }
    offer_during_init_ = false;
  }

  // Check every row word and summary against the reference
  void SweepAll(int instruments) {
    for (int i = 0; i < instruments; ++i) {
      for (int r = 0; r < kRows; ++r) script_.push_back({i, r});
    }
    Drain();
  }

  // Clear every set bit through the engine port
  void ClearAll() {
    Mix saved = mix_;
    Mix quiet;
    quiet.new_requests = false;
    mix_ = quiet;
    for (int i = 0; i < kInstruments; ++i) {
      for (int p = 0; p < kPlanes; ++p) {
        for (int t = 0; t < kTicks; ++t) {
          if (model_.Get(i, p, t)) change_list_.push_back({i, p, t, false});
        }
      }
    }
    Drain();
    while (!change_list_.empty()) Step();
    Drain();
    mix_ = saved;
    if (model_.Count() != 0) Error("bitmap not empty after clearing every bit");
  }

  // Set or clear a list of bits through the engine port, in order, with nothing else running
  void Apply(const std::vector<std::pair<int, int>>& bits, int instrument, bool set) {
    std::vector<BitChange> changes;
    for (const auto& b : bits) changes.push_back({b.first, b.second, set});
    ApplyChanges(changes, instrument);
  }

  // The same with a set or a clear given for each bit
  void ApplyChanges(const std::vector<BitChange>& changes, int instrument) {
    Mix saved = mix_;
    Mix quiet;
    quiet.new_requests = false;
    mix_ = quiet;
    Drain();
    for (const BitChange& c : changes) change_list_.push_back({instrument, c.plane, c.tick, c.set});
    while (!change_list_.empty() || engine_hold_) Step();
    Run(3);
    mix_ = saved;
  }

  // Run ordered searches one after another on one walker, each started as soon as the
  // walker is free, and check each against the reference
  void Walk(int walker, const std::vector<WalkOrder>& orders) {
    Mix saved = mix_;
    Mix quiet;
    quiet.new_requests = false;
    mix_ = quiet;
    Drain();
    for (const WalkOrder& o : orders) walk_orders_[walker].push_back(o);
    int guard = 0;
    while (!walk_orders_[walker].empty() || walk_hold_[walker] || !walk_expect_[walker].empty()) {
      Step();
      if (++guard > 100000) {
        Error("ordered searches never finished");
        break;
      }
    }
    mix_ = saved;
  }

  // Offer one engine change alone, then one search in the cycle after the change is accepted
  void ChangeThenWalk(int walker, int instrument, int plane, int tick, bool set, const WalkOrder& order) {
    Mix saved = mix_;
    Mix quiet;
    quiet.new_requests = false;
    mix_ = quiet;
    change_list_.push_back({instrument, plane, tick, set});
    int guard = 0;
    while (!change_list_.empty() || engine_hold_) {
      Step();
      if (++guard > 1000) {
        Error("engine change never accepted");
        break;
      }
    }
    walk_orders_[walker].push_back(order);
    guard = 0;
    while (!walk_orders_[walker].empty() || walk_hold_[walker] || !walk_expect_[walker].empty()) {
      Step();
      if (++guard > 1000) {
        Error("search after the change never finished");
        break;
      }
    }
    mix_ = saved;
  }

  // Offer one engine change alone, then one scan row read in the cycle after the change is
  // accepted
  void ChangeThenScan(int instrument, int plane, int tick, bool set, int scan_instrument, int scan_row) {
    Mix saved = mix_;
    Mix quiet;
    quiet.new_requests = false;
    mix_ = quiet;
    change_list_.push_back({instrument, plane, tick, set});
    int guard = 0;
    while (!change_list_.empty() || engine_hold_) {
      Step();
      if (++guard > 1000) {
        Error("engine change never accepted");
        break;
      }
    }
    script_.push_back({scan_instrument, scan_row});
    Drain();
    mix_ = saved;
  }

  // Search from a start tick, then continue from each tick found in the cycle of its
  // response, as the allocation walker does, until a search finds nothing or a set
  // number of answers is seen. Returns the average cycles between answers after the first.
  double Chase(int walker, const WalkOrder& start, int levels) {
    Mix saved = mix_;
    Mix quiet;
    quiet.new_requests = false;
    mix_ = quiet;
    Drain();
    chase_walker_ = walker;
    chase_left_ = levels;
    chase_answers_ = 0;
    walk_orders_[walker].push_back(start);
    int guard = 0;
    while (chase_left_ > 0 || !walk_orders_[walker].empty() || walk_hold_[walker] || !walk_expect_[walker].empty()) {
      Step();
      if (++guard > 100000) {
        Error("chase never finished");
        break;
      }
    }
    chase_walker_ = -1;
    const int answers = chase_answers_;
    chase_answers_ = 0;
    mix_ = saved;
    if (answers < 2) return 0.0;
    return double(chase_last_ - chase_first_) / (answers - 1);
  }

  // Chase as above while the engine clears each found tick a set number of cycles after its
  // answer, as the export frees a level. Gives the cycles a level between the first and the
  // last answer, and over the middle 80% of the clears accepted, as the export rate is read.
  struct ChaseRate {
    double answers;
    double clears;
  };
  ChaseRate ChaseClearing(int walker, const WalkOrder& start, int levels, int delay) {
    clear_delay_ = delay;
    clear_cycles_.clear();
    ChaseRate rate{Chase(walker, start, levels), 0.0};
    int guard = 0;
    while (!found_clears_.empty() || engine_hold_) {
      Step();
      if (++guard > 100000) {
        Error("clears of the found ticks never finished");
        break;
      }
    }
    clear_delay_ = -1;
    const size_t first = clear_cycles_.size() / 10;
    const size_t last = clear_cycles_.size() - 1 - clear_cycles_.size() / 10;
    if (last > first) rate.clears = double(clear_cycles_[last] - clear_cycles_[first]) / (last - first);
    return rate;
  }

  const LastWalkView& last_walk(int w) const { return last_view_[w]; }

  void Step() {
    const bool in_reset = !dut_->rst_n;
    Drive(in_reset);
    clock_->Fall();
    if (!in_reset) Check();
    clock_->Rise();
    ++cycle_;
    if (context_->gotError() && !assertion_seen_) {
      assertion_seen_ = true;
      Error("assertion failed");
    }
    if (watchdog_.Expired(cycle_)) {
      Error("watchdog expired");
      throw std::runtime_error("watchdog");
    }
  }

 private:
  struct Change {
    int instrument;
    int plane;
    int tick;
    bool set;
  };
  struct RowRead {
    int instrument;
    int row;
  };
  struct DueChange {
    uint64_t due;
    Change change;
  };
  struct LastWalk {
    bool found;
    int instrument;
    int plane;
    int tick;
    bool down;
  };

  bool Chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }
  int Instrument() { return static_cast<int>(rng_() % mix_.instruments); }
  int Row() { return row_pool_[rng_() % mix_.rows]; }
  int Tick() { return Row() * kRowBits + static_cast<int>(rng_() % kRowBits); }
  int Class() { return Chance(mix_.io) ? 1 : 0; }

  void Drive(bool in_reset) {
    const bool init = dut_->init_done && !in_reset;
    dut_->scan_sum_instrument = Instrument();
    dut_->scan_req_valid = 0;
    dut_->scan_req_low = 0;
    if (init && !script_.empty()) {
      dut_->scan_req_valid = 1;
      dut_->scan_req_instrument = script_.front().instrument;
      dut_->scan_req_row = script_.front().row;
      dut_->scan_sum_instrument = script_.front().instrument;
      script_.pop_front();
    } else if (init && mix_.new_requests && Chance(mix_.scan)) {
      dut_->scan_req_valid = 1;
      if (Chance(50)) {
        dut_->scan_req_instrument = last_change_.instrument;
        dut_->scan_req_row = last_change_.tick / kRowBits;
      } else {
        dut_->scan_req_instrument = Instrument();
        dut_->scan_req_row = Row();
      }
    }
    for (int w = 0; w < 2; ++w) {
      const bool rsp_now = w ? dut_->walk_sell_rsp_valid : dut_->walk_buy_rsp_valid;
      if (w == chase_walker_ && chase_left_ > 0 && !walk_hold_[w] && walk_expect_[w].size() == 1 && rsp_now) {
        // Continue from the tick answered in this cycle
        const bool found = w ? dut_->walk_sell_rsp_found : dut_->walk_buy_rsp_found;
        const int tick = w ? dut_->walk_sell_rsp_tick : dut_->walk_buy_rsp_tick;
        const WalkExpect& e = walk_expect_[w].front();
        const int after = e.down ? tick - 1 : tick + 1;
        --chase_left_;
        if (chase_answers_++ == 0) chase_first_ = cycle_;
        chase_last_ = cycle_;
        if (found && chase_left_ > 0 && after >= 0 && after < kTicks) {
          walk_hold_[w] = true;
          SetWalk(w, e.instrument, e.plane, after, e.down);
        } else {
          chase_left_ = 0;
        }
      } else if (init && mix_.new_requests && mix_.follow > 0 && !walk_hold_[w] && walk_expect_[w].size() == 1 &&
                 rsp_now && Chance(mix_.follow)) {
        // Continue from the tick answered in this cycle
        const bool found = w ? dut_->walk_sell_rsp_found : dut_->walk_buy_rsp_found;
        const int tick = w ? dut_->walk_sell_rsp_tick : dut_->walk_buy_rsp_tick;
        const WalkExpect& e = walk_expect_[w].front();
        const int after = e.down ? tick - 1 : tick + 1;
        if (found && after >= 0 && after < kTicks) {
          walk_hold_[w] = true;
          SetWalk(w, e.instrument, e.plane, after, e.down);
          ++coverage_.follows;
        }
      } else if (!walk_hold_[w] && walk_expect_[w].empty() && init && !walk_orders_[w].empty()) {
        const WalkOrder o = walk_orders_[w].front();
        walk_orders_[w].pop_front();
        walk_hold_[w] = true;
        SetWalk(w, o.instrument, o.plane, o.tick, o.down);
      } else if (!walk_hold_[w] && walk_expect_[w].empty() &&
                 ((mix_.new_requests && Chance(mix_.walk)) || offer_during_init_)) {
        walk_hold_[w] = true;
        // Continue past the last bit found, as an allocation walker does
        const LastWalk& last = last_walk_[w];
        const int after = last.down ? last.tick - 1 : last.tick + 1;
        if (last.found && after >= 0 && after < kTicks && Chance(mix_.chain)) {
          SetWalk(w, last.instrument, last.plane, after, last.down);
          WalkValid(w, true);
          continue;
        }
        const bool near_change = Chance(40);
        int instrument = near_change ? last_change_.instrument : Instrument();
        int plane = 2 * Class() + (Chance(80) ? w : 1 - w);
        if (near_change) plane = last_change_.plane;
        int tick = near_change ? last_change_.tick : (Chance(50) ? Tick() : static_cast<int>(rng_() % kTicks));
        if (Chance(5)) tick = Chance(50) ? 0 : kTicks - 1;
        SetWalk(w, instrument, plane, tick, Chance(50));
      }
      WalkValid(w, walk_hold_[w]);
    }
    if (!engine_hold_) {
      if (!change_list_.empty()) {
        engine_change_ = change_list_.front();
        engine_set_ = engine_change_.set;
        change_list_.pop_front();
        engine_hold_ = true;
        engine_since_ = cycle_;
      } else if (init && !found_clears_.empty() && found_clears_.front().due <= cycle_) {
        engine_change_ = found_clears_.front().change;
        engine_set_ = false;
        found_clears_.pop_front();
        engine_hold_ = true;
        engine_since_ = cycle_;
        ++coverage_.found_clears;
      } else if ((mix_.new_requests && Chance(mix_.engine)) || offer_during_init_) {
        Change c;
        const LastWalk& near = last_walk_[rng_() & 1];
        if (near.found && Chance(mix_.near_walk)) {
          // Within two rows of a walker's last answer, in its plane
          const int row = near.tick / kRowBits + static_cast<int>(rng_() % 5) - 2;
          c = {near.instrument, near.plane,
               std::min(kRows - 1, std::max(0, row)) * kRowBits + static_cast<int>(rng_() % kRowBits), false};
        } else if (Chance(mix_.same_row)) {
          // Another plane of the row just changed, or the same one
          c = last_change_;
          c.plane = 2 * Class() + static_cast<int>(rng_() & 1);
          c.tick = (c.tick / kRowBits) * kRowBits + static_cast<int>(rng_() % kRowBits);
        } else {
          c = {Instrument(), 2 * Class() + static_cast<int>(rng_() & 1), Tick(), false};
        }
        engine_change_ = c;
        engine_set_ = Chance(mix_.set);
        engine_hold_ = true;
        engine_since_ = cycle_;
      }
    }
    dut_->eng_req_valid = engine_hold_ ? 1 : 0;
    dut_->eng_req_set = engine_set_ ? 1 : 0;
    dut_->eng_req_instrument = engine_change_.instrument;
    dut_->eng_req_side = engine_change_.plane & 1;
    dut_->eng_req_io = engine_change_.plane >> 1;
    dut_->eng_req_tick = engine_change_.tick;
  }

  void SetWalk(int w, int instrument, int plane, int tick, bool down) {
    if (w == 0) {
      dut_->walk_buy_req_instrument = instrument;
      dut_->walk_buy_req_side = plane & 1;
      dut_->walk_buy_req_io = plane >> 1;
      dut_->walk_buy_req_tick = tick;
      dut_->walk_buy_req_down = down;
    } else {
      dut_->walk_sell_req_instrument = instrument;
      dut_->walk_sell_req_side = plane & 1;
      dut_->walk_sell_req_io = plane >> 1;
      dut_->walk_sell_req_tick = tick;
      dut_->walk_sell_req_down = down;
    }
  }

  void WalkValid(int w, bool valid) {
    if (w == 0) dut_->walk_buy_req_valid = valid;
    else dut_->walk_sell_req_valid = valid;
  }

  void Check() {
    const bool init = dut_->init_done;

    // Summary port, one cycle, each plane and their union
    if (!summary_expect_.empty() && summary_expect_.front().cycle == cycle_) {
      const SummaryExpect& e = summary_expect_.front();
      const uint32_t seen[kPlanes] = {dut_->scan_sum_buy, dut_->scan_sum_sell, dut_->scan_sum_buy_io,
                                      dut_->scan_sum_sell_io};
      for (int p = 0; p < kPlanes; ++p) {
        if (seen[p] != e.sums[p]) Error("summary of plane " + std::to_string(p) + " differs from the reference");
      }
      if ((seen[0] | seen[1] | seen[2] | seen[3]) != (e.sums[0] | e.sums[1] | e.sums[2] | e.sums[3])) {
        Error("union of the summaries differs from the reference");
      }
      summary_expect_.pop_front();
    }
    if (init) {
      const int i = dut_->scan_sum_instrument;
      SummaryExpect e{cycle_ + kSummaryLatency, {}};
      for (int p = 0; p < kPlanes; ++p) e.sums[p] = model_.Summary(i, p);
      summary_expect_.push_back(e);
    }

    // Scan row port, exactly two cycles
    const bool scan_due = !scan_expect_.empty() && scan_expect_.front().cycle == cycle_;
    if (dut_->scan_rsp_valid != scan_due) {
      Error(dut_->scan_rsp_valid ? "scan response not expected" : "scan response missing");
    }
    if (scan_due) {
      const ScanExpect& e = scan_expect_.front();
      const uint64_t seen[kPlanes] = {dut_->scan_rsp_buy_word, dut_->scan_rsp_sell_word, dut_->scan_rsp_buy_io_word,
                                      dut_->scan_rsp_sell_io_word};
      if (dut_->scan_rsp_valid) {
        for (int p = 0; p < kPlanes; ++p) {
          if (seen[p] != e.words[p]) Error("scan word of plane " + std::to_string(p) + " differs from the reference");
        }
        if ((seen[0] | seen[1] | seen[2] | seen[3]) != e.all) Error("union of the scan words differs from the reference");
      }
      scan_expect_.pop_front();
    }

    // Walker responses in order, within the bound
    const bool rsp_valid[2] = {static_cast<bool>(dut_->walk_buy_rsp_valid),
                               static_cast<bool>(dut_->walk_sell_rsp_valid)};
    const bool rsp_found[2] = {static_cast<bool>(dut_->walk_buy_rsp_found),
                               static_cast<bool>(dut_->walk_sell_rsp_found)};
    const int rsp_tick[2] = {dut_->walk_buy_rsp_tick, dut_->walk_sell_rsp_tick};
    for (int w = 0; w < 2; ++w) {
      if (rsp_valid[w]) {
        if (walk_expect_[w].empty()) {
          Error("walker response not expected");
        } else {
          const WalkExpect& e = walk_expect_[w].front();
          if (rsp_found[w] != e.found) Error(e.found ? "walker missed a set bit" : "walker found a bit that is clear");
          if (e.found && rsp_found[w] && rsp_tick[w] != e.tick) Error("walker found the wrong tick");
          const uint64_t latency = cycle_ - e.issued;
          ++coverage_.searches;
          coverage_.search_cycles += latency;
          coverage_.slowest_search = std::max(coverage_.slowest_search, latency);
          if (latency <= kHeldLatency) ++coverage_.quick_answers;
          if (e.plane >= 2) ++coverage_.io_searches;
          last_walk_[w] = {e.found, e.instrument, e.plane, e.tick, e.down};
          if (e.found && (clear_delay_ >= 0 || (mix_.new_requests && Chance(mix_.clear_found)))) {
            const int delay = clear_delay_ >= 0 ? clear_delay_ : 1 + static_cast<int>(rng_() % 6);
            found_clears_.push_back({cycle_ + delay, {e.instrument, e.plane, e.tick, false}});
          }
          last_view_[w] = {static_cast<bool>(rsp_found[w]), rsp_tick[w], latency};
          walk_expect_[w].pop_front();
        }
      } else if (!walk_expect_[w].empty()) {
        // A search may wait for the RAM only while scans hold it
        WalkExpect& e = walk_expect_[w].front();
        if (!dut_->scan_req_valid && --e.budget < 0) {
          Error("walker response overdue");
          e.budget = kWalkBound;
        }
      }
    }

    // Readiness against the port rules
    const bool scan = dut_->scan_req_valid;
    const bool wv[2] = {static_cast<bool>(dut_->walk_buy_req_valid),
                        static_cast<bool>(dut_->walk_sell_req_valid)};
    const bool wr[2] = {static_cast<bool>(dut_->walk_buy_req_ready),
                        static_cast<bool>(dut_->walk_sell_req_ready)};
    for (int w = 0; w < 2; ++w) {
      const bool expect_ready = init && walk_expect_[w].empty();
      if (wr[w] != expect_ready) Error("walker ready wrong");
    }
    // A change waits for any search whose result it could alter, and never for a search of
    // another plane
    bool disturbs = false;
    bool other_plane = false;
    const bool searching = !walk_expect_[0].empty() || !walk_expect_[1].empty();
    const int change_plane = 2 * dut_->eng_req_io + dut_->eng_req_side;
    for (int w = 0; w < 2; ++w) {
      for (const WalkExpect& e : walk_expect_[w]) {
        const int t = dut_->eng_req_tick;
        const bool in_range = e.instrument == dut_->eng_req_instrument && (e.down ? t <= e.start : t >= e.start);
        if (in_range && e.plane == change_plane) disturbs = true;
        if (in_range && e.plane != change_plane && t / kRowBits == e.start / kRowBits) other_plane = true;
      }
    }
    // A new search lets a change go ahead only where the change cannot alter its result
    bool search_disturbed = false;
    for (int w = 0; w < 2; ++w) {
      if (!wv[w]) continue;
      const int i = w ? dut_->walk_sell_req_instrument : dut_->walk_buy_req_instrument;
      const int plane = 2 * (w ? dut_->walk_sell_req_io : dut_->walk_buy_req_io) +
                        (w ? dut_->walk_sell_req_side : dut_->walk_buy_req_side);
      const int start = w ? dut_->walk_sell_req_tick : dut_->walk_buy_req_tick;
      const bool down = w ? dut_->walk_sell_req_down : dut_->walk_buy_req_down;
      const int t = dut_->eng_req_tick;
      if (i == dut_->eng_req_instrument && plane == change_plane && (down ? t <= start : t >= start))
        search_disturbed = true;
    }
    if (dut_->eng_req_valid && dut_->eng_req_ready && (wv[0] || wv[1])) ++coverage_.changes_beside_search;
    if (dut_->eng_req_ready && (!init || scan || search_disturbed || disturbs)) {
      Error("engine ready while a scan or walker has priority");
    }
    if (dut_->eng_req_valid && dut_->eng_req_ready && searching) ++coverage_.changes_during_search;
    if (dut_->eng_req_valid && dut_->eng_req_ready && other_plane) ++coverage_.other_plane_changes;
    if (engine_hold_ && !dut_->eng_req_ready) ++coverage_.engine_waits;
    // Scans may hold the engine off indefinitely, anything else only briefly
    if (engine_hold_ && scan) ++engine_since_;
    if (engine_hold_ && cycle_ > engine_since_ + kEngineBound) {
      Error("engine request starved");
      engine_since_ = cycle_;
    }

    // Handshakes in this cycle; reads see every change accepted before this cycle
    if (scan) {
      const int i = dut_->scan_req_instrument;
      const int r = dut_->scan_req_row;
      if (i == last_change_.instrument && r == last_change_.tick / kRowBits && cycle_ - last_change_cycle_ < 4) {
        ++coverage_.forwarded_scans;
      }
      ScanExpect e{cycle_ + kScanLatency, {}, model_.Union(i, r)};
      int planes = 0;
      for (int p = 0; p < kPlanes; ++p) {
        e.words[p] = model_.Word(i, p, r);
        planes += e.words[p] != 0;
      }
      if (planes > 1) ++coverage_.mixed_rows;
      scan_expect_.push_back(e);
    }
    for (int w = 0; w < 2; ++w) {
      if (wv[w] && wr[w]) {
        const int i = w ? dut_->walk_sell_req_instrument : dut_->walk_buy_req_instrument;
        const int s = w ? dut_->walk_sell_req_side : dut_->walk_buy_req_side;
        const int io = w ? dut_->walk_sell_req_io : dut_->walk_buy_req_io;
        const int t = w ? dut_->walk_sell_req_tick : dut_->walk_buy_req_tick;
        const bool down = w ? dut_->walk_sell_req_down : dut_->walk_buy_req_down;
        WalkExpect e{kWalkBound, false, 0, i, 2 * io + s, t, down};
        e.issued = cycle_;
        e.found = model_.Search(i, 2 * io + s, t, down, &e.tick);
        if (e.found && e.tick / kRowBits == t / kRowBits) ++coverage_.hits_found;
        if (e.found && e.tick / kRowBits != t / kRowBits) ++coverage_.next_row_found;
        if (!e.found) ++coverage_.misses;
        if (i == last_change_.instrument && t / kRowBits == last_change_.tick / kRowBits &&
            cycle_ - last_change_cycle_ < 4) {
          ++coverage_.forwarded_walks;
        }
        walk_expect_[w].push_back(e);
        walk_hold_[w] = false;
      }
    }
    if (dut_->eng_req_valid && dut_->eng_req_ready) {
      model_.Set(engine_change_.instrument, engine_change_.plane, engine_change_.tick, engine_set_);
      if (engine_change_.plane >= 2) ++coverage_.io_changes;
      last_change_ = engine_change_;
      last_change_cycle_ = cycle_;
      if (clear_delay_ >= 0) clear_cycles_.push_back(cycle_);
      engine_hold_ = false;
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vbw_bmp> dut_;
  std::unique_ptr<bw_tb::Clock<Vbw_bmp>> clock_;
  bw_tb::Watchdog watchdog_{kWatchdogCycles};
  bw_tb::Tally tally_;
  std::mt19937_64 rng_;
  Model model_;
  Mix mix_;
  Coverage coverage_;
  std::vector<int> row_pool_;
  std::deque<ScanExpect> scan_expect_;
  std::deque<SummaryExpect> summary_expect_;
  std::deque<WalkExpect> walk_expect_[2];
  std::deque<RowRead> script_;
  std::deque<Change> change_list_;
  std::deque<DueChange> found_clears_;
  std::deque<WalkOrder> walk_orders_[2];
  bool walk_hold_[2] = {false, false};
  LastWalk last_walk_[2] = {{false, 0, 0, 0, false}, {false, 0, 0, 0, false}};
  LastWalkView last_view_[2] = {{false, 0, 0}, {false, 0, 0}};
  bool engine_hold_ = false;
  bool engine_set_ = false;
  Change engine_change_{0, 0, 0, false};
  uint64_t engine_since_ = 0;
  Change last_change_{0, 0, 0, false};
  uint64_t last_change_cycle_ = 0;
  bool offer_during_init_ = false;
  int chase_walker_ = -1;
  int clear_delay_ = -1;
  std::vector<uint64_t> clear_cycles_;
  int chase_left_ = 0;
  int chase_answers_ = 0;
  uint64_t chase_first_ = 0;
  uint64_t chase_last_ = 0;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool assertion_seen_ = false;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("bw_bmp testbench", seed);

  Bench bench(context.get(), seed);
  auto require = [&](bool condition, const char* what) {
    if (!condition) bench.Error(std::string("not covered: ") + what);
  };
  try {
    bench.RunCase("reset leaves every row empty", [&] {
      bench.Reset(4);
      bench.SweepAll(kInstruments);
    });

    bench.RunCase("random mix on all ports", [&] {
      bench.coverage().Clear();
      Mix mix;
      bench.set_mix(mix);
      bench.Run(30000);
      bench.Drain();
      require(bench.coverage().hits_found > 0, "search ending in its start row");
      require(bench.coverage().next_row_found > 0, "search ending in a later row");
      require(bench.coverage().misses > 0, "search finding nothing");
      require(bench.coverage().forwarded_scans > 0, "scan of the row just changed");
      require(bench.coverage().forwarded_walks > 0, "search from the row just changed");
      require(bench.coverage().engine_waits > 0, "engine waiting for priority");
      require(bench.coverage().changes_during_search > 0, "change accepted beside a running search");
    });

    bench.RunCase("sparse rows and long searches", [&] {
      bench.ClearAll();
      bench.coverage().Clear();
      Mix mix;
      mix.instruments = 2;
      mix.rows = 32;
      mix.same_row = 10;
      mix.set = 55;
      mix.engine = 20;
      mix.walk = 60;
      bench.set_mix(mix);
      bench.Run(20000);
      bench.Drain();
      require(bench.coverage().next_row_found > 50, "searches crossing rows");
    });

    bench.RunCase("runs of changes in one row", [&] {
      bench.coverage().Clear();
      Mix mix;
      mix.same_row = 95;
      mix.engine = 100;
      mix.scan = 30;
      mix.walk = 10;
      mix.set = 50;
      bench.set_mix(mix);
      bench.Run(10000);
      bench.Drain();
      require(bench.coverage().forwarded_scans > 50, "scans of the cached row");
    });

    bench.RunCase("successive searches through held rows", [&] {
      bench.coverage().Clear();
      Mix mix;
      mix.instruments = 1;
      mix.rows = 3;
      mix.walk = 100;
      mix.chain = 90;
      mix.engine = 30;
      mix.same_row = 80;
      mix.scan = 5;
      bench.set_mix(mix);
      bench.Run(20000);
      bench.Drain();
      const Coverage& c = bench.coverage();
      std::printf("  %d searches, %d answered within %d cycles, %.2f cycles each on average\n", c.searches,
                  c.quick_answers, kHeldLatency, c.searches ? double(c.search_cycles) / c.searches : 0.0);
      require(c.quick_answers > c.searches / 4, "searches answered from the held row");
      require(c.changes_during_search > 0, "change accepted beside a running search");
    });

    bench.RunCase("IO requests held at zero leave the IO planes empty", [&] {
      bench.coverage().Clear();
      Mix mix;
      bench.set_mix(mix);
      bench.Run(5000);
      bench.Drain();
      bench.SweepAll(4);
      require(bench.coverage().io_changes == 0 && bench.coverage().io_searches == 0, "no IO request offered");
    });

    bench.RunCase("one tick in every plane, cleared plane by plane", [&] {
      constexpr int kInstrument = 99;
      constexpr int kTick = 1500;
      bench.Apply({{0, kTick}, {1, kTick}, {2, kTick}, {3, kTick}}, kInstrument, true);
      for (int cleared = 0; cleared < kPlanes; ++cleared) {
        bench.Apply({{cleared, kTick}}, kInstrument, false);
        std::vector<WalkOrder> orders;
        for (int p = 0; p < kPlanes; ++p) orders.push_back({kInstrument, p, 0, false});
        bench.Walk(cleared % 2, orders);
        bench.SweepAll(kInstrument + 1);
      }
    });

    bench.RunCase("random mix on four planes", [&] {
      bench.coverage().Clear();
      Mix mix;
      mix.io = 50;
      bench.set_mix(mix);
      bench.Run(30000);
      bench.Drain();
      const Coverage& c = bench.coverage();
      require(c.io_changes > 0, "IO plane changes");
      require(c.io_searches > 0, "IO plane searches");
      require(c.other_plane_changes > 0, "change in another plane of a searched row, let through");
      require(c.changes_beside_search > 0, "change behind a new search, taken beside it");
      require(c.mixed_rows > 0, "scan of a row with bits in more than one plane");
      require(c.next_row_found > 0, "search ending in a later row");
      bench.SweepAll(kInstruments);
    });

    bench.RunCase("regular searches pass over IO-only ticks", [&] {
      // Regular buys at 2000 and 1030 and IO buys at every tick between, the
      // book of the design review's walker case
      constexpr int kInstrument = 100;
      std::vector<std::pair<int, int>> bits = {{0, 2000}, {0, 1030}};
      for (int t = 1031; t <= 1999; ++t) bits.push_back({2, t});
      bench.Apply(bits, kInstrument, true);
      bench.coverage().Clear();
      bench.Walk(0, {{kInstrument, 0, 2047, true}, {kInstrument, 0, 1999, true}, {kInstrument, 0, 1029, true}});
      const uint64_t regular_slowest = bench.coverage().slowest_search;
      std::printf("  regular plane down: slowest search %llu cycles\n", (unsigned long long)regular_slowest);
      if (regular_slowest > kRegularBound) bench.Error("a regular search took longer than two row reads");
      bench.coverage().Clear();
      bench.Walk(0, {{kInstrument, 0, 1031, false}, {kInstrument, 0, 2001, false}});
      if (bench.coverage().slowest_search > kRegularBound) bench.Error("a regular search up took longer than two row reads");
      // The IO plane holds every tick between, and the sell planes nothing
      std::vector<WalkOrder> io_orders;
      for (int t = 2047; t >= 1030; --t) io_orders.push_back({kInstrument, 2, t, true});
      bench.coverage().Clear();
      bench.Walk(0, io_orders);
      std::printf("  IO plane down: %d searches, %.2f cycles each\n", bench.coverage().searches,
                  bench.coverage().searches ? double(bench.coverage().search_cycles) / bench.coverage().searches : 0.0);
      bench.Walk(1, {{kInstrument, 1, 0, false}, {kInstrument, 3, 0, false}, {kInstrument, 3, 2047, true}});
      bench.SweepAll(kInstrument + 1);
      bench.Apply(bits, kInstrument, false);
    });

    bench.RunCase("alternating regular and IO ticks", [&] {
      // Buys: regular at even ticks and IO at odd ones; sells the other way round
      constexpr int kInstrument = 101;
      std::vector<std::pair<int, int>> bits;
      for (int t = 1100; t <= 1300; ++t) bits.push_back({(t % 2) ? 2 : 0, t});
      for (int t = 900; t <= 1100; ++t) bits.push_back({(t % 2) ? 1 : 3, t});
      bench.Apply(bits, kInstrument, true);
      std::vector<WalkOrder> buys;
      for (int t = 1300; t >= 1098; t -= 2) buys.push_back({kInstrument, 0, t, true});
      std::vector<WalkOrder> sells;
      for (int t = 900; t <= 1102; t += 2) sells.push_back({kInstrument, 1, t, false});
      bench.coverage().Clear();
      bench.Walk(0, buys);
      bench.Walk(1, sells);
      const Coverage& c = bench.coverage();
      const double average = c.searches ? double(c.search_cycles) / c.searches : 0.0;
      std::printf("  %d regular searches, %.2f cycles each, slowest %llu\n", c.searches, average,
                  (unsigned long long)c.slowest_search);
      if (c.slowest_search > kRegularBound) bench.Error("a regular search took longer than two row reads");
      require(c.quick_answers > c.searches / 2, "searches answered from the held row");
      bench.SweepAll(kInstrument + 1);
      bench.Apply(bits, kInstrument, false);
    });

    bench.RunCase("scan every cycle", [&] {
      Mix mix;
      mix.scan = 100;
      bench.set_mix(mix);
      bench.Run(500);
      bench.Drain();
    });

    bench.RunCase("every row after traffic", [&] { bench.SweepAll(kInstruments); });

    bench.RunCase("clear every bit", [&] {
      bench.ClearAll();
      bench.SweepAll(4);
    });

    bench.RunCase("reset in mid-traffic", [&] {
      Mix mix;
      bench.set_mix(mix);
      bench.Run(3000);
      bench.Reset(3);
      bench.SweepAll(8);
      bench.set_mix(mix);
      bench.Run(3000);
      bench.Drain();
      bench.SweepAll(8);
      bench.Reset(1);
      bench.Run(2000);
      bench.Drain();
    });

    // Set a buy at 320 in row 5, which a sell keeps from being empty, after the cache has moved
    // to another instrument, so that it fills; continue a search up from 130 in the next cycle
    auto fill_then_continue = [&](int instrument, const std::vector<std::pair<int, int>>& book, int elsewhere) {
      Mix quiet;
      quiet.new_requests = false;
      bench.set_mix(quiet);
      bench.Apply(book, instrument, true);
      bench.Apply({{0, elsewhere}}, instrument + 4, true);
      bench.Walk(0, {{instrument, 0, 128, false}});
      bench.Run(4);
      bench.ChangeThenWalk(0, instrument, 0, 320, true, {instrument, 0, 131, false});
      std::printf("  search from 131: %s %d after %llu cycles, 320 expected\n",
                  bench.last_walk(0).found ? "found" : "nothing", bench.last_walk(0).tick,
                  (unsigned long long)bench.last_walk(0).cycles);
      bench.SweepAll(instrument + 1);
    };

    bench.RunCase("a set waiting for its fill, then a continued search past the held row",
                  [&] { fill_then_continue(120, {{0, 130}, {0, 650}, {1, 330}}, 0); });

    bench.RunCase("a set waiting for its fill, then a continued search with no row beyond",
                  [&] { fill_then_continue(121, {{0, 130}, {1, 330}}, 64); });

    bench.RunCase("a search up from the held row after a search down read row 0 ahead", [&] {
      Mix quiet;
      quiet.new_requests = false;
      bench.set_mix(quiet);
      // Buys at 5 and 200 only; nothing lies at or above 201
      constexpr int kInstrument = 122;
      bench.Apply({{0, 5}, {0, 200}}, kInstrument, true);
      bench.Walk(0, {{kInstrument, 0, 255, true}});
      bench.Run(4);
      bench.Walk(0, {{kInstrument, 0, 201, false}});
      std::printf("  search up from 201: %s %d, nothing expected\n", bench.last_walk(0).found ? "found" : "nothing",
                  bench.last_walk(0).tick);
      bench.SweepAll(kInstrument + 1);
    });

    // Count the RAM writes of a step that lets a cached row go
    auto expect_writes = [&](uint64_t before, uint64_t owed, const char* what) {
      const uint64_t seen = ram_writes - before;
      std::printf("  %s: %llu RAM writes, %llu expected\n", what, (unsigned long long)seen, (unsigned long long)owed);
      if (seen != owed) bench.Error(std::string("wrong number of RAM writes: ") + what);
    };

    bench.RunCase("a changed plane left empty is dropped, then its row read by a walker, the scan and a fill", [&] {
      Mix quiet;
      quiet.new_requests = false;
      bench.set_mix(quiet);
      // Buy at 200 and sell at 210 in row 3, written back when the engine moves on
      constexpr int kInstrument = 110;
      bench.Apply({{0, 200}, {1, 210}}, kInstrument, true);
      uint64_t writes = ram_writes;
      bench.Apply({{0, 900}}, kInstrument, true);
      expect_writes(writes, 1, "row of a buy and a sell let go");
      // Clear the buy through a fill, then move on: the buy plane is empty, the sell plane unchanged
      uint64_t reads = ram_reads;
      bench.Apply({{0, 200}}, kInstrument, false);
      if (ram_reads - reads != 1) bench.Error("clear of a row in the RAM took no fill");
      writes = ram_writes;
      bench.Apply({{0, 1500}}, kInstrument, true);
      expect_writes(writes, 0, "row whose changed buy plane is empty let go");
      // The RAM still holds the buy at 200, which the summary hides
      bench.Walk(0, {{kInstrument, 0, 255, true}, {kInstrument, 0, 192, false}, {kInstrument, 1, 192, false}});
      bench.Walk(1, {{kInstrument, 0, 199, false}, {kInstrument, 1, 255, true}});
      bench.SweepAll(kInstrument + 1);
      // Fill the row for a new buy, which must not bring the old one back
      reads = ram_reads;
      bench.Apply({{0, 201}}, kInstrument, true);
      if (ram_reads - reads != 1) bench.Error("set in a row with a sell took no fill");
      bench.Walk(0, {{kInstrument, 0, 192, false}, {kInstrument, 0, 255, true}});
      writes = ram_writes;
      bench.Apply({{0, 1501}}, kInstrument, true);
      expect_writes(writes, 1, "row whose changed buy plane holds a bit let go");
      bench.Walk(0, {{kInstrument, 0, 192, false}, {kInstrument, 0, 200, true}});
      bench.SweepAll(kInstrument + 1);
    });

    bench.RunCase("a dropped row read at once by a walker, the scan and a fill", [&] {
      Mix quiet;
      quiet.new_requests = false;
      bench.set_mix(quiet);
      constexpr int kInstrument = 111;
      bench.Apply({{0, 200}, {1, 210}}, kInstrument, true);
      bench.Apply({{0, 900}}, kInstrument, true);
      // Empty the buy plane of row 3 and let the row go, with a search of it in the next cycle
      bench.Apply({{0, 200}}, kInstrument, false);
      uint64_t writes = ram_writes;
      bench.ChangeThenWalk(0, kInstrument, 0, 1500, true, {kInstrument, 0, 255, true});
      expect_writes(writes, 0, "row dropped beside a search of it");
      bench.Walk(1, {{kInstrument, 0, 192, false}});
      // Again, with a scan of the row in the next cycle
      bench.Apply({{0, 202}}, kInstrument, true);
      bench.Apply({{0, 202}}, kInstrument, false);
      writes = ram_writes;
      bench.ChangeThenScan(kInstrument, 0, 1502, true, kInstrument, 3);
      expect_writes(writes, 0, "row dropped beside a scan of it");
      // Again, with a fill of the row for a sell in the next cycle. The change that lets the row
      // go clears a bit of an empty row, which needs no fill and leaves nothing to write back.
      bench.Apply({{0, 203}}, kInstrument, true);
      bench.Apply({{0, 203}}, kInstrument, false);
      writes = ram_writes;
      const uint64_t reads = ram_reads;
      bench.ApplyChanges({{0, 1900, false}, {1, 211, true}}, kInstrument);
      expect_writes(writes, 0, "row dropped before a fill of it");
      if (ram_reads - reads != 1) bench.Error("set of a sell in the dropped row took not exactly one fill");
      bench.Walk(0, {{kInstrument, 0, 255, true}, {kInstrument, 1, 192, false}, {kInstrument, 1, 210, false}});
      bench.SweepAll(kInstrument + 1);
    });

    bench.RunCase("a plane emptied and set again while its row is cached", [&] {
      Mix quiet;
      quiet.new_requests = false;
      bench.set_mix(quiet);
      constexpr int kInstrument = 112;
      bench.Apply({{0, 300}, {1, 310}}, kInstrument, true);
      bench.Apply({{0, 1000}}, kInstrument, true);
      bench.Apply({{0, 300}}, kInstrument, false);
      bench.Apply({{0, 305}}, kInstrument, true);
      uint64_t writes = ram_writes;
      bench.Apply({{0, 1600}}, kInstrument, true);
      expect_writes(writes, 1, "buy plane emptied and set again, let go");
      bench.Walk(0, {{kInstrument, 0, 256, false}, {kInstrument, 0, 319, true}});
      // Set, then cleared again in the same cached row
      bench.Apply({{0, 305}}, kInstrument, false);
      bench.Apply({{0, 306}}, kInstrument, true);
      bench.Apply({{0, 306}}, kInstrument, false);
      writes = ram_writes;
      bench.Apply({{0, 1601}}, kInstrument, true);
      expect_writes(writes, 0, "buy plane set and emptied twice, let go");
      bench.Walk(0, {{kInstrument, 0, 256, false}, {kInstrument, 0, 319, true}});
      bench.SweepAll(kInstrument + 1);
    });

    bench.RunCase("two changed planes, one left empty", [&] {
      Mix quiet;
      quiet.new_requests = false;
      bench.set_mix(quiet);
      constexpr int kInstrument = 113;
      // Both planes changed in a row that was empty, the buy emptied again
      bench.Apply({{0, 400}, {1, 410}}, kInstrument, true);
      bench.Apply({{0, 400}}, kInstrument, false);
      uint64_t writes = ram_writes;
      bench.Apply({{0, 1700}}, kInstrument, true);
      expect_writes(writes, 1, "changed buy plane empty and changed sell plane set, let go");
      // Only the buy plane changed and emptied, beside an unchanged sell
      bench.Apply({{0, 400}}, kInstrument, true);
      bench.Apply({{0, 400}}, kInstrument, false);
      writes = ram_writes;
      bench.Apply({{0, 1701}}, kInstrument, true);
      expect_writes(writes, 0, "changed buy plane empty beside an unchanged sell, let go");
      // An IO plane emptied beside a regular one that was set
      bench.Apply({{2, 420}, {0, 421}}, kInstrument, true);
      bench.Apply({{2, 420}}, kInstrument, false);
      writes = ram_writes;
      bench.Apply({{0, 1702}}, kInstrument, true);
      expect_writes(writes, 1, "changed IO buy plane empty and changed buy plane set, let go");
      bench.Walk(0, {{kInstrument, 0, 384, false}, {kInstrument, 2, 384, false}, {kInstrument, 1, 447, true}});
      bench.SweepAll(kInstrument + 1);
    });

    bench.RunCase("one level in each row, set and then cleared row by row", [&] {
      Mix quiet;
      quiet.new_requests = false;
      bench.set_mix(quiet);
      constexpr int kInstrument = 114;
      std::vector<std::pair<int, int>> bits;
      for (int r = 0; r < kRows; ++r) bits.push_back({0, r * kRowBits + 17});
      uint64_t writes = ram_writes;
      uint64_t reads = ram_reads;
      // The row cached before holds a set bit, so it is written back too
      bench.Apply(bits, kInstrument, true);
      expect_writes(writes, kRows, "32 sets into empty rows, the last row still cached");
      if (ram_reads != reads) bench.Error("set into an empty row took a fill");
      // Clearing each level fills its row, and only the row last set is written back
      writes = ram_writes;
      reads = ram_reads;
      bench.Apply(bits, kInstrument, false);
      std::printf("  32 levels cleared row by row: %llu RAM reads, %llu writes\n",
                  (unsigned long long)(ram_reads - reads), (unsigned long long)(ram_writes - writes));
      expect_writes(writes, 1, "32 levels cleared row by row");
      if (ram_reads - reads != uint64_t(kRows)) bench.Error("not one fill for each level cleared");
      writes = ram_writes;
      bench.Apply({{1, 0}}, kInstrument, true);
      expect_writes(writes, 0, "last emptied row let go");
      bench.Walk(0, {{kInstrument, 0, 0, false}, {kInstrument, 0, kTicks - 1, true}});
      bench.SweepAll(kInstrument + 1);
      bench.Apply({{1, 0}}, kInstrument, false);
    });

    bench.RunCase("continued searches through one level per row", [&] {
      Mix quiet;
      quiet.new_requests = false;
      bench.set_mix(quiet);
      // The allocation walker continues in the cycle of each answer, and the export
      // takes a level of one order every 2 cycles
      constexpr int kInstrument = 123;
      const int offsets[3] = {10, 63, 0};
      for (int offset : offsets) {
        std::vector<std::pair<int, int>> bits;
        for (int r = 0; r < kRows; ++r) bits.push_back({0, r * kRowBits + offset});
        bench.Apply(bits, kInstrument, true);
        const double down = bench.Chase(0, {kInstrument, 0, kTicks - 1, true}, kRows);
        const double up = bench.Chase(0, {kInstrument, 0, 0, false}, kRows);
        std::printf("  level at bit %d of every row: %.2f cycles a level down, %.2f up\n", offset, down, up);
        if (down > 2.0 || up > 2.0) bench.Error("continued searches slower than one level every 2 cycles");
        bench.Apply(bits, kInstrument, false);
      }
    });

    bench.RunCase("continued searches at every spacing of levels", [&] {
      Mix quiet;
      quiet.new_requests = false;
      bench.set_mix(quiet);
      // Levels every few ticks within rows, one a row at the row's ends, and rows apart
      constexpr int kInstrument = 124;
      const int spacings[] = {1, 3, 63, 64, 65, 127, 128, 320, 1000, 2047};
      for (int spacing : spacings) {
        for (int plane : {0, 3}) {
          std::vector<std::pair<int, int>> bits;
          for (int t = 0; t < kTicks; t += spacing) bits.push_back({plane, t});
          const int levels = static_cast<int>(bits.size());
          bench.Apply(bits, kInstrument, true);
          const double down = bench.Chase(plane & 1, {kInstrument, plane, kTicks - 1, true}, levels);
          const double up = bench.Chase(plane & 1, {kInstrument, plane, 0, false}, levels);
          std::printf("  %d levels %d apart in plane %d: %.2f cycles a level down, %.2f up\n", levels, spacing, plane,
                      down, up);
          if (down > 2.0 || up > 2.0) bench.Error("continued searches slower than one level every 2 cycles");
          bench.Apply(bits, kInstrument, false);
        }
      }
    });

    bench.RunCase("continued searches with each level cleared behind them", [&] {
      Mix quiet;
      quiet.new_requests = false;
      bench.set_mix(quiet);
      // The export clears each level a few cycles after the walker found it; every clear
      // of a new row fills that row and writes the engine's last row back
      constexpr int kInstrument = 125;
      const int spacings[] = {1, 32, 64, 128};
      for (int spacing : spacings) {
        for (bool io_beside : {false, true}) {
          std::vector<std::pair<int, int>> bits;
          for (int t = 5; t < kTicks; t += spacing) bits.push_back({0, t});
          const int levels = static_cast<int>(bits.size());
          // Keep each row from emptying with an IO level beside the regular ones
          std::vector<std::pair<int, int>> io_bits;
          if (io_beside) {
            for (int r = 0; r < kRows; ++r) io_bits.push_back({2, r * kRowBits + 40});
          }
          for (bool down : {true, false}) {
            bench.Apply(bits, kInstrument, true);
            bench.Apply(io_bits, kInstrument, true);
            // Move the engine's row elsewhere, as the last change of the book left it
            bench.Apply({{1, 0}}, kInstrument + 1, true);
            const Bench::ChaseRate rate =
                bench.ChaseClearing(0, {kInstrument, 0, down ? kTicks - 1 : 0, down}, levels, 2);
            std::printf("  %d levels %d apart%s %s: %.2f cycles a level between answers, %.2f between clears\n",
                        levels, spacing, io_beside ? " beside IO levels" : "", down ? "down" : "up", rate.answers,
                        rate.clears);
            if (rate.answers > 2.0 || rate.clears > 2.0) {
              bench.Error("levels found and cleared slower than one every 2 cycles");
            }
            bench.Apply({{1, 0}}, kInstrument + 1, false);
            bench.Apply(io_bits, kInstrument, false);
            bench.SweepAll(kInstrument + 2);
          }
        }
      }
    });

    // Continue searches in the cycle of their answer, clear found ticks behind them and change
    // rows near the walkers, with scans holding the RAM for a share of the cycles
    auto follow_mix = [&](int scan, int instruments, int resets) {
      bench.coverage().Clear();
      Mix mix;
      mix.instruments = instruments;
      mix.rows = 32;
      mix.walk = 100;
      mix.follow = 90;
      mix.clear_found = 60;
      mix.near_walk = 60;
      mix.engine = 60;
      mix.set = 70;
      mix.same_row = 20;
      mix.scan = scan;
      mix.io = 30;
      bench.set_mix(mix);
      for (int part = 0; part <= resets; ++part) {
        if (part > 0) {
          bench.Reset(1 + part % 3);
          bench.set_mix(mix);
        }
        bench.Run(60000 / (resets + 1) + 7 * part);
      }
      bench.Drain();
      const Coverage& c = bench.coverage();
      std::printf("  %d searches, %d continued in the answer cycle, %d found ticks cleared, %d answered within %d "
                  "cycles\n",
                  c.searches, c.follows, c.found_clears, c.quick_answers, kHeldLatency);
      require(c.follows > 1000, "searches continued in the answer cycle");
      require(c.found_clears > 500, "found ticks cleared behind a search");
      require(c.changes_beside_search > 0, "change behind a new search, taken beside it");
      bench.SweepAll(instruments);
    };

    bench.RunCase("searches continued in the answer cycle beside clears and changes near the walkers",
                  [&] { follow_mix(5, 2, 0); });

    bench.RunCase("searches continued in the answer cycle while scans hold the RAM", [&] { follow_mix(40, 1, 0); });

    bench.RunCase("searches continued in the answer cycle through resets", [&] { follow_mix(5, 2, 20); });
  } catch (const std::exception& e) {
    bench.Stop(e.what());
  }
  return bench.Finish();
}
