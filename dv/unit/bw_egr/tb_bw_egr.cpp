// Egress unit testbench

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>

#include "Vbw_egr.h"
#include "bw_tb.h"

namespace {

constexpr int kChannels = 18;
constexpr int kMessageBytes = 32;
constexpr int kBeatBytes = 16;
constexpr uint8_t kTypeReject = 2;
constexpr int kReasonMax = 22;
constexpr uint64_t kWatchdogCycles = 200000;

struct Message {
  uint8_t bytes[kMessageBytes];
};

// Reference model of channel numbering and beat layout
class EgressModel {
 public:
  void reset() {
    for (auto& next : next_sequence_) next = 1;
    beats_.clear();
    rejects_.clear();
  }

  void accept(const Message& message) {
    Message filled = message;
    uint8_t channel = message.bytes[1];
    uint32_t sequence = 0;
    if (channel < kChannels) sequence = next_sequence_[channel]++;
    for (int b = 0; b < 4; ++b) filled.bytes[8 + b] = static_cast<uint8_t>(sequence >> (8 * b));
    for (int beat = 0; beat < 2; ++beat) {
      Beat expected;
      memcpy(expected.bytes, filled.bytes + beat * kBeatBytes, kBeatBytes);
      expected.last = (beat == 1);
      expected.reject = (beat == 1 && filled.bytes[0] == kTypeReject);
      expected.reason = filled.bytes[2];
      beats_.push_back(expected);
    }
  }

  struct Beat {
    uint8_t bytes[kBeatBytes];
    bool last;
    bool reject;
    uint8_t reason;
  };

