// Indicative scans on the scan unit: start view, preemption and port sharing

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vbw_unx.h"
#include "bw_tb.h"

namespace {

constexpr int kInstruments = 4;
constexpr int kRefIndex = 1024;
constexpr int kRows = 32;
constexpr int kWordBits = 64;
constexpr int kRowLatency = 2;
constexpr int kLevelLatency = 3;
constexpr int kAggLatency = 2;
constexpr int kCommitCodeLsb = 0;
constexpr int kCommitInstrLsb = 4;
constexpr int kCommitAuxLsb = 22;
constexpr int kCommitPriceLsb = 86;
constexpr uint64_t kOpUncross = 6;
constexpr uint64_t kOpState = 14;
constexpr int kAggMarketTotalLsb = 46;
constexpr int kAggThroughTotalLsb = 94 + 46;
constexpr int kAggInbandLsb = 282;
constexpr int kAggIoLsb = 330;
constexpr int kAggWords = 12;
constexpr int kPlanes = 4;
constexpr int kFlagNoCross = 1;
constexpr int kFlagRefPrice = 2;
constexpr int kFlagSell = 4;
constexpr int kOutTrade = 0;
constexpr int kOutNoCross = 1;
constexpr uint64_t kWatchdog = 20000;

template <typename Wide>
void set_bits(Wide& wide, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) wide[bit / 32] |= mask;
    else wide[bit / 32] &= ~mask;
  }
}

struct Level {
  uint64_t qty;
  uint32_t head;
};

// One instrument's book as the storage units hold it, by plane: regular buy and sell, then IO buy
// and sell (plane 2 * class + side)
struct Book {
  std::map<int, Level> side[kPlanes];
  uint64_t market[2] = {0, 0};
  uint64_t bits_row[kPlanes][kRows] = {};
  uint64_t Inband(int s) const {
    uint64_t total = 0;
    for (const auto& kv : side[s]) total += kv.second.qty;
    return total;
  }
};

struct Result {
  bool no_cross = false;
  bool ref = false;
  bool sell = false;
  int tick = kRefIndex;
  uint64_t volume = 0;
  uint64_t imbalance = 0;
  uint64_t extra = 0;
};

uint64_t TickPrice(int tick) { return 700000 + 13ull * tick; }
uint32_t HeadHandle(int side, int tick, int serial) {
  return static_cast<uint32_t>(((serial & 3) << 12) | (tick << 1) | side) & 0x7fff;
}

// The auction rules of the specification over one book
Result Auction(const Book& b) {
  std::vector<int> ticks;
  for (int s = 0; s < 2; ++s)
    for (const auto& kv : b.side[s]) ticks.push_back(kv.first);
  ticks.push_back(kRefIndex);
  std::sort(ticks.begin(), ticks.end());
  ticks.erase(std::unique(ticks.begin(), ticks.end()), ticks.end());
  const uint64_t demand_all = b.market[0] + b.Inband(0);
  const uint64_t supply_all = b.market[1] + b.Inband(1);
  struct Cand {
    int tick;
    uint64_t volume;
    uint64_t abs;
    int sign;
  };
  std::vector<Cand> cands;
  for (int p : ticks) {
    uint64_t demand = b.market[0], supply = b.market[1];
    for (const auto& kv : b.side[0])
      if (kv.first >= p) demand += kv.second.qty;
    for (const auto& kv : b.side[1])
      if (kv.first <= p) supply += kv.second.qty;
    const uint64_t volume = std::min(demand, supply);
    const uint64_t abs = demand >= supply ? demand - supply : supply - demand;
    cands.push_back({p, volume, abs, demand > supply ? 1 : (demand < supply ? -1 : 0)});
  }
  uint64_t best_volume = 0;
  for (const auto& c : cands) best_volume = std::max(best_volume, c.volume);
  Result r;
  if (best_volume == 0) {
    r.no_cross = true;
    r.ref = true;
    r.sell = supply_all > demand_all;
    r.imbalance = r.sell ? supply_all - demand_all : demand_all - supply_all;
    return r;
  }
  uint64_t best_abs = UINT64_MAX;
  for (const auto& c : cands)
    if (c.volume == best_volume) best_abs = std::min(best_abs, c.abs);
  std::vector<Cand> tie;
  for (const auto& c : cands)
    if (c.volume == best_volume && c.abs == best_abs) tie.push_back(c);
  bool any_pos = false, any_neg = false;
  for (const auto& c : tie) {
    any_pos |= c.sign > 0;
    any_neg |= c.sign < 0;
  }
  Cand win = tie.front();
  if (any_pos && !any_neg) win = tie.back();
  else if (any_neg && !any_pos) win = tie.front();
  else {
    int best_distance = 1 << 20;
    for (const auto& c : tie) {
      const int distance = std::abs(c.tick - kRefIndex);
      if (distance < best_distance || (distance == best_distance && c.tick > win.tick)) {
        best_distance = distance;
        win = c;
      }
    }
  }
  // The IO side opposite the surplus adds what it can, and the imbalance is what remains
  uint64_t io_opposite = 0;
  if (win.sign > 0)
    for (const auto& kv : b.side[3])
      if (kv.first <= win.tick) io_opposite += kv.second.qty;
  if (win.sign < 0)
    for (const auto& kv : b.side[2])
      if (kv.first >= win.tick) io_opposite += kv.second.qty;
  const uint64_t extra = std::min(win.abs, io_opposite);
  r.tick = win.tick;
  r.volume = win.volume + extra;
  r.imbalance = win.abs - extra;
  r.sell = win.sign < 0 && r.imbalance != 0;
  r.extra = extra;
  r.ref = win.tick == kRefIndex;
  return r;
}

