// Indicative scheduler testbench

#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbw_ind.h"
#include "ind_ref.h"
#include "bw_tb.h"

namespace {

constexpr int kInstruments = 16;
constexpr int kCommitCodeLsb = 0;
constexpr int kCommitInstrLsb = 4;
constexpr int kCommitPhaseLsb = 11;
constexpr uint64_t kPhaseClosed = 0;
constexpr uint64_t kPhaseCall = 1;
constexpr uint64_t kOpUncross = 6;
constexpr uint64_t kOpState = 14;
constexpr uint64_t kOpIndicative = 15;
constexpr int kOpCodeLsb = 0;
constexpr int kOpInstrLsb = 4;
constexpr int kOpPriceLsb = 126;
constexpr int kOpVolumeLsb = 317;
constexpr int kOpAuxLsb = 365;
constexpr int kOpFlagsLsb = 429;
constexpr int kOpEpochLsb = 440;
constexpr int kFlagRefPrice = 1;
constexpr int kFlagSync = 7;
constexpr uint64_t kMask48 = (1ull << 48) - 1;
constexpr uint64_t kDueBound = 40000;

template <typename Wide>
void set_bits(Wide& wide, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) wide[bit / 32] |= mask;
    else wide[bit / 32] &= ~mask;
  }
}

template <typename Wide>
uint64_t get_bits(const Wide& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    if ((wide[bit / 32] >> (bit % 32)) & 1) value |= 1ull << i;
  }
  return value;
}

struct Pending {
  uint64_t cycle;
  int instrument;
  bool sync;
  uint64_t epoch;
  IndFigures figures;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : context_(context), rng_(seed), ref_(kInstruments), version_(kInstruments, 0), epoch_(kInstruments, 0) {
    dut_ = std::make_unique<Vbw_ind>(context_);
    clock_ = std::make_unique<bw_tb::Clock<Vbw_ind>>(dut_.get(), context_);
  }
  ~Bench() { dut_->final(); }

  template <typename F>
  void RunCase(const std::string& name, F body) {
    const int before = errors_;
    std::printf("case %s\n", name.c_str());
    body();
    const bool pass = errors_ == before && !context_->gotError();
    std::printf("  cycle %llu: %d jobs, %d published, %d abandoned, %d dropped\n", (unsigned long long)cycle_,
                jobs_, published_, abandoned_, dropped_);
    tally_.Record(name, pass);
  }
  int Done() { return tally_.Finish(context_); }

  // Settings of a case
  int change_percent = 20;
  int ready_percent = 70;
  int abandon_percent = 10;
  int uncross_percent = 0;
  int toggle_per_mille = 2;
  int figure_spread = 3;
  uint64_t time_step = 1;
  bool all_open = false;
  bool check_rotation = false;
  int first_job_ = -1;

  void Reset() {
    dut_->rst_n = 0;
    Drive();
    for (int i = 0; i < 4; ++i) Step();
    dut_->rst_n = 1;
    ref_ = IndReference(kInstruments);
    for (int i = 0; i < kInstruments; ++i) {
      version_[i] = 0;
      epoch_[i] = 0;
      due_since_[i] = 0;
    }
    ops_.clear();
    scan_.active = false;
    expect_op_ = false;
    last_job_ = -1;
  }

  // Configure intervals and reference prices while every instrument is closed
  void Configure(uint64_t interval) {
    for (int i = 0; i < kInstruments; ++i) {
      ref_.at(i).interval = interval;
      ref_.at(i).ref_price = 1000000 + 17 * i;
      cfg_.push_back(i);
    }
    while (!cfg_.empty()) Cycle();
  }

  void Open(int i) {
    ref_.Enter(i, true);
    notices_.push_back({kOpState, i, kPhaseCall});
  }

  // Move every book by many changes at once, as a long run of changes between two reads would
  void AddChanges(uint64_t count) {
    for (int i = 0; i < kInstruments; ++i) version_[i] += count;
  }

  void Run(uint64_t cycles) {
    for (uint64_t c = 0; c < cycles; ++c) Cycle();
  }

  // Close everything and let the last jobs finish
  void Quiesce() {
    const int saved = change_percent;
    change_percent = 0;
    for (int i = 0; i < 4000 && (scan_.active || !ops_.empty() || expect_op_ || dut_->job_valid); ++i) Cycle();
    change_percent = saved;
  }

