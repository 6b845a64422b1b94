// Queues and totals testbench

#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbw_agg.h"
#include "bw_tb.h"

namespace {

constexpr int kInstruments = 128;
constexpr int kEntryBits = 378;
constexpr int kEntryWords = (kEntryBits + 31) / 32;
constexpr int kInbandLsb = 282;
constexpr int kIoLsb = 330;
constexpr int kSumBits = 48;
constexpr int kScanLatency = 2;
constexpr int kReadLatency = 2;
constexpr uint64_t kWatchdogCycles = 2000000;

using Entry = std::vector<uint32_t>;

struct Expect {
  uint64_t cycle;
  Entry buy;
  Entry sell;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : context_(context), rng_(seed) {
    dut_ = std::make_unique<Vbw_agg>(context_);
    clock_ = std::make_unique<bw_tb::Clock<Vbw_agg>>(dut_.get(), context_);
    ClearReference();
  }

  ~Bench() { dut_->final(); }

  // Run one named case and count it
  template <typename F>
  void RunCase(const std::string& name, F body) {
    const int errors_before = errors_;
    std::printf("case %s\n", name.c_str());
    body();
    tally_.Record(name, errors_ == errors_before && !context_->gotError());
  }

  int Finish() { return tally_.Finish(context_); }
  void Stop(const std::string& why) { tally_.Record("stopped: " + why, false); }

  // Hold reset, then wait for init_done while offering requests that must not be taken
  void Reset(int cycles) {
    dut_->rst_n = 0;
    Idle();
    for (int i = 0; i < cycles; ++i) Step(false);
    dut_->rst_n = 1;
    ClearReference();
    pending_scan_.clear();
    for (auto& queue : pending_port_) queue.clear();
    int wait = 0;
    while (true) {
      Idle();
      OfferRandom(false);
      dut_->eval();
      if (dut_->init_done) break;
      if (dut_->eng_req_ready || dut_->walk_buy_req_ready || dut_->walk_sell_req_ready) {
        Error("a port is ready before init_done");
      }
      Step(false);
      if (++wait > kInstruments + 16) {
        Error("init_done did not rise");
        break;
      }
    }
  }

  // Random traffic on every port with random valid timing
  void RandomTraffic(int cycles, int scan_percent, int walk_percent, int eng_percent,
                     int instrument_span) {
    span_ = instrument_span;
    for (int i = 0; i < cycles; ++i) {
      Idle();
      if (Chance(scan_percent)) {
        dut_->scan_req_valid = 1;
        dut_->scan_req_instrument = Instrument();
      }
      if (Chance(walk_percent)) {
        dut_->walk_buy_req_valid = 1;
        dut_->walk_buy_req_instrument = Instrument();
        dut_->walk_buy_req_side = Chance(80) ? 0 : 1;
      }
      if (Chance(walk_percent)) {
        dut_->walk_sell_req_valid = 1;
        dut_->walk_sell_req_instrument = Instrument();
        dut_->walk_sell_req_side = Chance(80) ? 1 : 0;
      }
      if (Chance(eng_percent)) DriveEngine(Chance(50), Instrument(), Chance(50) ? 1 : 0, RandomEntry());
      Step(true);
    }
    Drain();
  }

  // Alternate writes and reads of one entry in consecutive cycles
  void BackToBack(int rounds) {
    const int instrument = static_cast<int>(rng_() % kInstruments);
    const int side = static_cast<int>(rng_() & 1);
    for (int i = 0; i < rounds; ++i) {
      Idle();
      DriveEngine(true, instrument, side, RandomEntry());
      Step(true);
      Idle();
      DriveEngine(false, instrument, side, Entry(kEntryWords, 0));
      Step(true);
      Idle();
      dut_->scan_req_valid = 1;
      dut_->scan_req_instrument = instrument;
      Step(true);
      Idle();
      dut_->walk_buy_req_valid = 1;
      dut_->walk_buy_req_instrument = instrument;
      dut_->walk_buy_req_side = side;
      dut_->walk_sell_req_valid = 1;
      dut_->walk_sell_req_instrument = instrument;
      dut_->walk_sell_req_side = side ^ 1;
      Step(true);
    }
    Drain();
  }

  // Read every entry through the engine port and compare
  void ReadAll() {
    for (int instrument = 0; instrument < kInstruments; ++instrument) {
      for (int side = 0; side < 2; ++side) {
        int tries = 0;
        while (true) {
          Idle();
          DriveEngine(false, instrument, side, Entry(kEntryWords, 0));
          const bool taken = Step(true);
          if (taken || ++tries > 4) break;
        }
      }
    }
    Drain();
  }