struct Response {
  uint64_t cycle;
  int kind;  // 0 row, 1 level, 2 totals, 3 price
  uint64_t words[kPlanes];
  bool buy_found, sell_found;
  uint64_t buy_qty, sell_qty;
  uint32_t buy_head, sell_head;
  bool io_found[2];
  uint64_t io_qty[2];
  Book totals;
  uint64_t price;
};

struct Write {
  uint64_t cycle;
  bool bitmap;
  int plane;
  int tick;
  bool exists;
  uint64_t qty;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : context_(context), rng_(seed) {
    dut_ = std::make_unique<Vbw_unx>(context_);
    clock_ = std::make_unique<bw_tb::Clock<Vbw_unx>>(dut_.get(), context_);
  }
  ~Bench() { dut_->final(); }

  template <typename F>
  void RunCase(const std::string& name, F body) {
    const int before = errors_;
    std::printf("case %s\n", name.c_str());
    body();
    const bool pass = errors_ == before && !context_->gotError();
    std::printf("  cycle %llu: %d scans, %d matched (%d with IO volume), %d abandoned, %d uncrosses (%d with IO volume)\n",
                (unsigned long long)cycle_, scans_, matched_, io_matched_, abandoned_, uncrosses_, io_uncrosses_);
    tally_.Record(name, pass);
  }
  int Done() { return tally_.Finish(context_); }

  int busy_percent = 30;
  int change_percent = 0;
  int quiet_percent = 30;
  int uncross_per_mille = 0;
  int state_per_mille = 0;
  int levels = 20;
  int bitmap_skew = 2;
  int sync_percent = 50;
  int io_percent = 0;

  void Reset() {
    dut_->rst_n = 0;
    Drive();
    for (int i = 0; i < 4; ++i) Step();
    dut_->rst_n = 1;
    responses_.clear();
    writes_.clear();
    job_ = Job();
    uncross_.clear();
    for (auto& b : books_) b = Book();
  }

  void Fill(int instrument) {
    Book& b = books_[instrument];
    b = Book();
    const int span = 1 + static_cast<int>(Random(4)) * 300;
    for (int i = 0; i < levels; ++i) {
      const int side = static_cast<int>(Random(2));
      const int tick = std::max(1, std::min(2046, kRefIndex - span / 2 + static_cast<int>(Random(span))));
      const int shifted = side == 0 ? tick + static_cast<int>(Random(40)) : tick - static_cast<int>(Random(40));
      const int plane = static_cast<int>(Random(100)) < io_percent ? side + 2 : side;
      SetLevel(b, plane, std::max(1, std::min(2046, shifted)), true, 1 + Random(500));
    }
    b.market[0] = Random(3) == 0 ? Random(300) : 0;
    b.market[1] = Random(3) == 0 ? Random(300) : 0;
  }

