// Order-ID proof harness in simulation

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <vector>

#include "Vbw_formal_oid.h"
#include "bw_tb.h"

namespace {

constexpr int kKeyBits = 6;
constexpr int kKeys = 1 << kKeyBits;
constexpr int kStashEntries = 8;
constexpr uint64_t kWatchdog = 2000000;
constexpr int kIdleLimit = 200;

// Request codes and location fields
constexpr int kLookup = 0;
constexpr int kInsert = 1;
constexpr int kDelete = 2;
constexpr int kRelease = 3;
constexpr int kLocStash = 16;
constexpr int kLocTable = 15;
constexpr int kLocBucket = 2;

struct Case {
  const char *name;
  int lookup_percent;
  int delete_percent;
  int release_percent;
  int notice_ready_percent;
  int requests;
  bool reset_midway;
};

struct Pending {
  int key;
  bool reserve;
  bool live;
  uint64_t epoch;
};

class Bench {
 public:
  Bench(VerilatedContext *ctx, Vbw_formal_oid *top, uint64_t seed)
      : ctx_(ctx), top_(top), clock_(top, ctx), rng_(seed) {}

  bool run(const Case &c) {
    printf("%s: start\n", c.name);
    fflush(stdout);
    errors_ = 0;
    lookups_ = inserts_ = deletes_ = fulls_ = notices_ = stash_peak_ = 0;
    watch_ = int(rng_() % kKeys);
    reset();
    int accepted = 0;
    int idle = 0;
    while (accepted < c.requests && errors_ == 0) {
      if (c.reset_midway && accepted == c.requests / 2) {
        printf("%s: reset with %zu keys live\n", c.name, live_.size());
        reset();
        accepted++;
      }
      bool took = step(c);
      accepted += took;
      idle = took ? 0 : idle + 1;
      if (idle > kIdleLimit || watchdog_.Expired(cycle_)) {
        fail("no request accepted for too long", idle);
        break;
      }
    }
    drain();
    if (inserts_ == 0 || deletes_ == 0 || lookups_ == 0) fail("missing traffic", inserts_);
    if (notices_ <= inserts_) fail("no displacement chain moved a key", notices_);
    if (stash_peak_ == 0) fail("the stash was never used", 0);
    printf("%s: %d lookups, %d inserts, %d deletes, %d full, %d notices, stash peak %d, %d errors\n", c.name,
           lookups_, inserts_, deletes_, fulls_, notices_, stash_peak_, errors_);
    return errors_ == 0;
  }

 private:
  int roll() { return int(rng_() % 100); }

  void fail(const char *what, long value) {
    if (errors_ < 10) printf("  cycle %llu: %s (%ld)\n", (unsigned long long)cycle_, what, value);
    errors_++;
  }

  void tick() {
    clock_.Rise();
    cycle_++;
    if (bw_tb::TakeAssertion(ctx_)) fail("assertion failed", 0);
    clock_.Fall();
  }

  void reset() {
    top_->rst_n = 0;
    top_->req_request = 0;
    top_->watch_key = watch_;
    for (int i = 0; i < 4; i++) tick();
    top_->rst_n = 1;
    live_.clear();
    known_.clear();
    pending_.clear();
    owed_ = false;
    reserving_ = false;
    for (int i = 0; i < 64 && !top_->init_done; i++) tick();
    if (!top_->init_done) fail("initialization did not finish", 0);
  }

  // Choose a request the order store could send
  void present(const Case &c) {
    int cmd = kLookup;
    bool request = true;
    int key = (roll() < 20) ? watch_ : int(rng_() % kKeys);
    top_->req_pick_stash = 0;
    top_->req_pick_table = 0;
    top_->req_pick_bucket = 0;
    top_->req_pick_index = 0;
    if (owed_) {
      cmd = (roll() < c.release_percent) ? kRelease : kInsert;
    } else if (!known_.empty() && roll() < c.delete_percent) {
      auto it = known_.begin();
      std::advance(it, rng_() % known_.size());
      uint32_t location = it->second;
      cmd = kDelete;
      key = it->first;
      top_->req_pick_stash = (location >> kLocStash) & 1;
      top_->req_pick_table = (location >> kLocTable) & 1;
      top_->req_pick_bucket = (location >> kLocBucket) & 1;
      top_->req_pick_index = (location & 0x7) & (((location >> kLocStash) & 1) ? 0x7 : 0x3);
    } else if (roll() < c.lookup_percent) {
      cmd = kLookup;
    } else {
      request = false;
    }
    top_->req_request = request;
    top_->req_cmd = cmd;
    top_->req_key = key;
    top_->req_reserve = (cmd == kLookup) && roll() < 60;
    top_->loc_ready = roll() < c.notice_ready_percent;
    presented_key_ = key;
  }