  // Write every side's IO total beside a different in-band total, then read them back
  // through the scan, both walkers and the engine
  void IoTotals() {
    for (int instrument = 0; instrument < kInstruments; ++instrument) {
      for (int side = 0; side < 2; ++side) {
        Entry entry(kEntryWords, 0);
        const uint64_t io = 0xA00000000000ull | (static_cast<uint64_t>(instrument) << 8) | side;
        const uint64_t inband = 0x500000000000ull | (static_cast<uint64_t>(instrument) << 8) | side;
        SetField(&entry, kIoLsb, io);
        SetField(&entry, kInbandLsb, inband);
        int tries = 0;
        while (true) {
          Idle();
          DriveEngine(true, instrument, side, entry);
          if (Step(true) || ++tries > 4) break;
        }
      }
    }
    for (int instrument = 0; instrument < kInstruments; ++instrument) {
      Idle();
      dut_->scan_req_valid = 1;
      dut_->scan_req_instrument = instrument;
      Step(true);
      Idle();
      dut_->walk_buy_req_valid = 1;
      dut_->walk_buy_req_instrument = instrument;
      dut_->walk_buy_req_side = 1;
      dut_->walk_sell_req_valid = 1;
      dut_->walk_sell_req_instrument = instrument;
      dut_->walk_sell_req_side = 0;
      Step(true);
    }
    Drain();
    ReadAll();
  }

  // Scan in consecutive cycles and check the fixed latency under a stream
  void ScanStream(int cycles) {
    for (int i = 0; i < cycles; ++i) {
      Idle();
      dut_->scan_req_valid = 1;
      dut_->scan_req_instrument = static_cast<int>(rng_() % kInstruments);
      DriveEngine(true, static_cast<int>(rng_() % kInstruments), 0, RandomEntry());
      dut_->walk_buy_req_valid = 1;
      dut_->walk_buy_req_instrument = 3;
      dut_->walk_buy_req_side = 0;
      Step(true);
    }
    Drain();
  }

 private:
  bool Chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }
  int Instrument() { return static_cast<int>(rng_() % span_); }

  static void SetField(Entry* entry, int lsb, uint64_t value) {
    for (int i = 0; i < kSumBits; ++i) {
      const int bit = lsb + i;
      if ((value >> i) & 1) (*entry)[bit / 32] |= 1u << (bit % 32);
    }
  }

  Entry RandomEntry() {
    Entry entry(kEntryWords);
    for (auto& word : entry) word = static_cast<uint32_t>(rng_());
    entry[kEntryWords - 1] &= (1u << (kEntryBits % 32)) - 1;
    return entry;
  }

  void ClearReference() {
    for (auto& side : reference_) side.assign(kInstruments, Entry(kEntryWords, 0));
  }

  void Error(const std::string& what) {
    ++errors_;
    if (errors_ < 20) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
  }

  void Idle() {
    dut_->scan_req_valid = 0;
    dut_->walk_buy_req_valid = 0;
    dut_->walk_sell_req_valid = 0;
    dut_->eng_req_valid = 0;
  }

  void DriveEngine(bool write, int instrument, int side, const Entry& entry) {
    dut_->eng_req_valid = 1;
    dut_->eng_req_write = write ? 1 : 0;
    dut_->eng_req_instrument = instrument;
    dut_->eng_req_side = side;
    for (int w = 0; w < kEntryWords; ++w) dut_->eng_req_entry[w] = entry[w];
  }

  // Offer random requests while the unit may not take them
  void OfferRandom(bool with_scan) {
    if (with_scan) dut_->scan_req_valid = 1;
    dut_->walk_buy_req_valid = 1;
    dut_->walk_sell_req_valid = 1;
    DriveEngine(true, 1, 0, RandomEntry());
  }

  Entry OutputEntry(const VlWide<kEntryWords>& wide) {
    Entry entry(kEntryWords);
    for (int w = 0; w < kEntryWords; ++w) entry[w] = wide[w];
    return entry;
  }

