// Occupancy bitmap testbench

#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vbw_bmp.h"
#include "bw_tb.h"

namespace {

constexpr int kInstruments = 128;
constexpr int kTicks = 2048;
constexpr int kRows = 32;
constexpr int kRowBits = 64;
constexpr int kScanLatency = 2;
constexpr int kSummaryLatency = 1;
constexpr int kWalkBound = 12;
constexpr int kHeldLatency = 2;
constexpr int kEngineBound = 400;
constexpr uint64_t kWatchdogCycles = 2000000;

// Reference bitmap of every instrument and side
class Model {
 public:
  Model() { Reset(); }
  void Reset() { bits_.assign(kInstruments * 2 * kTicks, 0); }
  bool Get(int instrument, int side, int tick) const { return bits_[Index(instrument, side, tick)]; }
  void Set(int instrument, int side, int tick, bool value) {
    bits_[Index(instrument, side, tick)] = value ? 1 : 0;
  }
  uint64_t Word(int instrument, int side, int row) const {
    uint64_t word = 0;
    for (int k = 0; k < kRowBits; ++k) {
      if (Get(instrument, side, row * kRowBits + k)) word |= 1ull << k;
    }
    return word;
  }
  uint32_t Summary(int instrument, int side) const {
    uint32_t summary = 0;
    for (int r = 0; r < kRows; ++r) {
      if (Word(instrument, side, r)) summary |= 1u << r;
    }
    return summary;
  }
  // Brute-force nearest set bit at or beyond the start tick
  bool Search(int instrument, int side, int tick, bool down, int* found) const {
    for (int t = tick; t >= 0 && t < kTicks; t += down ? -1 : 1) {
      if (Get(instrument, side, t)) {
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
  static int Index(int instrument, int side, int tick) { return (instrument * 2 + side) * kTicks + tick; }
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
  bool new_requests = true;
};

struct ScanExpect {
  uint64_t cycle;
  uint64_t buy;
  uint64_t sell;
};

struct SummaryExpect {
  uint64_t cycle;
  uint32_t buy;
  uint32_t sell;
};

struct WalkExpect {
  int budget;
  bool found;
  int tick;
  int instrument;
  int side;
  int start;
  bool down;
  uint64_t issued = 0;
};

struct Coverage {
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
           !walk_expect_[1].empty() || !scan_expect_.empty() || !script_.empty()) {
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
      for (int s = 0; s < 2; ++s) {
        for (int t = 0; t < kTicks; ++t) {
          if (model_.Get(i, s, t)) clear_list_.push_back({i, s, t});
        }
      }
    }
    Drain();
    while (!clear_list_.empty()) Step();
    Drain();
    mix_ = saved;
    if (model_.Count() != 0) Error("bitmap not empty after clearing every bit");
  }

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
    int side;
    int tick;
  };
  struct RowRead {
    int instrument;
    int row;
  };
  struct LastWalk {
    bool found;
    int instrument;
    int side;
    int tick;
    bool down;
  };