  // New books only between jobs, with no engine write in flight
  void FillAll() {
    Finish();
    for (int i = 0; i < kInstruments; ++i) Fill(i);
  }

  void Run(uint64_t cycles) {
    for (uint64_t c = 0; c < cycles; ++c) Cycle();
  }

  void Finish() {
    const int saved_u = uncross_per_mille, saved_s = state_per_mille, saved_c = change_percent;
    uncross_per_mille = state_per_mille = change_percent = 0;
    for (int i = 0; i < 3000 && (job_.state != 0 || dut_->busy || !writes_.empty()); ++i) Cycle();
    uncross_per_mille = saved_u;
    state_per_mille = saved_s;
    change_percent = saved_c;
    if (job_.state != 0) Error("indicative job did not end");
  }

  void ExpectMatches(int at_least) {
    if (matched_ < at_least) Error("only " + std::to_string(matched_) + " scans matched the reference");
  }
  void ExpectIoMatches(int at_least) {
    if (io_matched_ < at_least) Error("only " + std::to_string(io_matched_) + " matched scans had IO volume");
  }
  void ExpectAbandons(int at_least) {
    if (abandoned_ < at_least) Error("only " + std::to_string(abandoned_) + " scans abandoned");
  }
  // Distinct levels changed ahead of the scan's last level read, the most in one matched scan
  void ExpectUnreadChanges(int at_least) {
    std::printf("  at most %d distinct unread levels changed during one matched scan\n", most_changes_);
    if (most_changes_ < at_least)
      Error("at most " + std::to_string(most_changes_) + " unread levels changed during one scan");
  }
  void ExpectAbandonsBelow(int percent) {
    if (abandoned_ * 100 >= percent * std::max(1, scans_))
      Error(std::to_string(abandoned_) + " of " + std::to_string(scans_) + " scans abandoned");
  }
  void ClearCounts() { scans_ = matched_ = io_matched_ = abandoned_ = uncrosses_ = io_uncrosses_ = most_changes_ = 0; }

 private:
  struct Job {
    int state = 0;  // 0 none, 1 offered, 2 waiting for a settled cycle, 3 scanning
    int instrument = 0;
    bool quiet = false;
    bool disturbed = false;
    int changes = 0;
    int frontier = -1;
    std::set<int> unread;
    uint64_t settle_cycle = 0;
    bool armed = false;
    uint64_t start_cycle = 0;
    Book snapshot;
  };

  void Error(const std::string& what) {
    ++errors_;
    if (errors_ < 20) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
  }
  uint64_t Random(uint64_t n) { return rng_() % n; }

  static void SetLevel(Book& b, int plane, int tick, bool exists, uint64_t qty) {
    const int row = tick / kWordBits, bit = tick % kWordBits;
    if (exists) {
      b.side[plane][tick] = {qty, HeadHandle(plane & 1, tick, static_cast<int>(qty))};
      b.bits_row[plane][row] |= 1ull << bit;
    } else {
      b.side[plane].erase(tick);
      b.bits_row[plane][row] &= ~(1ull << bit);
    }
  }

  void Drive() {
    dut_->commit_valid = 0;
    for (int w = 0; w < 5; ++w) dut_->commit_data[w] = 0;
    dut_->lvl_scan_req_ready = 0;
    dut_->lvl_scan_rsp_valid = 0;
    dut_->bmp_scan_req_ready = 0;
    dut_->bmp_scan_rsp_valid = 0;
    dut_->agg_scan_rsp_valid = 0;
    dut_->dec_ready = 1;
    dut_->lvl_change_valid = 0;
    dut_->lvl_change_io = 0;
    dut_->bmp_change_valid = 0;
    dut_->bmp_change_io = 0;
    dut_->ind_sync = sync_next_;
    dut_->ver_version = version_next_;
    dut_->ind_job_valid = 0;
    dut_->price_req_ready = 0;
    dut_->price_rsp_valid = 0;
  }

  void Step() {
    clock_->Cycle();
    ++cycle_;
  }

