// Order store port share unit testbench

#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vbw_ind_port.h"
#include "bw_tb.h"

namespace {

constexpr int kHandleBits = 15;
constexpr uint32_t kHandleMask = (1u << kHandleBits) - 1;
constexpr uint64_t kWatchdogCycles = 200000;

// The order store's walker port answers one cycle after it accepts a request
constexpr int kStoreLatency = 1;

enum Requester { kAlc = 0, kUnx = 1 };
const char* const kNames[2] = {"allocation", "price read"};

// One requester: it holds a request until it is taken, then waits for its answers in order
struct Source {
  bool valid = false;
  uint32_t handle = 0;
  uint64_t offered_at = 0;
  std::deque<uint32_t> outstanding;
  uint64_t sent = 0;
  uint64_t answered = 0;
  uint64_t longest_wait = 0;
};

// The order store's walker port: random ready, in-order answers at its fixed latency
struct Store {
  int ready_percent = 100;
  struct Answer {
    uint64_t due;
    uint32_t handle;
  };
  std::deque<Answer> answers;
  uint64_t taken = 0;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_.reset(new VerilatedContext);
    top_.reset(new Vbw_ind_port(context_.get()));
    clock_.reset(new bw_tb::Clock<Vbw_ind_port>(top_.get(), context_.get()));
    top_->clk = 0;
    top_->rst_n = 0;
    drive_idle();
    top_->eval();
    clock_->Cycle();
  }

  ~Bench() { top_->final(); }

  VerilatedContext* context() { return context_.get(); }

  bool run_case(const char* name, void (Bench::*body)()) {
    errors_ = 0;
    std::printf("case %s\n", name);
    std::fflush(stdout);
    (this->*body)();
    if (bw_tb::TakeAssertion(context_.get())) fail("assertion failed in the design");
    return errors_ == 0;
  }

  // Cases

  // Both ask in the same cycle with the store ready: allocation first, the price read next
  void case_same_cycle() {
    reset(2);
    offer(kAlc, 0x1234);
    offer(kUnx, 0x0abc);
    step();
    expect_taken(kAlc, "same cycle, first");
    step();
    expect_taken(kUnx, "same cycle, second");
    drain();
    expect_order("A U");
  }

  // Both ask while the store is not ready; allocation still goes first when it opens
  void case_same_cycle_stalled() {
    reset(2);
    store_.ready_percent = 0;
    offer(kAlc, 7);
    offer(kUnx, 7);
    for (int i = 0; i < 5; ++i) step();
    if (taken_this_cycle_[kAlc] || taken_this_cycle_[kUnx] || source_[kAlc].sent || source_[kUnx].sent)
      fail("a request was taken while the store was not ready");
    store_.ready_percent = 100;
    step();
    expect_taken(kAlc, "after the stall, first");
    step();
    expect_taken(kUnx, "after the stall, second");
    drain();
    expect_order("A U");
  }

  // A price read waiting for the store is overtaken by an allocation request that
  // arrives before the store opens
  void case_overtake_waiting_read() {
    reset(2);
    store_.ready_percent = 0;
    offer(kUnx, 100);
    step();
    step();
    offer(kAlc, 200);
    step();
    store_.ready_percent = 100;
    step();
    expect_taken(kAlc, "overtaking allocation");
    step();
    expect_taken(kUnx, "waiting price read");
    drain();
    expect_order("A U");
  }

  // A price read taken in one cycle, an allocation request in the next, so the read's
  // answer and the allocation's request meet in one cycle
  void case_answer_meets_request() {
    reset(2);
    offer(kUnx, 5);
    step();
    expect_taken(kUnx, "price read");
    offer(kAlc, 6);
    step();
    expect_taken(kAlc, "allocation behind the read");
    offer(kUnx, 6);
    step();
    expect_taken(kUnx, "second read behind the allocation");
    drain();
    expect_order("U A U");
  }