 private:
  struct Scan {
    bool active = false;
    bool started = false;
    int instrument = 0;
    uint64_t version = 0;
    uint64_t epoch = 0;
    uint64_t done_cycle = 0;
    bool abandon = false;
    bool second = false;
    bool second_sent = false;
  };

  void Error(const std::string& what) {
    ++errors_;
    if (errors_ < 20) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
  }

  uint64_t Random(uint64_t n) { return rng_() % n; }

  uint32_t OpenMask() {
    uint32_t mask = 0;
    for (int i = 0; i < kInstruments; ++i)
      if (ref_.at(i).open) mask |= 1u << i;
    return mask;
  }

  // Figures that repeat often, so that publication on change is exercised
  IndFigures Figures(int i, uint64_t version) const {
    IndFigures f;
    const uint64_t key = (version / 4) % figure_spread + 7 * i;
    f.flags = (key % 3 == 0) ? (1u << kFlagRefPrice) : 0;
    if (key % 5 == 0) f.flags |= 1u << 2;
    f.price = (f.flags & (1u << kFlagRefPrice)) ? 0 : 5000 + key;
    f.volume = (key * 11) & kMask48;
    f.imbalance = (key * 3) & kMask48;
    return f;
  }

  void Drive() {
    dut_->time_of_day = time_;
    dut_->ver_version = next_version_;
    dut_->ver_epoch = next_epoch_;
    dut_->ind_cfg_valid = 0;
    dut_->ref_valid = 0;
    dut_->commit_valid = 0;
    for (int w = 0; w < 5; ++w) dut_->commit_data[w] = 0;
    dut_->job_ready = 0;
    dut_->res_valid = 0;
    dut_->res_abandoned = 0;
    dut_->m_op_ready = 0;
    dut_->ind_sync = 0;
    dut_->sync_req = scan_.active && scan_.started && scan_.second;
    dut_->ver_keep = scan_.active && scan_.started && scan_.second;
    dut_->ind_published = 0;
    dut_->ind_dropped = 0;
    dut_->instr_open = OpenMask();
  }

  void Step() {
    clock_->Cycle();
    ++cycle_;
    time_ += time_step;
  }

  void Cycle() {
    Drive();

    // Book changes
    for (int i = 0; i < kInstruments; ++i)
      if (ref_.at(i).open && static_cast<int>(Random(1000)) < change_percent * 10 / kInstruments) ++version_[i];
    if (all_open)
      for (int i = 0; i < kInstruments; ++i) ++version_[i];

    // Configuration and reference prices
    if (!cfg_.empty()) {
      const int i = cfg_.front();
      cfg_.pop_front();
      dut_->ind_cfg_valid = 1;
      dut_->ind_cfg_instrument = i;
      dut_->ind_cfg_interval = static_cast<uint32_t>(ref_.at(i).interval);
      dut_->ref_valid = 1;
      dut_->ref_instrument = i;
      dut_->ref_price = ref_.at(i).ref_price;
    }

    // Phase changes, never for the instrument of the job in progress
    if (notices_.empty() && static_cast<int>(Random(1000)) < toggle_per_mille) {
      const int i = static_cast<int>(Random(kInstruments));
      if (!(scan_.active && scan_.instrument == i) && !(expect_op_ && expect_instr_ == i)) {
        const bool open = !ref_.at(i).open || Random(2);
        ref_.Enter(i, open);
        notices_.push_back({kOpState, i, open ? kPhaseCall : kPhaseClosed});
      }
    }
    if (!notices_.empty()) {
      const auto notice = notices_.front();
      notices_.pop_front();
      dut_->commit_valid = 1;
      set_bits(dut_->commit_data, kCommitCodeLsb, 4, notice.code);
      set_bits(dut_->commit_data, kCommitInstrLsb, 7, notice.instrument);
      set_bits(dut_->commit_data, kCommitPhaseLsb, 3, notice.phase);
      ++epoch_[notice.instrument];
      dut_->instr_open = OpenMask();
    }

    // Indicative ops commit in order after a delay
    if (!ops_.empty() && ops_.front().cycle <= cycle_) {
      const Pending op = ops_.front();
      ops_.pop_front();
      if (op.sync) {
        // A sync op commits: the scan starts at its first one, and a second one ends its price wait
        dut_->ind_sync = 1;
        if (scan_.active && !scan_.started) {
          scan_.started = true;
          scan_.version = dut_->ver_version;
          scan_.epoch = dut_->ver_epoch;
          scan_.done_cycle = cycle_ + 5 + Random(60);
          scan_.second = Random(2);
        } else if (scan_.active && scan_.second && scan_.second_sent) {
          scan_.second = false;
        }
      } else if (op.epoch == (epoch_[op.instrument] & 0xff)) {
        dut_->ind_published = 1;
        dut_->ind_published_instrument = op.instrument;
        ++published_;
        auto& s = ref_.at(op.instrument);
        if (s.published_ever && time_ < s.last_publication + s.interval)
          Error("indicative of instrument " + std::to_string(op.instrument) + " closer than its interval");
        ref_.Publish(op.instrument, op.figures, time_);
      } else {
        dut_->ind_dropped = 1;
        dut_->ind_dropped_instrument = op.instrument;
        ref_.Drop(op.instrument);
        ++dropped_;
      }
    }

    // The scan unit: an uncross ends the job at any time
    bool uncross = static_cast<int>(Random(1000)) < uncross_percent;
    if (scan_.active && (uncross || (scan_.started && !scan_.second && cycle_ >= scan_.done_cycle))) {
      dut_->res_valid = 1;
      dut_->res_instrument = scan_.instrument;
      const bool abandon = uncross || scan_.abandon;
      dut_->res_abandoned = abandon;
      if (abandon) {
        ++abandoned_;
      } else {
        const IndFigures f = Figures(scan_.instrument, scan_.version);
        dut_->res_flags = f.flags;
        dut_->res_price = f.price;
        dut_->res_volume = f.volume;
        dut_->res_imbalance = f.imbalance;
        IndFigures published = f;
        if (f.flags & (1u << kFlagRefPrice)) published.price = ref_.at(scan_.instrument).ref_price;
        expect_op_ = ref_.Finish(scan_.instrument, scan_.version, published);
        expect_instr_ = scan_.instrument;
        expect_figures_ = published;
        expect_version_ = scan_.version & 0xffff;
        expect_epoch_ = scan_.epoch & 0xff;
      }
      scan_.active = false;
    }
    dut_->job_ready = !scan_.active && static_cast<int>(Random(100)) < ready_percent;
    dut_->m_op_ready = static_cast<int>(Random(100)) < ready_percent;

    dut_->eval();
    Sample();
    Step();
  }