  void Cycle() {
    Drive();
    const bool engine_busy = static_cast<int>(Random(100)) < busy_percent;

    // Responses due now
    for (auto it = responses_.begin(); it != responses_.end();) {
      if (it->cycle != cycle_) {
        ++it;
        continue;
      }
      if (it->kind == 0) {
        dut_->bmp_scan_rsp_valid = 1;
        dut_->bmp_scan_rsp_buy_word = it->words[0];
        dut_->bmp_scan_rsp_sell_word = it->words[1];
        dut_->bmp_scan_rsp_buy_io_word = it->words[2];
        dut_->bmp_scan_rsp_sell_io_word = it->words[3];
      } else if (it->kind == 1) {
        dut_->lvl_scan_rsp_valid = 1;
        dut_->lvl_scan_rsp_buy_found = it->buy_found;
        dut_->lvl_scan_rsp_sell_found = it->sell_found;
        dut_->lvl_scan_rsp_buy_qty = it->buy_qty;
        dut_->lvl_scan_rsp_sell_qty = it->sell_qty;
        dut_->lvl_scan_rsp_buy_head = it->buy_head;
        dut_->lvl_scan_rsp_sell_head = it->sell_head;
        dut_->lvl_scan_rsp_buy_io_found = it->io_found[0];
        dut_->lvl_scan_rsp_sell_io_found = it->io_found[1];
        dut_->lvl_scan_rsp_buy_io_qty = it->io_qty[0];
        dut_->lvl_scan_rsp_sell_io_qty = it->io_qty[1];
      } else if (it->kind == 2) {
        dut_->agg_scan_rsp_valid = 1;
        for (int w = 0; w < kAggWords; ++w) dut_->agg_scan_rsp_buy_entry[w] = dut_->agg_scan_rsp_sell_entry[w] = 0;
        set_bits(dut_->agg_scan_rsp_buy_entry, kAggMarketTotalLsb, 48, it->totals.market[0]);
        set_bits(dut_->agg_scan_rsp_buy_entry, kAggInbandLsb, 48, it->totals.Inband(0));
        set_bits(dut_->agg_scan_rsp_sell_entry, kAggMarketTotalLsb, 48, it->totals.market[1]);
        set_bits(dut_->agg_scan_rsp_sell_entry, kAggInbandLsb, 48, it->totals.Inband(1));
        set_bits(dut_->agg_scan_rsp_buy_entry, kAggThroughTotalLsb, 48, 0);
        set_bits(dut_->agg_scan_rsp_buy_entry, kAggIoLsb, 48, it->totals.Inband(2));
        set_bits(dut_->agg_scan_rsp_sell_entry, kAggIoLsb, 48, it->totals.Inband(3));
      } else {
        dut_->price_rsp_valid = 1;
        dut_->price_rsp_price = it->price;
      }
      it = responses_.erase(it);
    }

    // Summary port answers a cycle later
    dut_->bmp_scan_sum_buy = sum_[0];
    dut_->bmp_scan_sum_sell = sum_[1];
    dut_->bmp_scan_sum_buy_io = sum_[2];
    dut_->bmp_scan_sum_sell_io = sum_[3];

    // Engine writes of the instrument: level writes carry the change notice
    bool wrote = false;
    // No engine write in a sync op's pulse cycle, whose reads see the tables of the commit
    if (engine_busy && !writes_.empty() && job_.state != 2 && !sync_next_) {
      for (auto it = writes_.begin(); it != writes_.end(); ++it) {
        if (it->cycle > cycle_) continue;
        wrote = true;
        Book& b = books_[pending_instr_];
        if (it->bitmap) {
          dut_->bmp_change_valid = 1;
          dut_->bmp_change_instrument = pending_instr_;
          dut_->bmp_change_side = it->plane & 1;
          dut_->bmp_change_io = it->plane >> 1;
          dut_->bmp_change_tick = it->tick;
          dut_->bmp_change_set = it->exists;
          const int row = it->tick / kWordBits, bit = it->tick % kWordBits;
          if (it->exists) b.bits_row[it->plane][row] |= 1ull << bit;
          else b.bits_row[it->plane][row] &= ~(1ull << bit);
        } else {
          auto found = b.side[it->plane].find(it->tick);
          dut_->lvl_change_valid = 1;
          dut_->lvl_change_instrument = pending_instr_;
          dut_->lvl_change_side = it->plane & 1;
          dut_->lvl_change_io = it->plane >> 1;
          dut_->lvl_change_tick = it->tick;
          dut_->lvl_change_found = found != b.side[it->plane].end();
          dut_->lvl_change_qty = found != b.side[it->plane].end() ? found->second.qty : 0;
          const uint64_t bits = b.bits_row[it->plane][it->tick / kWordBits];
          if (it->exists)
            b.side[it->plane][it->tick] = {it->qty, HeadHandle(it->plane & 1, it->tick, static_cast<int>(it->qty))};
          else b.side[it->plane].erase(it->tick);
          b.bits_row[it->plane][it->tick / kWordBits] = bits;
        }
        writes_.erase(it);
        break;
      }
    }

    // New changes to the instrument of the job
    if (writes_.empty() && uncross_.empty() && job_.state == 3 && !job_.quiet &&
        static_cast<int>(Random(100)) < change_percent) {
      pending_instr_ = job_.instrument;
      const Book& b = books_[pending_instr_];
      const int side = static_cast<int>(Random(2));
      const int plane = static_cast<int>(Random(100)) < io_percent ? side + 2 : side;
      int tick;
      if (!b.side[plane].empty() && Random(2)) {
        auto it = b.side[plane].begin();
        std::advance(it, Random(b.side[plane].size()));
        tick = it->first;
      } else if (Random(3) == 0 && !b.side[plane ^ 2].empty()) {
        // A level of the other class at a tick that already holds one
        auto it = b.side[plane ^ 2].begin();
        std::advance(it, Random(b.side[plane ^ 2].size()));
        tick = it->first;
      } else {
        tick = 1 + static_cast<int>(Random(2046));
      }
      const bool exists = Random(3) != 0;
      const uint64_t qty = 1 + Random(500);
      const bool had = b.side[plane].count(tick) != 0;
      const int skew = static_cast<int>(Random(2 * bitmap_skew + 1)) - bitmap_skew;
      writes_.push_back({cycle_ + std::max(0, -skew), false, plane, tick, exists, qty});
      if (had != exists) {
        Write bw{cycle_ + std::max(0, skew), true, plane, tick, exists, qty};
        if (skew < 0) writes_.push_front(bw);
        else writes_.push_back(bw);
      }
      job_.disturbed = true;
      if (tick > job_.frontier) job_.unread.insert(plane * 4096 + tick);
      job_.changes = static_cast<int>(job_.unread.size());
    }

    // Commit notices: uncrosses and phase changes
    if (static_cast<int>(Random(1000)) < uncross_per_mille && uncross_.size() < 2 && writes_.empty()) {
      const int i = static_cast<int>(Random(kInstruments));
      dut_->commit_valid = 1;
      set_bits(dut_->commit_data, kCommitCodeLsb, 4, kOpUncross);
      set_bits(dut_->commit_data, kCommitInstrLsb, 7, i);
      set_bits(dut_->commit_data, kCommitAuxLsb, 64, 2047ull << 11);
      set_bits(dut_->commit_data, kCommitPriceLsb, 64, TickPrice(kRefIndex));
      uncross_.push_back(i);
      if (job_.state >= 2) job_.disturbed = true;
    } else if (static_cast<int>(Random(1000)) < state_per_mille) {
      dut_->commit_valid = 1;
      set_bits(dut_->commit_data, kCommitCodeLsb, 4, kOpState);
      set_bits(dut_->commit_data, kCommitInstrLsb, 7, job_.instrument);
      if (job_.state >= 2) job_.disturbed = true;
    }

    // Offer a job, then report the engine settled
    if (job_.state == 0 && uncross_.empty() && writes_.empty() && Random(4) == 0) {
      job_ = Job();
      job_.state = 1;
      job_.instrument = static_cast<int>(Random(kInstruments));
      job_.quiet = static_cast<int>(Random(100)) < quiet_percent;
    }
    if (job_.state == 1) {
      dut_->ind_job_valid = 1;
      dut_->ind_job_instrument = job_.instrument;
    }
    // The scan starts at the first sync pulse of its job
    if (job_.state == 2 && dut_->ind_sync) {
      job_.state = 3;
      job_.start_cycle = cycle_;
      job_.snapshot = books_[job_.instrument];
      ++scans_;
    }

    // Low-priority requests wait while the engine holds the port
    dut_->lvl_scan_req_ready = !(dut_->lvl_change_valid) && !engine_busy;
    dut_->bmp_scan_req_ready = !engine_busy;
    dut_->price_req_ready = Random(4) != 0;

    // A sync op commits in a cycle with no write, and its pulse comes a cycle later; the scan unit
    // asks for one at the start and before each price read
    if (wrote) ++version_[pending_instr_];
    version_next_ = version_[job_.instrument];
    const bool wants = (job_.state == 2 && job_.armed) || (job_.state == 3 && dut_->sync_req);
    sync_next_ = wants && !wrote && static_cast<int>(Random(100)) < sync_percent;
    if (job_.state == 2) job_.armed = true;

    dut_->eval();
    Sample(engine_busy);
    Step();
  }