  // A burst of allocation requests holds the price read off until its first free cycle
  void case_burst_holds_read() {
    reset(2);
    const int burst = 20;
    offer(kAlc, 1);
    offer(kUnx, 999);
    int alc_taken = 0;
    for (int i = 0; i < burst; ++i) {
      step();
      if (taken_this_cycle_[kUnx]) fail("price read taken inside an allocation burst");
      if (taken_this_cycle_[kAlc]) ++alc_taken;
      if (i + 1 < burst) offer(kAlc, 2 + i);
    }
    step();
    expect_taken(kUnx, "price read in the first free cycle");
    std::printf("  price read waited %llu cycles behind %d allocation requests\n",
                static_cast<unsigned long long>(source_[kUnx].longest_wait), alc_taken);
    if (alc_taken != burst) fail("allocation burst stalled");
    drain();
    std::string order;
    for (int i = 0; i < burst; ++i) order += "A ";
    expect_order(order + "U");
  }

  // Allocation on every other cycle, price reads in the gaps, both with the same handles
  void case_interleave() {
    reset(2);
    for (int i = 0; i < 40; ++i) {
      if ((i & 1) == 0) {
        offer(kAlc, static_cast<uint32_t>(i));
      } else {
        offer(kUnx, static_cast<uint32_t>(i - 1));
      }
      step();
      if (!taken_this_cycle_[(i & 1) ? kUnx : kAlc]) fail("request not taken in its own cycle");
    }
    drain();
    std::string order;
    for (int i = 0; i < 20; ++i) order += "A U ";
    order.pop_back();
    expect_order(order);
  }

  // Random offers from both sides against a store whose ready varies
  void case_random() {
    struct Mix {
      const char* name;
      int alc_percent;
      int unx_percent;
      int ready_percent;
    };
    const Mix mixes[] = {{"light, store ready", 20, 20, 100}, {"heavy, store ready", 90, 60, 100},
                         {"both always, store ready", 100, 100, 100}, {"balanced, store 70%", 50, 50, 70},
                         {"heavy, store 30%", 80, 80, 30}, {"read heavy, store 90%", 10, 90, 90}};
    reset(2);
    for (const Mix& mix : mixes) {
      uint64_t before = source_[kAlc].answered + source_[kUnx].answered;
      store_.ready_percent = mix.ready_percent;
      for (int i = 0; i < 20000; ++i) {
        // A stretch of full-rate allocation now and then, as a walker runs
        int alc_percent = (i / 500) % 4 == 3 ? 100 : mix.alc_percent;
        if (!source_[kAlc].valid && static_cast<int>(random(100)) < alc_percent) offer(kAlc, random_handle());
        if (!source_[kUnx].valid && static_cast<int>(random(100)) < mix.unx_percent) offer(kUnx, random_handle());
        step();
      }
      store_.ready_percent = 100;
      drain();
      std::printf("  %s: %llu answers routed\n", mix.name,
                  static_cast<unsigned long long>(source_[kAlc].answered + source_[kUnx].answered - before));
    }
  }

  // Reset with answers due, and requests from both in the first cycle after reset
  void case_reset_mid_traffic() {
    reset(2);
    for (int round = 0; round < 30; ++round) {
      store_.ready_percent = 50 + static_cast<int>(random(51));
      int lead = 1 + static_cast<int>(random(12));
      for (int i = 0; i < lead; ++i) {
        if (!source_[kAlc].valid && random(2)) offer(kAlc, random_handle());
        if (!source_[kUnx].valid && random(2)) offer(kUnx, random_handle());
        step();
      }
      reset(1 + static_cast<int>(random(3)));
      store_.ready_percent = 100;
      offer(kAlc, random_handle());
      offer(kUnx, random_handle());
      step();
      expect_taken(kAlc, "first cycle after reset");
      drain();
    }
    std::printf("  30 resets\n");
  }

 private:
  uint64_t random(uint64_t limit) { return limit ? rng_() % limit : 0; }