  // Check each answer against the live key set as it stood when the lookup was accepted
  void check_response() {
    if (pending_.empty()) {
      fail("response without a lookup", 0);
      return;
    }
    Pending p = pending_.front();
    pending_.pop_front();
    bool found = top_->rsp_found;
    bool expected = p.live;
    if (found != expected) fail("lookup presence differs from the reference", p.key);
    if (found && int(top_->rsp_handle) != (p.key == watch_ ? 1 : 0)) fail("wrong handle", top_->rsp_handle);
    if (top_->rsp_full && (!p.reserve || found)) fail("full on a lookup that cannot be full", p.key);
    if (found && p.epoch == epoch_) known_[p.key] = top_->rsp_location;
    if (p.reserve) {
      reserving_ = false;
      if (!found && !top_->rsp_full) {
        owed_ = true;
        owed_key_ = p.key;
      }
      fulls_ += top_->rsp_full;
    }
  }

  bool step(const Case &c) {
    present(c);
    top_->eval();
    bool accept = top_->req_valid && top_->req_ready;
    int cmd = top_->req_cmd;
    bool rsp = top_->rsp_valid;
    bool notice = top_->loc_valid && top_->loc_ready;
    if (top_->stash_used > kStashEntries) fail("stash over its size", top_->stash_used);
    stash_peak_ = std::max(stash_peak_, int(top_->stash_used));
    if (rsp) check_response();
    notices_ += notice;
    if (accept) {
      switch (cmd) {
        case kLookup:
          if (owed_ || reserving_) fail("harness let a lookup through while one is owed", 0);
          pending_.push_back({presented_key_, bool(top_->req_reserve), live_.count(presented_key_) != 0, epoch_});
          reserving_ = top_->req_reserve;
          lookups_++;
          break;
        case kInsert:
          if (!owed_) fail("harness let an insert through with nothing owed", 0);
          live_.insert(owed_key_);
          owed_ = false;
          epoch_++;
          known_.clear();
          inserts_++;
          break;
        case kRelease:
          owed_ = false;
          break;
        default:
          live_.erase(presented_key_);
          known_.erase(presented_key_);
          deletes_++;
          break;
      }
    }
    tick();
    return accept;
  }

  void drain() {
    top_->req_request = 0;
    for (int i = 0; i < 32; i++) {
      top_->eval();
      if (top_->rsp_valid) check_response();
      tick();
    }
    if (!pending_.empty()) fail("lookups left without a response", long(pending_.size()));
  }

  VerilatedContext *ctx_;
  Vbw_formal_oid *top_;
  bw_tb::Clock<Vbw_formal_oid> clock_;
  bw_tb::Watchdog watchdog_{kWatchdog};
  std::mt19937_64 rng_;
  std::set<int> live_;
  std::map<int, uint32_t> known_;
  std::deque<Pending> pending_;
  uint64_t cycle_ = 0;
  uint64_t epoch_ = 0;
  bool owed_ = false;
  bool reserving_ = false;
  int owed_key_ = 0;
  int presented_key_ = 0;
  int watch_ = 0;
  int errors_ = 0;
  int lookups_ = 0;
  int inserts_ = 0;
  int deletes_ = 0;
  int fulls_ = 0;
  int notices_ = 0;
  int stash_peak_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("order-ID proof harness", seed);

  auto top = std::make_unique<Vbw_formal_oid>(ctx.get());
  Bench bench(ctx.get(), top.get(), seed);
  const Case cases[] = {
      {"fill the table", 80, 10, 5, 90, 6000, false},
      {"churn", 60, 45, 10, 80, 6000, false},
      {"slow notices", 70, 25, 5, 30, 6000, false},
      {"reset under traffic", 70, 25, 10, 80, 6000, true},
  };
  bw_tb::Tally tally;
  for (const Case &c : cases) tally.Record(c.name, bench.run(c));
  top->final();
  return tally.Finish(ctx.get());
}
