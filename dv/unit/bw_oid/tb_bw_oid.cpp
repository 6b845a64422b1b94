// Order-ID table unit testbench

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vbw_oid_tb_top.h"
#include "oid_ref.h"
#include "bw_tb.h"

using oid::Key;
using oid::LookupResult;
using oid::Notice;

namespace {

constexpr uint8_t kCmdLookup = 0;
constexpr uint8_t kCmdInsert = 1;
constexpr uint8_t kCmdDelete = 2;
constexpr uint8_t kCmdRelease = 3;
constexpr int kResetCycles = 3;
constexpr int kInitSlack = 4;
constexpr uint64_t kSendTimeout = 2000;
constexpr uint64_t kDrainTimeout = 5000;

struct Ports {
  CData *rst_n, *init_done, *req_valid, *req_ready, *req_cmd, *req_session, *req_reserve;
  QData *req_coid;
  SData *req_handle;
  IData *req_location;
  CData *rsp_valid, *rsp_found, *rsp_full;
  SData *rsp_handle;
  IData *rsp_location;
  CData *loc_valid, *loc_ready;
  SData *loc_handle;
  IData *loc_location;
  CData *stash_used;
};

#define BIND_PORTS(top, p)                                                                         \
  Ports {                                                                                          \
    &top->p##_rst_n, &top->p##_init_done, &top->p##_req_valid, &top->p##_req_ready,                \
        &top->p##_req_cmd, &top->p##_req_session, &top->p##_req_reserve, &top->p##_req_coid,      \
        &top->p##_req_handle, &top->p##_req_location, &top->p##_rsp_valid, &top->p##_rsp_found,    \
        &top->p##_rsp_full, &top->p##_rsp_handle, &top->p##_rsp_location, &top->p##_loc_valid,     \
        &top->p##_loc_ready, &top->p##_loc_handle, &top->p##_loc_location, &top->p##_stash_used    \
  }

struct TestAbort : std::runtime_error {
  using std::runtime_error::runtime_error;
};

struct Request {
  uint8_t cmd = kCmdLookup;
  Key key;
  uint16_t handle = 0;
  uint32_t location = 0;
  bool reserve = false;
};

struct Expected {
  LookupResult result;
  bool full = false;
  Key key;
};

struct KeyHash {
  size_t operator()(const Key &k) const { return std::hash<uint64_t>()(k.coid * 31 + k.session); }
};

std::string key_text(const Key &k) {
  char buf[48];
  snprintf(buf, sizeof buf, "%x:%016llx", k.session, (unsigned long long)k.coid);
  return buf;
}

class Bench {
 public:
  Bench(VerilatedContext *ctx, Vbw_oid_tb_top *top, Ports ports, const char *name, int bucket_bits,
        uint64_t seed)
      : ctx_(ctx), top_(top), clock_(top, ctx), p_(ports), name_(name), ref_(bucket_bits), rng_(seed) {}

  const char *name() const { return name_; }
  int bucket_bits() const { return ref_.bucket_bits(); }

  // Hold the other instance quiet
  static void park(Ports p) {
    *p.rst_n = 1;
    *p.req_valid = 0;
    *p.loc_ready = 1;
  }

  // Run one named test case; a watchdog or assertion abort fails it
  bool run(const std::string &test, const std::function<void()> &body) {
    printf("[%s] %s: start\n", name_, test.c_str());
    fflush(stdout);
    errors_ = 0;
    ref_.stats = oid::Stats{};
    uint64_t start = cycle_;
    watchdog_.Start(cycle_);
    try {
      body();
      drain();
    } catch (const TestAbort &e) {
      printf("[%s] %s: aborted: %s\n", name_, test.c_str(), e.what());
      errors_++;
      ctx_->gotError(false);
      ctx_->gotFinish(false);
      try {
        reset_and_init(false);
      } catch (const TestAbort &again) {
        printf("[%s] recovery reset failed: %s\n", name_, again.what());
        recovery_failed_ = true;
      }
    }
    printf("[%s] %s: %llu cycles, %d errors\n", name_, test.c_str(), (unsigned long long)(cycle_ - start), errors_);
    fflush(stdout);
    return errors_ == 0;
  }