  std::deque<Beat> beats_;
  std::deque<uint8_t> rejects_;
  uint32_t next_sequence_[kChannels];
};

class Bench {
 public:
  Bench(uint64_t seed) : rng_(seed) {
    context_.reset(new VerilatedContext);
    top_.reset(new Vbw_egr(context_.get()));
    clock_.reset(new bw_tb::Clock<Vbw_egr>(top_.get(), context_.get()));
    top_->clk = 0;
    top_->rst_n = 0;
    top_->enable = 0;
    top_->s_msg_valid = 0;
    top_->m_axis_tready = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  uint32_t random(uint32_t limit) { return static_cast<uint32_t>(rng_() % limit); }

  Message random_message() {
    Message message;
    for (auto& byte : message.bytes) byte = static_cast<uint8_t>(rng_());
    message.bytes[0] = static_cast<uint8_t>(1 + random(7));
    message.bytes[1] = static_cast<uint8_t>(random(4) == 0 ? random(2) : random(kChannels));
    if (message.bytes[0] == kTypeReject) message.bytes[2] = static_cast<uint8_t>(1 + random(kReasonMax));
    for (int b = 8; b < 12; ++b) message.bytes[b] = 0;
    return message;
  }

  void drive_message(const Message& message) {
    for (int word = 0; word < kMessageBytes / 4; ++word) {
      uint32_t value = 0;
      for (int b = 0; b < 4; ++b) value |= static_cast<uint32_t>(message.bytes[4 * word + b]) << (8 * b);
      top_->s_msg_data[word] = value;
    }
  }

  // Advance one clock, checking what moved at the edge
  void step() {
    top_->eval();
    bool in_moves = top_->rst_n && top_->s_msg_valid && top_->s_msg_ready;
    bool out_moves = top_->rst_n && top_->m_axis_tvalid && top_->m_axis_tready;
    if (top_->rst_n && top_->reject_valid) check_reject(top_->reject_reason);
    if (top_->rst_n && !top_->enable && top_->m_axis_tvalid && !started_) fail("tvalid high before enable");
    if (out_moves) check_beat();
    if (in_moves) {
      model_.accept(pending_);
      have_pending_ = false;
      ++accepted_;
    }
    clock_->Rise();
    clock_->Fall();
    ++cycle_;
    if (top_->m_axis_tvalid) started_ = true;
    if (Verilated::gotError() || context_->gotError()) fail("assertion failed");
    for (auto it = reject_due_.begin(); it != reject_due_.end(); ++it) {
      if (cycle_ > *it + 2) {
        fail("reject pulse missing");
        reject_due_.clear();
        model_.rejects_.clear();
        break;
      }
    }
  }

  void check_beat() {
    if (model_.beats_.empty()) {
      fail("beat with no message expected");
      return;
    }
    EgressModel::Beat expected = model_.beats_.front();
    model_.beats_.pop_front();
    uint8_t got[kBeatBytes];
    for (int word = 0; word < 4; ++word)
      for (int b = 0; b < 4; ++b) got[4 * word + b] = static_cast<uint8_t>(top_->m_axis_tdata[word] >> (8 * b));
    if (memcmp(got, expected.bytes, kBeatBytes) != 0) {
      char text[200];
      snprintf(text, sizeof text, "beat data mismatch at cycle %llu (byte0 %02x/%02x seq %02x%02x/%02x%02x)",
               static_cast<unsigned long long>(cycle_), got[0], expected.bytes[0], got[9], got[8],
               expected.bytes[9], expected.bytes[8]);
      fail(text);
    }
    if (static_cast<bool>(top_->m_axis_tlast) != expected.last) fail("tlast wrong");
    if (top_->m_axis_tkeep != 0xFFFF) fail("tkeep not all ones");
    ++beats_;
    if (expected.reject) {
      model_.rejects_.push_back(expected.reason);
      reject_due_.push_back(cycle_);
    }
  }

  void check_reject(uint8_t reason) {
    if (model_.rejects_.empty()) {
      fail("reject pulse with no reject sent");
      return;
    }
    if (model_.rejects_.front() != reason) fail("reject reason differs");
    model_.rejects_.pop_front();
    reject_due_.pop_front();
  }

  void fail(const std::string& what) {
    if (case_errors_ < 5) printf("  error: %s\n", what.c_str());
    ++case_errors_;
  }

  void apply_reset(int cycles) {
    top_->rst_n = 0;
    top_->s_msg_valid = 0;
    have_pending_ = false;
    // A pulse due inside reset is lost with the counters it would feed
    model_.rejects_.clear();
    reject_due_.clear();
    for (int i = 0; i < cycles; ++i) {
      step();
      if (top_->m_axis_tvalid) fail("tvalid high in reset");
    }
    model_.reset();
    reject_due_.clear();
    top_->rst_n = 1;
    started_ = false;
  }

  // Offer messages and drain, with the given odds of valid and ready in percent
  void traffic(int messages, int valid_pct, int ready_pct, bool count_rate) {
    int offered = 0;
    uint64_t start = cycle_;
    bw_tb::Watchdog watchdog(kWatchdogCycles - 1);
    watchdog.Start(start);
    uint64_t first_beat = 0;
    uint64_t last_beat = 0;
    uint64_t beats_before = beats_;
    accepted_ = 0;
    while ((offered < messages || have_pending_ || !model_.beats_.empty()) && !watchdog.Expired(cycle_)) {
      if (!have_pending_ && offered < messages && static_cast<int>(random(100)) < valid_pct) {
        pending_ = random_message();
        have_pending_ = true;
        ++offered;
      }
      top_->s_msg_valid = have_pending_;
      if (have_pending_) drive_message(pending_);
      top_->m_axis_tready = static_cast<int>(random(100)) < ready_pct;
      top_->eval();
      bool beat = top_->m_axis_tvalid && top_->m_axis_tready;
      if (beat) {
        if (first_beat == 0) first_beat = cycle_;
        last_beat = cycle_;
      }
      step();
    }
    top_->s_msg_valid = 0;
    for (int i = 0; i < 4; ++i) step();
    if (watchdog.Expired(cycle_)) fail("watchdog: traffic did not drain");
    if (!model_.beats_.empty()) fail("messages left undelivered");
    if (count_rate) {
      uint64_t moved = beats_ - beats_before;
      uint64_t span = last_beat - first_beat + 1;
      printf("  %llu beats in %llu cycles\n", static_cast<unsigned long long>(moved),
             static_cast<unsigned long long>(span));
      if (moved != span) fail("bubble between back-to-back messages");
      if (moved != 2ull * static_cast<uint64_t>(messages)) fail("beat count differs from two per message");
    }
  }

  bool run_case(const char* name, void (Bench::*body)()) {
    case_errors_ = 0;
    printf("case %s\n", name);
    fflush(stdout);
    (this->*body)();
    return case_errors_ == 0;
  }

  // Cases
  void case_enable_gate() {
    apply_reset(3);
    top_->enable = 0;
    for (int i = 0; i < 40; ++i) {
      if (!have_pending_) {
        pending_ = random_message();
        have_pending_ = true;
      }
      top_->s_msg_valid = 1;
      drive_message(pending_);
      top_->m_axis_tready = 1;
      step();
      if (top_->m_axis_tvalid) fail("tvalid high while enable is low");
    }
    // Let the held offer go in once enabled
    top_->enable = 1;
    traffic(0, 0, 100, false);
  }

  void case_random_traffic() {
    const int mixes[][2] = {{100, 100}, {60, 70}, {100, 30}, {30, 100}, {90, 50}};
    for (const auto& mix : mixes) {
      printf("  traffic valid %d%% ready %d%%\n", mix[0], mix[1]);
      traffic(800, mix[0], mix[1], false);
    }
  }

  void case_back_to_back() { traffic(500, 100, 100, true); }

  void case_ready_drop() {
    // Offer one message every two cycles, the egress rate, and drop tready for single cycles
    top_->enable = 1;
    traffic(0, 0, 100, false);
    const int messages = 200;
    int drop_at[] = {40 + static_cast<int>(random(40)), 200 + static_cast<int>(random(60))};
    int stalls = 0;
    for (int slot = 0; slot < 2 * messages; ++slot) {
      bool offer = (slot % 2) == 0;
      if (offer && !have_pending_) {
        pending_ = random_message();
        have_pending_ = true;
      }
      top_->s_msg_valid = offer && have_pending_;
      if (top_->s_msg_valid) drive_message(pending_);
      top_->m_axis_tready = !(slot == drop_at[0] || slot == drop_at[1]);
      top_->eval();
      if (top_->s_msg_valid && !top_->s_msg_ready) ++stalls;
      step();
    }
    top_->s_msg_valid = 0;
    traffic(0, 0, 100, false);
    printf("  %d stalled offers\n", stalls);
    if (stalls != 0) fail("a one-cycle ready drop stalled the message input");
  }

  void case_reset_mid_message() {
    for (int round = 0; round < 6; ++round) {
      top_->enable = 1;
      int lead = 20 + static_cast<int>(random(60));
      for (int i = 0; i < lead; ++i) {
        if (!have_pending_) {
          pending_ = random_message();
          have_pending_ = true;
        }
        top_->s_msg_valid = 1;
        drive_message(pending_);
        top_->m_axis_tready = random(2);
        step();
      }
      // Reset when a first beat waits or has just moved
      int guard = 0;
      while (!(top_->m_axis_tvalid && !top_->m_axis_tlast) && guard++ < 200) {
        top_->m_axis_tready = random(2);
        top_->s_msg_valid = have_pending_;
        step();
      }
      apply_reset(1 + static_cast<int>(random(3)));
      // Offer a message in the first cycle after reset
      traffic(40, 100, 100, false);
    }
  }

  VerilatedContext* context() { return context_.get(); }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbw_egr> top_;
  std::unique_ptr<bw_tb::Clock<Vbw_egr>> clock_;
  EgressModel model_;
  Message pending_;
  bool have_pending_ = false;
  bool started_ = false;
  uint64_t cycle_ = 0;
  uint64_t beats_ = 0;
  uint64_t accepted_ = 0;
  std::deque<uint64_t> reject_due_;
  int case_errors_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("bw_egr testbench", seed);
  Verilated::fatalOnError(false);
  Bench bench(seed);
  bench.context()->fatalOnError(false);

  bw_tb::Tally tally;
  auto run = [&](const char* name, void (Bench::*body)()) { tally.Record(name, bench.run_case(name, body)); };
  run("enable_gate", &Bench::case_enable_gate);
  run("random_traffic", &Bench::case_random_traffic);
  run("back_to_back", &Bench::case_back_to_back);
  run("ready_drop", &Bench::case_ready_drop);
  run("reset_mid_message", &Bench::case_reset_mid_message);
  return tally.Finish(bench.context());
}