  // One clock cycle: check outputs and readiness, apply the handshakes to the reference
  bool Step(bool check) {
    clock_->Fall();
    bool engine_taken = false;
    if (check && dut_->rst_n) {
      CheckResponses();
      const bool init = dut_->init_done;
      const bool scan = dut_->scan_req_valid;
      const bool buy_valid = dut_->walk_buy_req_valid;
      const bool sell_valid = dut_->walk_sell_req_valid;
      const int buy_side = dut_->walk_buy_req_side;
      const int sell_side = dut_->walk_sell_req_side;
      const int eng_side = dut_->eng_req_side;
      // Expected readiness from the port priorities
      const bool buy_ready = init && !scan;
      const bool sell_ready = init && !scan && !(buy_valid && buy_side == sell_side);
      const bool eng_ready = init && !scan && !(buy_valid && buy_side == eng_side) &&
                             !(sell_valid && sell_side == eng_side);
      if (dut_->walk_buy_req_ready != buy_ready) Error("walk_buy_req_ready wrong");
      if (dut_->walk_sell_req_ready != sell_ready) Error("walk_sell_req_ready wrong");
      if (dut_->eng_req_ready != eng_ready) Error("eng_req_ready wrong");
      if (scan) {
        pending_scan_.push_back({cycle_ + kScanLatency, reference_[0][dut_->scan_req_instrument],
                                 reference_[1][dut_->scan_req_instrument]});
      }
      if (buy_valid && dut_->walk_buy_req_ready) {
        pending_port_[0].push_back(
            {cycle_ + kReadLatency, reference_[buy_side][dut_->walk_buy_req_instrument], {}});
      }
      if (sell_valid && dut_->walk_sell_req_ready) {
        pending_port_[1].push_back(
            {cycle_ + kReadLatency, reference_[sell_side][dut_->walk_sell_req_instrument], {}});
      }
      if (dut_->eng_req_valid && dut_->eng_req_ready) {
        engine_taken = true;
        if (dut_->eng_req_write) {
          reference_[eng_side][dut_->eng_req_instrument] = OutputEntry(dut_->eng_req_entry);
        } else {
          pending_port_[2].push_back(
              {cycle_ + kReadLatency, reference_[eng_side][dut_->eng_req_instrument], {}});
        }
      }
    }
    clock_->Rise();
    ++cycle_;
    if (context_->gotError()) Error("assertion failed");
    if (watchdog_.Expired(cycle_)) {
      Error("watchdog expired");
      throw std::runtime_error("watchdog");
    }
    return engine_taken;
  }

  // Compare each response in the exact cycle it is due
  void CheckResponses() {
    CheckPort("scan", dut_->scan_rsp_valid, pending_scan_, [&](const Expect& e) {
      return OutputEntry(dut_->scan_rsp_buy_entry) == e.buy &&
             OutputEntry(dut_->scan_rsp_sell_entry) == e.sell;
    });
    CheckPort("walk_buy", dut_->walk_buy_rsp_valid, pending_port_[0],
              [&](const Expect& e) { return OutputEntry(dut_->walk_buy_rsp_entry) == e.buy; });
    CheckPort("walk_sell", dut_->walk_sell_rsp_valid, pending_port_[1],
              [&](const Expect& e) { return OutputEntry(dut_->walk_sell_rsp_entry) == e.buy; });
    CheckPort("engine", dut_->eng_rsp_valid, pending_port_[2],
              [&](const Expect& e) { return OutputEntry(dut_->eng_rsp_entry) == e.buy; });
  }

  template <typename F>
  void CheckPort(const char* name, bool valid, std::deque<Expect>& queue, F matches) {
    const bool due = !queue.empty() && queue.front().cycle == cycle_;
    if (valid != due) {
      Error(std::string(name) + (valid ? " response not expected" : " response missing"));
    }
    if (due) {
      if (valid && !matches(queue.front())) Error(std::string(name) + " response data wrong");
      queue.pop_front();
    }
    if (!queue.empty() && queue.front().cycle < cycle_) {
      Error(std::string(name) + " response overdue");
      queue.pop_front();
    }
  }

  void Drain() {
    for (int i = 0; i < kReadLatency + 2; ++i) {
      Idle();
      Step(true);
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vbw_agg> dut_;
  std::unique_ptr<bw_tb::Clock<Vbw_agg>> clock_;
  bw_tb::Watchdog watchdog_{kWatchdogCycles};
  bw_tb::Tally tally_;
  std::mt19937_64 rng_;
  std::vector<Entry> reference_[2];
  std::deque<Expect> pending_scan_;
  std::deque<Expect> pending_port_[3];
  uint64_t cycle_ = 0;
  int span_ = kInstruments;
  int errors_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("bw_agg testbench", seed);

  Bench bench(context.get(), seed);
  try {
    bench.RunCase("reset clears every entry", [&] {
      bench.Reset(4);
      bench.ReadAll();
    });
    bench.RunCase("random mix on all ports", [&] { bench.RandomTraffic(20000, 30, 30, 70, kInstruments); });
    bench.RunCase("random mix on few entries", [&] { bench.RandomTraffic(20000, 20, 40, 80, 3); });
    bench.RunCase("back-to-back writes and reads of one entry", [&] { bench.BackToBack(200); });
    bench.RunCase("scan stream keeps its latency", [&] { bench.ScanStream(500); });
    bench.RunCase("reset in mid-traffic", [&] {
      bench.RandomTraffic(3000, 30, 30, 70, 8);
      bench.Reset(3);
      bench.ReadAll();
      bench.RandomTraffic(3000, 30, 30, 70, 8);
    });
    bench.RunCase("engine entries after traffic", [&] { bench.ReadAll(); });
    bench.RunCase("IO totals kept beside the in-band totals", [&] { bench.IoTotals(); });
  } catch (const std::exception& e) {
    bench.Stop(e.what());
  }
  return bench.Finish();
}