  // Handles from a small set, so that both sides often name the same one
  uint32_t random_handle() {
    if (random(4)) return static_cast<uint32_t>(random(8));
    return static_cast<uint32_t>(rng_()) & kHandleMask;
  }

  void fail(const std::string& what) {
    if (errors_ < 8) std::printf("  error at cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
    ++errors_;
  }

  void offer(Requester who, uint32_t handle) {
    Source& source = source_[who];
    if (source.valid) return;
    source.valid = true;
    source.handle = handle & kHandleMask;
    source.offered_at = cycle_;
  }

  void expect_taken(Requester who, const char* what) {
    if (!taken_this_cycle_[who]) fail(std::string(what) + ": " + kNames[who] + " request not taken");
  }

  // Answers in the order they reached the requesters, A for allocation and U for the price read
  void expect_order(const std::string& expected) {
    std::string seen = answer_order_;
    if (!seen.empty()) seen.pop_back();
    if (seen != expected) fail("answer order " + seen + ", expected " + expected);
  }

  void drive_idle() {
    top_->s_alc_req_valid = 0;
    top_->s_alc_req_handle = 0;
    top_->s_unx_req_valid = 0;
    top_->s_unx_req_handle = 0;
    top_->m_req_ready = 0;
    top_->m_rsp_valid = 0;
  }

  // One cycle: drive both requesters and the store, check the share, take the edge
  void step() {
    const bool in_reset = !top_->rst_n;
    const bool store_ready = !in_reset && static_cast<int>(random(100)) < store_.ready_percent;
    const bool store_answers = !store_.answers.empty() && store_.answers.front().due == cycle_;

    top_->s_alc_req_valid = source_[kAlc].valid;
    top_->s_alc_req_handle = source_[kAlc].handle;
    top_->s_unx_req_valid = source_[kUnx].valid;
    top_->s_unx_req_handle = source_[kUnx].handle;
    top_->m_req_ready = store_ready;
    top_->m_rsp_valid = store_answers;
    top_->eval();

    taken_this_cycle_[kAlc] = false;
    taken_this_cycle_[kUnx] = false;
    if (!in_reset) check_cycle(store_ready, store_answers);

    // Take the edge; a reset edge clears the store and both requesters with the share
    clock_->Cycle();
    ++cycle_;
    if (bw_tb::TakeAssertion(context_.get())) fail("assertion failed in the design");
    if (in_reset) {
      store_.answers.clear();
      for (Source& source : source_) {
        source.valid = false;
        source.outstanding.clear();
      }
    }
  }

  void check_cycle(bool store_ready, bool store_answers) {
    const bool alc_valid = source_[kAlc].valid;
    const bool unx_valid = source_[kUnx].valid;
    const bool alc_taken = alc_valid && top_->s_alc_req_ready;
    const bool unx_taken = unx_valid && top_->s_unx_req_ready;
    const bool store_takes = top_->m_req_valid && store_ready;

    // Requests: the store sees exactly the request a requester hands over, allocation first
    if (top_->m_req_valid && !alc_valid && !unx_valid) fail("store request with no requester");
    if (alc_taken && unx_taken) fail("both requests taken in one cycle");
    if (unx_taken && alc_valid) fail("price read taken while allocation asks");
    if (store_takes != (alc_taken || unx_taken))
      fail(store_takes ? "store took a request that no requester handed over"
                       : "requester handed over a request that the store did not take");
    if (store_takes && (alc_taken || unx_taken)) {
      const uint32_t handle = alc_taken ? source_[kAlc].handle : source_[kUnx].handle;
      if (top_->m_req_handle != handle)
        fail("store handle " + std::to_string(top_->m_req_handle) + ", requester's " + std::to_string(handle));
    }

    // The store's free cycles go to the waiting requester in priority order
    if (store_ready && alc_valid && !alc_taken) fail("allocation request held while the store is ready");
    if (store_ready && !alc_valid && unx_valid && !unx_taken) fail("price read held in a free store cycle");

    // Answers: each store answer goes to the requester it belongs to, in the same cycle
    const bool alc_answer = top_->s_alc_rsp_valid;
    const bool unx_answer = top_->s_unx_rsp_valid;
    if (alc_answer && unx_answer) fail("one answer routed to both requesters");
    if (!store_answers && (alc_answer || unx_answer)) fail("answer routed with none from the store");
    if (store_answers) {
      const uint32_t handle = store_.answers.front().handle;
      store_.answers.pop_front();
      if (!alc_answer && !unx_answer) fail("store answer lost");
      for (int who = 0; who < 2; ++who) {
        if (!(who == kAlc ? alc_answer : unx_answer)) continue;
        Source& source = source_[who];
        answer_order_ += who == kAlc ? "A " : "U ";
        if (source.outstanding.empty()) {
          fail(std::string("answer to ") + kNames[who] + ", which has none outstanding");
        } else {
          if (source.outstanding.front() != handle)
            fail(std::string(kNames[who]) + " got the answer for handle " + std::to_string(handle) +
                 ", expected " + std::to_string(source.outstanding.front()));
          source.outstanding.pop_front();
          ++source.answered;
        }
      }
    }

    // Hand over
    if (store_takes) {
      store_.answers.push_back(Store::Answer{cycle_ + kStoreLatency, static_cast<uint32_t>(top_->m_req_handle)});
      ++store_.taken;
    }
    for (int who = 0; who < 2; ++who) {
      if (!(who == kAlc ? alc_taken : unx_taken)) continue;
      Source& source = source_[who];
      source.outstanding.push_back(source.handle);
      ++source.sent;
      const uint64_t wait = cycle_ - source.offered_at;
      if (wait > source.longest_wait) source.longest_wait = wait;
      source.valid = false;
      taken_this_cycle_[who] = true;
    }
  }

  // Run idle until every request is taken and answered
  void drain() {
    bw_tb::Watchdog watchdog(kWatchdogCycles);
    watchdog.Start(cycle_);
    while ((source_[kAlc].valid || source_[kUnx].valid || !store_.answers.empty() ||
            !source_[kAlc].outstanding.empty() || !source_[kUnx].outstanding.empty()) &&
           !watchdog.Expired(cycle_))
      step();
    for (int i = 0; i < 4; ++i) step();
    if (watchdog.Expired(cycle_)) fail("watchdog: requests did not drain");
    for (const Source& source : source_)
      if (!source.outstanding.empty()) fail("requests left unanswered");
  }

  // Hold reset for the given cycles with the store not ready and no requests
  void reset(int cycles) {
    top_->rst_n = 0;
    for (Source& source : source_) source.valid = false;
    for (int i = 0; i < cycles; ++i) step();
    top_->rst_n = 1;
    for (Source& source : source_) {
      source.sent = 0;
      source.answered = 0;
      source.longest_wait = 0;
    }
    answer_order_.clear();
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbw_ind_port> top_;
  std::unique_ptr<bw_tb::Clock<Vbw_ind_port>> clock_;
  Source source_[2];
  Store store_;
  bool taken_this_cycle_[2] = {false, false};
  std::string answer_order_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("bw_ind_port testbench", seed);
  Verilated::fatalOnError(false);
  Bench bench(seed);
  bench.context()->fatalOnError(false);

  bw_tb::Tally tally;
  auto run = [&](const char* name, void (Bench::*body)()) { tally.Record(name, bench.run_case(name, body)); };
  run("same_cycle", &Bench::case_same_cycle);
  run("same_cycle_stalled", &Bench::case_same_cycle_stalled);
  run("overtake_waiting_read", &Bench::case_overtake_waiting_read);
  run("answer_meets_request", &Bench::case_answer_meets_request);
  run("burst_holds_read", &Bench::case_burst_holds_read);
  run("interleave", &Bench::case_interleave);
  run("random", &Bench::case_random);
  run("reset_mid_traffic", &Bench::case_reset_mid_traffic);
  return tally.Finish(bench.context());
}