  // Check what the scheduler offers and sends in this cycle
  void Sample() {
    if (dut_->ver_instrument >= kInstruments) Error("version read of a missing instrument");
    // The version port answers one cycle later with the book as of this cycle
    if (dut_->ver_keep && scan_.active && dut_->ver_instrument != scan_.instrument)
      Error("version port left the job while the scan unit keeps it");
    next_version_ = static_cast<uint32_t>(version_[dut_->ver_instrument % kInstruments]);
    next_epoch_ = static_cast<uint8_t>(epoch_[dut_->ver_instrument % kInstruments]);

    for (int i = 0; i < kInstruments; ++i) {
      if (ref_.Due(i, version_[i], time_)) {
        if (due_since_[i] == 0) due_since_[i] = cycle_;
        else if (cycle_ - due_since_[i] > kDueBound)
          Error("instrument " + std::to_string(i) + " due and not scanned for too long"), due_since_[i] = cycle_;
      } else {
        due_since_[i] = 0;
      }
    }

    if (dut_->job_valid && dut_->job_ready) {
      const int i = dut_->job_instrument;
      if (i >= kInstruments || !ref_.Due(i, version_[i], time_))
        Error("job offered for instrument " + std::to_string(i) + " that is not due");
      if (expect_op_) Error("job started while a changed figure is unpublished");
      if (first_job_ >= 0 && last_job_ < 0 && i != first_job_)
        Error("first job after reset went to instrument " + std::to_string(i));
      if (check_rotation && last_job_ >= 0 && i != (last_job_ + 1) % kInstruments)
        Error("rotation went from " + std::to_string(last_job_) + " to " + std::to_string(i));
      last_job_ = i;
      due_since_[i % kInstruments] = 0;
      ++jobs_;
      scan_ = Scan();
      scan_.active = true;
      scan_.instrument = i % kInstruments;
      scan_.abandon = static_cast<int>(Random(100)) < abandon_percent;
    }

    if (dut_->m_op_valid && dut_->m_op_ready) {
      const uint64_t code = get_bits(dut_->m_op_data, kOpCodeLsb, 4);
      const int instr = static_cast<int>(get_bits(dut_->m_op_data, kOpInstrLsb, 7));
      const uint64_t flags = get_bits(dut_->m_op_data, kOpFlagsLsb, 8);
      if (code != kOpIndicative) Error("op with code " + std::to_string(code));
      Pending p{cycle_ + 3 + Random(30), instr, false, 0, {}};
      if (flags & (1u << kFlagSync)) {
        if (!scan_.active || instr != scan_.instrument) {
          // A job that an uncross ended before its sync op left still sends it
        } else if (scan_.started) {
          scan_.second_sent = true;
        }
        p.sync = true;
      } else {
      IndFigures f;
      f.price = get_bits(dut_->m_op_data, kOpPriceLsb, 64);
      f.volume = get_bits(dut_->m_op_data, kOpVolumeLsb, 48);
      f.flags = static_cast<uint32_t>(flags);
      f.imbalance = get_bits(dut_->m_op_data, kOpAuxLsb, 48);
      const uint64_t version = get_bits(dut_->m_op_data, kOpAuxLsb + 48, 16);
      const uint64_t epoch = get_bits(dut_->m_op_data, kOpEpochLsb, 8);
      if (!expect_op_) {
        Error("indicative op for instrument " + std::to_string(instr) + " not expected");
      } else {
        if (instr != expect_instr_) Error("indicative op for the wrong instrument");
        if (f != expect_figures_) Error("indicative figures differ from the scan");
        if (version != expect_version_) Error("indicative version is not the version at the scan start");
        if (epoch != expect_epoch_) Error("indicative epoch is not the epoch at the scan start");
      }
      expect_op_ = false;
      p.epoch = epoch;
      p.figures = f;
      }
      ops_.push_back(p);
    }

    if (dut_->ind_published_pulse) ++published_pulses_;
    if (dut_->ind_abandoned_pulse) ++abandoned_pulses_;
  }