  // Reset, then wait for init_done; returns cycles from reset release
  uint64_t reset_and_init(bool hold_request) {
    *p_.req_valid = 0;
    *p_.rst_n = 0;
    for (int i = 0; i < kResetCycles; i++) {
      if (ready_now()) error("req_ready high during reset");
      tick();
    }
    ref_.clear();
    exp_rsp_.clear();
    exp_loc_.clear();
    live_.clear();
    live_index_.clear();
    owed_ = false;
    *p_.rst_n = 1;
    const uint64_t expect = ref_.buckets();
    Request probe;
    probe.key = random_key();
    if (hold_request) present(probe);
    uint64_t waited = 0;
    bool accepted = false;
    for (;;) {
      top_->clk = 0;
      top_->eval();
      bool init = *p_.init_done;
      if (init) break;
      if (*p_.req_ready) error("req_ready high before init_done");
      if (*p_.rsp_valid || *p_.loc_valid) error("response or notice during initialization");
      if (*p_.stash_used != 0) error("stash_used not zero after reset");
      accepted = tick();
      if (accepted) error("request accepted during initialization");
      if (++waited > expect + kInitSlack) abort("init_done never rose");
    }
    if (waited < expect) error("init_done after " + std::to_string(waited) + " cycles, below the bucket count");
    if (hold_request) {
      // The held request must go in the first cycle after init
      if (!tick()) error("request not accepted in the first cycle of init_done");
      *p_.req_valid = 0;
    }
    return waited;
  }

  // Protocol-level operations
  void lookup(Key k, bool reserve = false) {
    Request r;
    r.cmd = kCmdLookup;
    r.key = k;
    r.reserve = reserve;
    send(r);
  }

  void erase_key(Key k) {
    LookupResult where = ref_.lookup(k);
    if (!where.found) abort("harness tried to delete an absent key");
    Request r;
    r.cmd = kCmdDelete;
    r.key = k;
    r.location = where.location;
    send(r);
  }

  // Lookup with reserve, optional deletes while it is pending, then insert or release
  enum class AddResult { kInserted, kReleased, kDuplicate, kFull };
  AddResult add(Key k, bool release = false, const std::vector<Key> &deletes_between = {},
                int settle_gap = 0) {
    lookup(k, true);
    bool owed = owed_;
    bool duplicate = last_lookup_.result.found;
    for (const Key &d : deletes_between) {
      if (ref_.lookup(d).found) erase_key(d);
    }
    wait_responses();
    if (!owed) return duplicate ? AddResult::kDuplicate : AddResult::kFull;
    idle(settle_gap);
    Request r;
    r.cmd = release ? kCmdRelease : kCmdInsert;
    r.key = k;
    r.handle = release ? 0 : take_handle();
    send(r);
    return release ? AddResult::kReleased : AddResult::kInserted;
  }

  // Insert the key whose lookup with reserve is owed
  void add_settle(Key k) {
    if (!owed_) {
      error("no reservation owed for " + key_text(k));
      return;
    }
    Request r;
    r.cmd = kCmdInsert;
    r.key = k;
    r.handle = take_handle();
    send(r);
  }

  void cancel(Key k) {
    lookup(k);
    if (ref_.lookup(k).found) erase_key(k);
  }

  // Lookup every live key and some absent ones; the reference checks the answers
  void check_content(int absent) {
    std::vector<Key> keys;
    for (auto &e : live_) keys.push_back(e);
    for (int i = 0; i < absent; i++) keys.push_back(random_key());
    std::shuffle(keys.begin(), keys.end(), rng_);
    for (const Key &k : keys) lookup(k);
    drain();
    check_stash_count();
  }

  void check_stash_count() {
    top_->clk = 0;
    top_->eval();
    if (int(*p_.stash_used) != ref_.stash_count())
      error("stash_used " + std::to_string(*p_.stash_used) + ", expected " +
            std::to_string(ref_.stash_count()));
  }

  void drain() {
    uint64_t start = cycle_;
    *p_.req_valid = 0;
    while (!exp_rsp_.empty() || !exp_loc_.empty() || !ready_now()) {
      tick();
      if (cycle_ - start > kDrainTimeout) abort("responses or notices missing at drain");
    }
  }