  bool Chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }
  int Instrument() { return static_cast<int>(rng_() % mix_.instruments); }
  int Row() { return row_pool_[rng_() % mix_.rows]; }
  int Tick() { return Row() * kRowBits + static_cast<int>(rng_() % kRowBits); }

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
      if (!walk_hold_[w] && walk_expect_[w].empty() &&
          ((mix_.new_requests && Chance(mix_.walk)) || offer_during_init_)) {
        walk_hold_[w] = true;
        // Continue past the last bit found, as an allocation walker does
        const LastWalk& last = last_walk_[w];
        const int after = last.down ? last.tick - 1 : last.tick + 1;
        if (last.found && after >= 0 && after < kTicks && Chance(mix_.chain)) {
          SetWalk(w, last.instrument, last.side, after, last.down);
          WalkValid(w, true);
          continue;
        }
        const bool near_change = Chance(40);
        int instrument = near_change ? last_change_.instrument : Instrument();
        int side = Chance(80) ? w : 1 - w;
        if (near_change) side = last_change_.side;
        int tick = near_change ? last_change_.tick : (Chance(50) ? Tick() : static_cast<int>(rng_() % kTicks));
        if (Chance(5)) tick = Chance(50) ? 0 : kTicks - 1;
        SetWalk(w, instrument, side, tick, Chance(50));
      }
      WalkValid(w, walk_hold_[w]);
    }
    if (!engine_hold_) {
      if (!clear_list_.empty()) {
        engine_change_ = clear_list_.front();
        engine_set_ = false;
        clear_list_.pop_front();
        engine_hold_ = true;
        engine_since_ = cycle_;
      } else if ((mix_.new_requests && Chance(mix_.engine)) || offer_during_init_) {
        Change c;
        if (Chance(mix_.same_row)) {
          c = last_change_;
          c.side = static_cast<int>(rng_() & 1);
          c.tick = (c.tick / kRowBits) * kRowBits + static_cast<int>(rng_() % kRowBits);
        } else {
          c = {Instrument(), static_cast<int>(rng_() & 1), Tick()};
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
    dut_->eng_req_side = engine_change_.side;
    dut_->eng_req_tick = engine_change_.tick;
  }

  void SetWalk(int w, int instrument, int side, int tick, bool down) {
    if (w == 0) {
      dut_->walk_buy_req_instrument = instrument;
      dut_->walk_buy_req_side = side;
      dut_->walk_buy_req_tick = tick;
      dut_->walk_buy_req_down = down;
    } else {
      dut_->walk_sell_req_instrument = instrument;
      dut_->walk_sell_req_side = side;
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

    // Summary port, one cycle
    if (!summary_expect_.empty() && summary_expect_.front().cycle == cycle_) {
      if (dut_->scan_sum_buy != summary_expect_.front().buy ||
          dut_->scan_sum_sell != summary_expect_.front().sell) {
        Error("summary differs from the reference");
      }
      summary_expect_.pop_front();
    }
    if (init) {
      const int i = dut_->scan_sum_instrument;
      summary_expect_.push_back({cycle_ + kSummaryLatency, model_.Summary(i, 0), model_.Summary(i, 1)});
    }

    // Scan row port, exactly two cycles
    const bool scan_due = !scan_expect_.empty() && scan_expect_.front().cycle == cycle_;
    if (dut_->scan_rsp_valid != scan_due) {
      Error(dut_->scan_rsp_valid ? "scan response not expected" : "scan response missing");
    }
    if (scan_due) {
      if (dut_->scan_rsp_valid && (dut_->scan_rsp_buy_word != scan_expect_.front().buy ||
                                   dut_->scan_rsp_sell_word != scan_expect_.front().sell)) {
        Error("scan row differs from the reference");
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
          if (latency <= kHeldLatency) ++coverage_.quick_answers;
          last_walk_[w] = {e.found, e.instrument, e.side, e.tick, e.down};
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
    // A change waits for any search whose result it could alter
    bool disturbs = false;
    const bool searching = !walk_expect_[0].empty() || !walk_expect_[1].empty();
    for (int w = 0; w < 2; ++w) {
      for (const WalkExpect& e : walk_expect_[w]) {
        const int t = dut_->eng_req_tick;
        if (e.instrument == dut_->eng_req_instrument && e.side == dut_->eng_req_side &&
            (e.down ? t <= e.start : t >= e.start)) {
          disturbs = true;
        }
      }
    }
    if (dut_->eng_req_ready && (!init || scan || wv[0] || wv[1] || disturbs)) {
      Error("engine ready while a scan or walker has priority");
    }
    if (dut_->eng_req_valid && dut_->eng_req_ready && searching) ++coverage_.changes_during_search;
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
      scan_expect_.push_back({cycle_ + kScanLatency, model_.Word(i, 0, r), model_.Word(i, 1, r)});
    }
    for (int w = 0; w < 2; ++w) {
      if (wv[w] && wr[w]) {
        const int i = w ? dut_->walk_sell_req_instrument : dut_->walk_buy_req_instrument;
        const int s = w ? dut_->walk_sell_req_side : dut_->walk_buy_req_side;
        const int t = w ? dut_->walk_sell_req_tick : dut_->walk_buy_req_tick;
        const bool down = w ? dut_->walk_sell_req_down : dut_->walk_buy_req_down;
        WalkExpect e{kWalkBound, false, 0, i, s, t, down};
        e.issued = cycle_;
        e.found = model_.Search(i, s, t, down, &e.tick);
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
      model_.Set(engine_change_.instrument, engine_change_.side, engine_change_.tick, engine_set_);
      last_change_ = engine_change_;
      last_change_cycle_ = cycle_;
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
  std::deque<Change> clear_list_;
  bool walk_hold_[2] = {false, false};
  LastWalk last_walk_[2] = {{false, 0, 0, 0, false}, {false, 0, 0, 0, false}};
  bool engine_hold_ = false;
  bool engine_set_ = false;
  Change engine_change_{0, 0, 0};
  uint64_t engine_since_ = 0;
  Change last_change_{0, 0, 0};
  uint64_t last_change_cycle_ = 0;
  bool offer_during_init_ = false;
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
  } catch (const std::exception& e) {
    bench.Stop(e.what());
  }
  return bench.Finish();
}