  void Sample(bool engine_busy) {
    (void)engine_busy;
    if (job_.state == 1 && dut_->ind_job_ready) {
      job_.state = 2;
      job_.settle_cycle = cycle_;
    }
    if (dut_->lvl_scan_req_low && !(job_.state >= 2) && dut_->lvl_scan_req_valid)
      Error("low-priority level read without an indicative job");
    if (!dut_->lvl_scan_req_low && dut_->lvl_scan_req_valid) dut_->lvl_scan_req_ready = 1;

    // Grants of the scan ports
    const int instr = dut_->lvl_scan_req_instrument % kInstruments;
    if (dut_->lvl_scan_req_valid && (dut_->lvl_scan_req_ready || !dut_->lvl_scan_req_low)) {
      if (dut_->lvl_scan_req_low && dut_->lvl_change_valid) Error("level read granted with an engine write");
      const Book& b = books_[instr];
      const int tick = dut_->lvl_scan_req_tick;
      if (job_.state == 3 && dut_->lvl_scan_req_low) job_.frontier = std::max(job_.frontier, tick);
      Response r{};
      r.cycle = cycle_ + kLevelLatency;
      r.kind = 1;
      auto bf = b.side[0].find(tick), sf = b.side[1].find(tick);
      r.buy_found = bf != b.side[0].end();
      r.sell_found = sf != b.side[1].end();
      r.buy_qty = r.buy_found ? bf->second.qty : Random(1000);
      r.sell_qty = r.sell_found ? sf->second.qty : Random(1000);
      r.buy_head = r.buy_found ? bf->second.head : 0;
      r.sell_head = r.sell_found ? sf->second.head : 0;
      for (int s = 0; s < 2; ++s) {
        auto io = b.side[2 + s].find(tick);
        r.io_found[s] = io != b.side[2 + s].end();
        r.io_qty[s] = r.io_found[s] ? io->second.qty : Random(1000);
      }
      responses_.push_back(r);
    }
    if (dut_->bmp_scan_req_valid && (!dut_->bmp_scan_req_low || dut_->bmp_scan_req_ready)) {
      const Book& b = books_[dut_->bmp_scan_req_instrument % kInstruments];
      Response r{};
      r.cycle = cycle_ + kRowLatency;
      r.kind = 0;
      for (int plane = 0; plane < kPlanes; ++plane) r.words[plane] = b.bits_row[plane][dut_->bmp_scan_req_row];
      responses_.push_back(r);
    }
    if (dut_->agg_scan_req_valid) {
      Response r{};
      r.cycle = cycle_ + kAggLatency;
      r.kind = 2;
      r.totals = books_[dut_->agg_scan_req_instrument % kInstruments];
      responses_.push_back(r);
    }
    if (dut_->price_req_valid && dut_->price_req_ready) {
      Response r{};
      r.cycle = cycle_ + 1 + Random(2);
      for (const auto& q : responses_)
        if (q.kind == 3) r.cycle = std::max(r.cycle, q.cycle + 1);
      r.kind = 3;
      const int tick = (dut_->price_req_handle >> 1) & 0x7ff;
      r.price = TickPrice(tick);
      responses_.push_back(r);
    }
    const Book& sb = books_[dut_->bmp_scan_sum_instrument % kInstruments];
    for (int plane = 0; plane < kPlanes; ++plane) {
      sum_[plane] = 0;
      for (int row = 0; row < kRows; ++row)
        if (sb.bits_row[plane][row]) sum_[plane] |= 1u << row;
    }

    // Indicative results
    if (dut_->ind_res_valid) {
      if (job_.state < 2) Error("indicative result without a job");
      if (dut_->ind_res_instrument != job_.instrument) Error("indicative result for the wrong instrument");
      if (dut_->ind_res_abandoned) {
        ++abandoned_;
        if (!job_.disturbed) Error("scan abandoned with nothing to disturb it");
      } else {
        if (job_.state != 3) Error("indicative result before its start");
        const Result want = Auction(job_.snapshot);
        const uint32_t flags = dut_->ind_res_flags;
        bool ok = true;
        ok &= ((flags & kFlagNoCross) != 0) == want.no_cross;
        ok &= ((flags & kFlagRefPrice) != 0) == want.ref;
        ok &= ((flags & kFlagSell) != 0) == want.sell;
        ok &= dut_->ind_res_volume == want.volume;
        ok &= dut_->ind_res_imbalance == want.imbalance;
        ok &= dut_->ind_res_price == (want.ref ? 0 : TickPrice(want.tick));
        if (!ok) {
          char text[256];
          std::snprintf(text, sizeof text,
                        "figures: flags %x volume %llu imbalance %llu price %llu, expected tick %d volume %llu "
                        "imbalance %llu%s%s",
                        flags, (unsigned long long)dut_->ind_res_volume, (unsigned long long)dut_->ind_res_imbalance,
                        (unsigned long long)dut_->ind_res_price, want.tick, (unsigned long long)want.volume,
                        (unsigned long long)want.imbalance, want.sell ? " sell" : "", want.no_cross ? " no cross" : "");
          Error(text);
        } else {
          ++matched_;
          if (want.extra != 0) ++io_matched_;
          most_changes_ = std::max(most_changes_, job_.changes);
        }
      }
      job_.state = 0;
    }
    if (job_.state >= 2 && cycle_ > job_.settle_cycle + kWatchdog) {
      Error("indicative job hangs");
      job_.state = 0;
    }

    // Uncross decisions on the current book
    if (dut_->dec_valid && dut_->dec_ready) {
      if (uncross_.empty()) {
        Error("decision without an uncross");
      } else {
        const int i = uncross_.front();
        uncross_.pop_front();
        ++uncrosses_;
        const Result want = Auction(books_[i]);
        const int outcome = dut_->dec_outcome;
        if (dut_->dec_instrument != i) Error("decision for the wrong instrument");
        if (want.no_cross ? outcome != kOutNoCross
                          : (outcome != kOutTrade || dut_->dec_tick != want.tick || dut_->dec_volume != want.volume ||
                             dut_->dec_extra != want.extra))
          Error("uncross decision differs from the reference");
        if (want.extra != 0) ++io_uncrosses_;
      }
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vbw_unx> dut_;
  std::unique_ptr<bw_tb::Clock<Vbw_unx>> clock_;
  bw_tb::Tally tally_;
  std::mt19937_64 rng_;
  Book books_[kInstruments];
  std::deque<Response> responses_;
  std::deque<Write> writes_;
  std::deque<int> uncross_;
  int pending_instr_ = 0;
  bool sync_next_ = false;
  uint32_t version_next_ = 0;
  uint32_t version_[kInstruments] = {};
  Job job_;
  uint32_t sum_[kPlanes] = {};
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int scans_ = 0;
  int matched_ = 0;
  int io_matched_ = 0;
  int io_uncrosses_ = 0;
  int abandoned_ = 0;
  int most_changes_ = 0;
  int uncrosses_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("indicative scan testbench", seed);

  Bench bench(context.get(), seed);
  bench.RunCase("quiet books give the auction's figures", [&] {
    bench.Reset();
    bench.FillAll();
    bench.ClearCounts();
    bench.Run(20000);
    bench.Finish();
    bench.ExpectMatches(50);
  });
  bench.RunCase("busy engine ports slow the scan but not its figures", [&] {
    bench.busy_percent = 85;
    bench.sync_percent = 20;
    bench.FillAll();
    bench.ClearCounts();
    bench.Run(30000);
    bench.Finish();
    bench.ExpectMatches(30);
    bench.busy_percent = 30;
    bench.sync_percent = 50;
  });
  bench.RunCase("changes during the scan keep the start view", [&] {
    bench.change_percent = 30;
    bench.quiet_percent = 0;
    bench.bitmap_skew = 0;
    for (int round = 0; round < 10; ++round) {
      bench.FillAll();
      bench.Run(6000);
    }
    bench.Finish();
    bench.ExpectMatches(40);
  });
  bench.RunCase("bitmap writes ahead of level notices", [&] {
    bench.bitmap_skew = 3;
    bench.ClearCounts();
    for (int round = 0; round < 10; ++round) {
      bench.FillAll();
      bench.Run(6000);
    }
    bench.Finish();
    bench.ExpectMatches(40);
    bench.change_percent = 0;
    bench.quiet_percent = 30;
  });
  bench.RunCase("a deep book changing at many levels keeps its start view", [&] {
    bench.levels = 600;
    bench.change_percent = 15;
    bench.quiet_percent = 0;
    bench.ClearCounts();
    for (int round = 0; round < 6; ++round) {
      bench.FillAll();
      bench.Run(8000);
    }
    bench.Finish();
    bench.ExpectMatches(20);
    bench.ExpectAbandonsBelow(10);
    bench.ExpectUnreadChanges(32);
    bench.levels = 20;
    bench.change_percent = 0;
    bench.quiet_percent = 30;
  });
  bench.RunCase("IO levels give the auction's figures with the extra volume", [&] {
    bench.io_percent = 40;
    bench.ClearCounts();
    for (int round = 0; round < 6; ++round) {
      bench.FillAll();
      bench.Run(4000);
    }
    bench.Finish();
    bench.ExpectMatches(40);
    bench.ExpectIoMatches(5);
  });
  bench.RunCase("changes of IO levels during the scan keep the start view", [&] {
    bench.change_percent = 30;
    bench.quiet_percent = 0;
    bench.bitmap_skew = 3;
    bench.ClearCounts();
    for (int round = 0; round < 12; ++round) {
      bench.FillAll();
      bench.Run(6000);
    }
    bench.Finish();
    bench.ExpectMatches(40);
    bench.ExpectIoMatches(5);
    bench.change_percent = 0;
    bench.quiet_percent = 30;
    bench.bitmap_skew = 2;
  });
  bench.RunCase("a deep book with IO levels changing at many of them keeps its start view", [&] {
    bench.levels = 600;
    bench.change_percent = 15;
    bench.quiet_percent = 0;
    bench.ClearCounts();
    for (int round = 0; round < 6; ++round) {
      bench.FillAll();
      bench.Run(8000);
    }
    bench.Finish();
    bench.ExpectMatches(20);
    bench.ExpectAbandonsBelow(10);
    bench.ExpectUnreadChanges(32);
    bench.levels = 20;
    bench.change_percent = 0;
    bench.quiet_percent = 30;
  });
  bench.RunCase("uncrosses preempt indicative scans", [&] {
    bench.uncross_per_mille = 8;
    bench.ClearCounts();
    for (int round = 0; round < 10; ++round) {
      bench.FillAll();
      bench.Run(5000);
    }
    bench.Finish();
    bench.ExpectAbandons(5);
    bench.uncross_per_mille = 0;
  });
  bench.RunCase("phase changes abandon the scan", [&] {
    bench.state_per_mille = 10;
    bench.ClearCounts();
    bench.FillAll();
    bench.Run(20000);
    bench.Finish();
    bench.ExpectAbandons(5);
    bench.state_per_mille = 0;
  });
  bench.RunCase("reset in mid-scan", [&] {
    bench.FillAll();
    bench.Run(777);
    bench.Reset();
    bench.FillAll();
    bench.ClearCounts();
    bench.Run(5000);
    bench.Finish();
    bench.ExpectMatches(10);
  });
  return bench.Done();
}