 public:
  void CheckCounters() {
    // Pulses come one cycle after their events
    Run(3);
    if (published_pulses_ != published_) Error("published pulses do not match publications");
    if (abandoned_pulses_ != abandoned_) Error("abandoned pulses do not match abandoned scans");
  }

  void ClearCounts() {
    jobs_ = published_ = abandoned_ = dropped_ = 0;
    published_pulses_ = abandoned_pulses_ = 0;
  }

  int jobs() const { return jobs_; }
  int published() const { return published_; }
  int dropped() const { return dropped_; }
  void Expect(bool ok, const std::string& what) {
    if (!ok) Error(what);
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vbw_ind> dut_;
  std::unique_ptr<bw_tb::Clock<Vbw_ind>> clock_;
  bw_tb::Tally tally_;
  std::mt19937_64 rng_;
  IndReference ref_;
  std::vector<uint64_t> version_;
  std::vector<uint64_t> epoch_;
  uint64_t due_since_[kInstruments] = {};
  std::deque<int> cfg_;
  struct Notice {
    uint64_t code;
    int instrument;
    uint64_t phase;
  };
  std::deque<Notice> notices_;
  std::deque<Pending> ops_;
  Scan scan_;
  bool expect_op_ = false;
  int expect_instr_ = 0;
  IndFigures expect_figures_;
  uint64_t expect_version_ = 0;
  uint64_t expect_epoch_ = 0;
  int last_job_ = -1;
  uint32_t next_version_ = 0;
  uint8_t next_epoch_ = 0;
  uint64_t cycle_ = 0;
  uint64_t time_ = 1000;
  int errors_ = 0;
  int jobs_ = 0;
  int published_ = 0;
  int abandoned_ = 0;
  int dropped_ = 0;
  int published_pulses_ = 0;
  int abandoned_pulses_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("bw_ind testbench", seed);

  Bench bench(context.get(), seed);
  bench.RunCase("rotation over every instrument", [&] {
    bench.Reset();
    bench.Configure(0);
    bench.all_open = true;
    bench.abandon_percent = 0;
    bench.toggle_per_mille = 0;
    bench.ready_percent = 100;
    bench.check_rotation = true;
    for (int i = 0; i < kInstruments; ++i) bench.Open(i);
    bench.ClearCounts();
    bench.Run(20000);
    bench.Expect(bench.jobs() > 4 * kInstruments, "too few jobs in rotation");
    bench.check_rotation = false;
    bench.all_open = false;
    bench.Quiesce();
    bench.CheckCounters();
  });
  bench.RunCase("rotation starts at instrument 0 after reset", [&] {
    bench.Reset();
    bench.Configure(0);
    bench.abandon_percent = 0;
    bench.toggle_per_mille = 0;
    bench.ready_percent = 0;
    for (int i = 0; i < kInstruments; ++i) bench.Open(i);
    bench.Run(200);
    bench.ready_percent = 100;
    bench.first_job_ = 0;
    bench.ClearCounts();
    bench.Run(2000);
    bench.first_job_ = -1;
    bench.ready_percent = 70;
    bench.Expect(bench.jobs() > 0, "no job after the instruments opened");
    bench.Quiesce();
    bench.CheckCounters();
  });
  bench.RunCase("publication only on change", [&] {
    bench.Reset();
    bench.Configure(0);
    bench.figure_spread = 1;
    bench.abandon_percent = 0;
    bench.toggle_per_mille = 0;
    bench.change_percent = 60;
    for (int i = 0; i < kInstruments; ++i) bench.Open(i);
    bench.ClearCounts();
    bench.Run(30000);
    bench.Quiesce();
    bench.Expect(bench.published() <= kInstruments, "unchanged figures published again");
    bench.Expect(bench.jobs() > 2 * kInstruments, "too few scans");
    bench.figure_spread = 3;
    bench.change_percent = 20;
    bench.CheckCounters();
  });
  bench.RunCase("minimum interval between publications", [&] {
    bench.Reset();
    bench.Configure(3000);
    bench.figure_spread = 50;
    bench.abandon_percent = 0;
    bench.toggle_per_mille = 0;
    bench.change_percent = 100;
    for (int i = 0; i < kInstruments; ++i) bench.Open(i);
    bench.ClearCounts();
    bench.Run(60000);
    bench.Quiesce();
    bench.Expect(bench.published() >= 10 * kInstruments, "intervals hold publication back too long");
    bench.Expect(bench.published() <= 22 * kInstruments, "intervals let too many through");
    bench.CheckCounters();
  });
  bench.RunCase("abandoned scans stay due", [&] {
    bench.Reset();
    bench.Configure(0);
    bench.abandon_percent = 60;
    bench.uncross_percent = 5;
    bench.toggle_per_mille = 0;
    for (int i = 0; i < kInstruments; ++i) bench.Open(i);
    bench.ClearCounts();
    bench.Run(40000);
    bench.abandon_percent = 10;
    bench.uncross_percent = 0;
    bench.Quiesce();
    bench.CheckCounters();
  });
  bench.RunCase("phase changes forget figures and drop stale ops", [&] {
    bench.Reset();
    bench.Configure(200);
    bench.toggle_per_mille = 40;
    bench.uncross_percent = 2;
    bench.ClearCounts();
    bench.Run(80000);
    bench.toggle_per_mille = 0;
    bench.uncross_percent = 0;
    bench.Quiesce();
    bench.CheckCounters();
  });
  bench.RunCase("changes of a multiple of 2^16 make instruments due", [&] {
    bench.Reset();
    bench.Configure(0);
    bench.abandon_percent = 0;
    bench.toggle_per_mille = 0;
    bench.change_percent = 0;
    for (int i = 0; i < kInstruments; ++i) bench.Open(i);
    bench.Run(3000);
    bench.Quiesce();
    const uint64_t steps[] = {uint64_t(1) << 16, uint64_t(1) << 31};
    for (const uint64_t step : steps) {
      std::printf("  %llu changes on every instrument\n", (unsigned long long)step);
      bench.ClearCounts();
      bench.AddChanges(step);
      bench.Run(3000);
      bench.Quiesce();
      bench.Expect(bench.jobs() == kInstruments, "instruments not scanned once after the changes");
      bench.Expect(bench.published() == kInstruments, "changed figures not published after the changes");
      bench.CheckCounters();
    }
    bench.change_percent = 20;
    bench.abandon_percent = 10;
  });
  bench.RunCase("reset in mid-traffic", [&] {
    bench.Configure(0);
    bench.toggle_per_mille = 10;
    for (int i = 0; i < kInstruments; ++i) bench.Open(i);
    bench.Run(5000);
    bench.Reset();
    bench.Configure(100);
    bench.ClearCounts();
    bench.toggle_per_mille = 10;
    bench.Run(20000);
    bench.toggle_per_mille = 0;
    bench.Quiesce();
    bench.CheckCounters();
  });
  return bench.Done();
}