  void wait_responses() {
    uint64_t start = cycle_;
    while (!exp_rsp_.empty()) {
      tick();
      if (cycle_ - start > kDrainTimeout) abort("lookup response missing");
    }
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  bool ready_now() {
    top_->clk = 0;
    top_->eval();
    return *p_.req_ready;
  }

  // Random helpers
  Key random_key() {
    for (;;) {
      Key k{uint8_t(rng_() & 0xF), rng_()};
      if (!live_index_.count(k)) return k;
    }
  }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  int below(int n) { return int(rng_() % uint64_t(n)); }
  std::mt19937_64 &rng() { return rng_; }
  const std::vector<Key> &live() const { return live_; }
  oid::Table &ref() { return ref_; }
  void set_loc_ready_prob(double p) { loc_ready_prob_ = p; }
  bool owed() const { return owed_; }
  const Expected &last_lookup() const { return last_lookup_; }
  uint64_t cycle() const { return cycle_; }
  void error(const std::string &what) {
    errors_++;
    if (errors_ <= 20) printf("[%s] ERROR cycle %llu: %s\n", name_, (unsigned long long)cycle_, what.c_str());
  }
  [[noreturn]] void abort(const std::string &what) { throw TestAbort(what); }
  bool chain_running() {
    top_->clk = 0;
    top_->eval();
    return *p_.init_done && !*p_.req_ready;
  }
  bool recovery_failed() const { return recovery_failed_; }

 private:
  void present(const Request &r) {
    *p_.req_valid = 1;
    *p_.req_cmd = r.cmd;
    *p_.req_session = r.key.session;
    *p_.req_coid = r.key.coid;
    *p_.req_handle = r.handle;
    *p_.req_location = r.location;
    *p_.req_reserve = r.reserve;
    presented_ = r;
  }

  // Present a request until accepted
  void send(const Request &r) {
    present(r);
    uint64_t start = cycle_;
    while (!tick()) {
      if (cycle_ - start > kSendTimeout) abort("request never accepted");
    }
    *p_.req_valid = 0;
    scramble_idle_fields();
  }

  // Idle request fields carry junk, which the table must ignore
  void scramble_idle_fields() {
    *p_.req_cmd = rng_() & 3;
    *p_.req_session = rng_() & 0xF;
    *p_.req_coid = rng_();
    *p_.req_handle = rng_() & 0x7FFF;
    *p_.req_location = rng_() & 0x1FFFF;
    *p_.req_reserve = rng_() & 1;
  }

  uint16_t take_handle() { return uint16_t(next_handle_++ & 0x7FFF); }

  void live_add(const Key &k) {
    live_index_[k] = live_.size();
    live_.push_back(k);
  }
  void live_remove(const Key &k) {
    auto it = live_index_.find(k);
    if (it == live_index_.end()) return;
    size_t i = it->second;
    live_index_.erase(it);
    if (i != live_.size() - 1) {
      live_[i] = live_.back();
      live_index_[live_[i]] = i;
    }
    live_.pop_back();
  }

  // Apply an accepted request to the reference, in acceptance order
  void apply(const Request &r) {
    switch (r.cmd) {
      case kCmdLookup: {
        Expected e;
        e.key = r.key;
        e.result = ref_.lookup(r.key);
        e.full = r.reserve && !e.result.found && ref_.no_room(r.key);
        if (r.reserve && !e.result.found && !e.full) owed_ = true;
        exp_rsp_.push_back(e);
        last_lookup_ = e;
        break;
      }
      case kCmdInsert: {
        for (const Notice &n : ref_.insert(r.key, r.handle)) exp_loc_.push_back(n);
        live_add(r.key);
        owed_ = false;
        break;
      }
      case kCmdDelete: {
        ref_.erase(r.location);
        live_remove(r.key);
        break;
      }
      default:
        owed_ = false;
        break;
    }
  }

  // One clock: sample before the edge, then check against the reference
  bool tick() {
    *p_.loc_ready = uniform() < loc_ready_prob_;
    top_->clk = 0;
    top_->eval();
    bool in_reset = !*p_.rst_n;
    bool accepted = *p_.req_valid && *p_.req_ready;
    bool rsp = *p_.rsp_valid;
    LookupResult got{bool(*p_.rsp_found), uint16_t(*p_.rsp_handle), uint32_t(*p_.rsp_location)};
    bool got_full = *p_.rsp_full;
    bool loc = *p_.loc_valid && *p_.loc_ready;
    Notice notice{uint16_t(*p_.loc_handle), uint32_t(*p_.loc_location)};
    clock_.Rise();
    cycle_++;
    if (ctx_->gotError()) abort("assertion failed");
    if (watchdog_.Expired(cycle_)) abort("test cycle limit reached");
    if (in_reset) return false;
    if (accepted) apply(presented_);
    if (rsp) check_response(got, got_full);
    if (loc) check_notice(notice);
    return accepted;
  }

  void check_response(const LookupResult &got, bool got_full) {
    if (exp_rsp_.empty()) {
      error("unexpected lookup response");
      return;
    }
    Expected e = exp_rsp_.front();
    exp_rsp_.pop_front();
    bool ok = got.found == e.result.found && got_full == e.full;
    if (ok && e.result.found) ok = got.handle == e.result.handle && got.location == e.result.location;
    if (!ok) {
      char buf[256];
      snprintf(buf, sizeof buf,
               "lookup %s: got found %d full %d handle %04x location %05x, expected found %d full %d "
               "handle %04x location %05x",
               key_text(e.key).c_str(), got.found, got_full, got.handle, got.location, e.result.found,
               e.full, e.result.handle, e.result.location);
      error(buf);
    }
  }

  void check_notice(const Notice &got) {
    if (exp_loc_.empty()) {
      error("unexpected location notice");
      return;
    }
    Notice e = exp_loc_.front();
    exp_loc_.pop_front();
    if (got.handle != e.handle || got.location != e.location) {
      char buf[160];
      snprintf(buf, sizeof buf, "notice: got handle %04x location %05x, expected handle %04x location %05x",
               got.handle, got.location, e.handle, e.location);
      error(buf);
    }
  }

  VerilatedContext *ctx_;
  Vbw_oid_tb_top *top_;
  bw_tb::Clock<Vbw_oid_tb_top> clock_;
  Ports p_;
  const char *name_;
  oid::Table ref_;
  std::mt19937_64 rng_;
  std::deque<Expected> exp_rsp_;
  std::deque<Notice> exp_loc_;
  std::vector<Key> live_;
  std::unordered_map<Key, size_t, KeyHash> live_index_;
  Request presented_;
  Expected last_lookup_;
  bool owed_ = false;
  double loc_ready_prob_ = 1.0;
  uint32_t next_handle_ = 1;
  uint64_t cycle_ = 0;
  bw_tb::Watchdog watchdog_{6000000};
  int errors_ = 0;
  bool recovery_failed_ = false;
};

// Keys of one table 0 bucket, by brute force
std::vector<Key> keys_in_bucket0(Bench &b, uint32_t bucket0, size_t count) {
  std::vector<Key> keys;
  while (keys.size() < count) {
    Key k = b.random_key();
    if (b.ref().bucket(k, 0) == bucket0) keys.push_back(k);
  }
  return keys;
}

// Keys that share both buckets, by brute force
std::vector<Key> keys_in_pair_search(Bench &b, size_t count) {
  Key first = b.random_key();
  uint32_t b0 = b.ref().bucket(first, 0);
  uint32_t b1 = b.ref().bucket(first, 1);
  std::vector<Key> keys{first};
  while (keys.size() < count) {
    Key k = b.random_key();
    if (b.ref().bucket(k, 0) == b0 && b.ref().bucket(k, 1) == b1) keys.push_back(k);
  }
  return keys;
}

// Keys that share both buckets, from the null space of the CRCs' linear part
std::vector<Key> keys_in_pair_linear(Bench &b, size_t count) {
  constexpr int kKeyBits = 68;
  const int bits = b.bucket_bits();
  const uint32_t mask = (1u << bits) - 1;
  auto bit_key = [](int j) {
    Key k;
    if (j < 4)
      k.session = uint8_t(1u << j);
    else
      k.coid = 1ull << (j - 4);
    return k;
  };
  auto columns_of = [&](const Key &k) {
    return uint64_t(oid::hash(k, 0) & mask) | (uint64_t(oid::hash(k, 1) & mask) << bits);
  };
  const uint64_t zero_image = columns_of(Key{});
  struct Row {
    uint64_t vec;
    Key comb;
  };
  std::vector<Row> basis;
  std::vector<Key> null_space;
  for (int j = 0; j < kKeyBits; j++) {
    Key comb = bit_key(j);
    uint64_t v = columns_of(comb) ^ zero_image;
    for (const Row &r : basis) {
      uint64_t pivot = r.vec & (~r.vec + 1);
      if (v & pivot) {
        v ^= r.vec;
        comb.session ^= r.comb.session;
        comb.coid ^= r.comb.coid;
      }
    }
    if (v == 0)
      null_space.push_back(comb);
    else
      basis.push_back({v, comb});
  }
  Key base = b.random_key();
  uint32_t b0 = b.ref().bucket(base, 0);
  uint32_t b1 = b.ref().bucket(base, 1);
  std::vector<Key> keys{base};
  while (keys.size() < count) {
    Key k = base;
    for (const Key &d : null_space) {
      if (b.rng()() & 1) {
        k.session ^= d.session;
        k.coid ^= d.coid;
      }
    }
    if (std::find(keys.begin(), keys.end(), k) != keys.end()) continue;
    if (b.ref().bucket(k, 0) != b0 || b.ref().bucket(k, 1) != b1) b.abort("linear key search broke");
    keys.push_back(k);
  }
  return keys;
}

std::vector<Key> keys_in_pair(Bench &b, size_t count) {
  return b.bucket_bits() <= 9 ? keys_in_pair_search(b, count) : keys_in_pair_linear(b, count);
}

void print_stats(Bench &b) {
  const oid::Stats &st = b.ref().stats;
  printf("[%s]   chains %d, longest %d evictions, stash placements %d\n", b.name(), st.chains, st.longest_chain,
         st.stash_placements);
}

// Fail a test whose stimulus missed what it is meant to reach
void require(Bench &b, bool reached, const char *what) {
  if (!reached) b.error(std::string("stimulus did not reach: ") + what);
}

// Test cases

void test_init(Bench &b) {
  uint64_t cycles = b.reset_and_init(true);
  printf("[%s] init_done after %llu cycles\n", b.name(), (unsigned long long)cycles);
  b.check_content(16);
}

void test_basic(Bench &b) {
  std::vector<Key> keys;
  for (int i = 0; i < 40; i++) {
    Key k = b.random_key();
    // Same ID under another session is another key
    if (i % 5 == 4) k = Key{uint8_t((keys.back().session + 1) & 0xF), keys.back().coid};
    keys.push_back(k);
    if (b.add(k) != Bench::AddResult::kInserted) b.error("add of a new key not inserted");
  }
  for (const Key &k : keys) b.lookup(k);
  for (size_t i = 0; i < keys.size(); i += 2) b.cancel(keys[i]);
  for (const Key &k : keys) b.lookup(k);
  // Delete and reinsert the same key
  for (int round = 0; round < 6; round++) {
    const Key &k = keys[1 + 2 * round];
    b.cancel(k);
    b.lookup(k);
    if (b.add(k) != Bench::AddResult::kInserted) b.error("reinsert not inserted");
    b.lookup(k);
  }
  // A duplicate add inserts nothing
  if (b.add(keys[1]) != Bench::AddResult::kDuplicate) b.error("duplicate add not found");
  b.drain();
  b.check_content(40);
}

void random_ops(Bench &b, int ops) {
  for (int i = 0; i < ops; i++) {
    if (i % 1000 == 0) {
      double p = std::vector<double>{1.0, 0.8, 0.4}[b.below(3)];
      b.set_loc_ready_prob(p);
      printf("[%s]   op %d, %zu live, stash %d, loc_ready probability %.1f\n", b.name(), i,
             b.live().size(), b.ref().stash_count(), p);
      fflush(stdout);
    }
    if (b.below(4) == 0) b.idle(b.below(3));
    double r = b.uniform();
    const auto &live = b.live();
    if (r < 0.40 || live.empty()) {
      std::vector<Key> between;
      if (!live.empty() && b.below(4) == 0) between.push_back(live[b.below(live.size())]);
      b.add(b.random_key(), false, between, b.below(3));
    } else if (r < 0.44) {
      b.add(live[b.below(live.size())]);
    } else if (r < 0.48) {
      b.add(b.random_key(), true);
    } else if (r < 0.68) {
      b.cancel(live[b.below(live.size())]);
    } else if (r < 0.73) {
      b.cancel(b.random_key());
    } else if (r < 0.83) {
      int n = 1 + b.below(6);
      for (int j = 0; j < n; j++) b.lookup(b.below(2) ? live[b.below(live.size())] : b.random_key());
    } else if (r < 0.95) {
      Key k = live[b.below(live.size())];
      b.cancel(k);
      b.add(k);
    } else {
      int n = 2 + b.below(2);
      for (int j = 0; j < n && !live.empty(); j++) b.cancel(live[b.below(live.size())]);
    }
  }
  b.set_loc_ready_prob(1.0);
  b.drain();
}

void test_random(Bench &b, int preload, int ops) {
  for (int i = 0; i < preload; i++) b.add(b.random_key());
  random_ops(b, ops);
  b.check_content(200);
}

// Fill to a high load so that chains and the stash are used, then churn
void test_load(Bench &b, size_t target, int churn) {
  int full = 0;
  b.set_loc_ready_prob(0.9);
  while (b.live().size() < target && full < 500) {
    if (b.add(b.random_key()) == Bench::AddResult::kFull) full++;
    if (b.live().size() % 2000 == 0) {
      printf("[%s]   %zu live, stash %d, %d full\n", b.name(), b.live().size(), b.ref().stash_count(), full);
      fflush(stdout);
    }
  }
  b.drain();
  b.check_stash_count();
  printf("[%s]   loaded %zu keys, stash %d, %d full rejects\n", b.name(), b.live().size(),
         b.ref().stash_count(), full);
  random_ops(b, churn);
  b.check_content(100);
  print_stats(b);
}

// Keys on one bucket pair: 8 fill the buckets, 8 more chain into the stash, then full
void test_chain(Bench &b) {
  std::vector<Key> keys = keys_in_pair(b, 20);
  b.set_loc_ready_prob(0.5);
  for (int i = 0; i < 16; i++) {
    if (b.add(keys[i]) != Bench::AddResult::kInserted) b.error("crafted key " + std::to_string(i) + " not inserted");
    b.drain();
    b.check_stash_count();
  }
  if (b.ref().stash_count() != oid::kStashEntries) b.error("stash not full after 16 crafted keys");
  require(b, b.ref().stats.longest_chain == oid::kMaxEvictions, "a chain of the full bound");
  // Full: the add is refused and nothing changes
  if (b.add(keys[16]) != Bench::AddResult::kFull) b.error("add with the stash full was not refused");
  b.check_content(20);
  // Free a stash entry, then the next key chains into it
  for (const Key &k : std::vector<Key>(b.live())) {
    if (b.ref().lookup(k).location & oid::kLocStash) {
      b.cancel(k);
      break;
    }
  }
  if (b.add(keys[16]) != Bench::AddResult::kInserted) b.error("add after freeing a stash entry refused");
  // Free a way, then the next key goes straight in
  for (const Key &k : std::vector<Key>(b.live())) {
    if (!(b.ref().lookup(k).location & oid::kLocStash)) {
      b.cancel(k);
      break;
    }
  }
  if (b.add(keys[17]) != Bench::AddResult::kInserted) b.error("add after freeing a way refused");
  b.set_loc_ready_prob(1.0);
  b.check_content(20);
  print_stats(b);
  // Empty the pair again
  for (const Key &k : std::vector<Key>(b.live())) b.cancel(k);
  b.check_content(20);
}

// Back-to-back operations on one bucket, including deletes inside a reservation
void test_same_bucket(Bench &b) {
  Key seed = b.random_key();
  uint32_t bucket0 = b.ref().bucket(seed, 0);
  std::vector<Key> keys = keys_in_bucket0(b, bucket0, 12);
  for (int gap = 0; gap < 6; gap++) {
    // Fill table 0's bucket
    for (int i = 0; i < 4; i++) b.add(keys[i]);
    // Lookups and deletes one per cycle
    b.lookup(keys[0]);
    b.erase_key(keys[0]);
    b.lookup(keys[0]);
    b.lookup(keys[1]);
    b.erase_key(keys[1]);
    b.lookup(keys[1]);
    b.add(keys[0]);
    b.add(keys[1]);
    // Delete a way of the reserved bucket 0 to 5 cycles after the lookup
    b.lookup(keys[4], true);
    b.idle(gap);
    b.erase_key(keys[2 + (gap & 1)]);
    b.wait_responses();
    b.add_settle(keys[4]);
    b.lookup(keys[4]);
    b.lookup(keys[2 + (gap & 1)]);
    b.drain();
    for (const Key &k : std::vector<Key>(b.live())) b.cancel(k);
    b.drain();
  }
  b.check_content(20);
}

// Lookups and deletes stream at one per cycle, and so do inserts that find room
void test_throughput(Bench &b) {
  for (int i = 0; i < 300; i++) b.add(b.random_key());
  b.drain();
  std::vector<Key> keys(b.live());
  std::shuffle(keys.begin(), keys.end(), b.rng());
  uint64_t start = b.cycle();
  int sent = 0;
  for (size_t i = 0; i < keys.size(); i++) {
    b.lookup(keys[i]);
    sent++;
    if (i % 2 == 0) {
      b.erase_key(keys[i]);
      sent++;
    }
  }
  uint64_t took = b.cycle() - start;
  printf("[%s]   %d lookups and deletes in %llu cycles\n", b.name(), sent, (unsigned long long)took);
  if (took != uint64_t(sent)) b.error("lookup and delete stream slower than one per cycle");
  b.drain();
  // Each insert is accepted the cycle after its response
  int inserts = 0;
  uint64_t stalls = 0;
  for (int i = 0; i < 200; i++) {
    b.lookup(b.random_key(), true);
    b.wait_responses();
    if (!b.owed()) continue;
    uint64_t before = b.cycle();
    b.add_settle(b.last_lookup().key);
    stalls += b.cycle() - before - 1;
    inserts++;
  }
  printf("[%s]   %d inserts, %llu stall cycles\n", b.name(), inserts, (unsigned long long)stalls);
  if (stalls != 0 && b.ref().stats.chains == 0) b.error("insert stalled without a displacement chain");
  b.check_content(50);
}

// Reset while a displacement chain runs
void test_reset_in_chain(Bench &b) {
  b.reset_and_init(false);
  std::vector<Key> keys = keys_in_pair(b, 10);
  for (int i = 0; i < 8; i++) b.add(keys[i]);
  b.drain();
  b.set_loc_ready_prob(0.6);
  b.lookup(keys[8], true);
  b.wait_responses();
  b.add_settle(keys[8]);
  b.idle(2 + b.below(12));
  if (!b.chain_running()) b.error("chain not running when reset was due");
  b.set_loc_ready_prob(1.0);
  b.reset_and_init(true);
  for (int i = 0; i < 10; i++) b.lookup(keys[i]);
  b.drain();
  for (int i = 0; i < 10; i++) b.add(keys[i]);
  b.check_content(20);
}

}  // namespace

int main(int argc, char **argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("bw_oid unit test", seed);

  auto top = std::make_unique<Vbw_oid_tb_top>(ctx.get());
  Ports small_ports = BIND_PORTS(top, small);
  Ports full_ports = BIND_PORTS(top, full);
  Bench::park(small_ports);
  Bench::park(full_ports);

  // Reset both instances before any checker is armed
  *small_ports.rst_n = 0;
  *full_ports.rst_n = 0;
  bw_tb::Clock<Vbw_oid_tb_top> clock(top.get(), ctx.get());
  for (int i = 0; i < kResetCycles; i++) clock.Cycle();
  *small_ports.rst_n = 1;
  *full_ports.rst_n = 1;

  bw_tb::Tally tally;

  Bench small(ctx.get(), top.get(), small_ports, "layout", 9, seed * 2 + 1);
  Bench full(ctx.get(), top.get(), full_ports, "full", 13, seed * 2 + 2);

  auto run = [&](Bench *b, const std::string &test, const std::function<void()> &body) {
    tally.Record(std::string(b->name()) + " " + test, b->run(test, body));
  };

  for (Bench *b : {&small, &full}) {
    bool is_small = b == &small;
    if (small.recovery_failed() || full.recovery_failed()) {
      tally.Record("recovery reset", false);
      break;
    }
    run(b, "init", [&] { test_init(*b); });
    run(b, "basic", [&] { test_basic(*b); });
    run(b, "same bucket", [&] { test_same_bucket(*b); });
    run(b, "chain to the stash", [&] { test_chain(*b); });
    run(b, "throughput", [&] { test_throughput(*b); });
    run(b, "random", [&] { test_random(*b, is_small ? 400 : 1000, is_small ? 6000 : 4000); });
    if (is_small)
      run(b, "high load", [&] {
        test_load(*b, 3950, 4000);
        require(*b, b->ref().stats.chains > 100, "many displacement chains");
        require(*b, b->ref().stats.stash_placements > 8, "stash placements");
      });
    else
      run(b, "order store load", [&] { test_load(*b, 30000, 3000); });
    run(b, "final content", [&] { b->check_content(500); });
    run(b, "reset in a chain", [&] { test_reset_in_chain(*b); });
  }

  top->final();
  return tally.Finish(ctx.get());
}
