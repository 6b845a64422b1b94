// Equilibrium scan testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbw_unx.h"
#include "bw_tb.h"

namespace {

constexpr int kBandTicks = 2048;
constexpr int kRefIndex = 1024;
constexpr int kRows = 32;
constexpr int kWordBits = 64;
constexpr int kInstruments = 128;
constexpr int kSumLatency = 1;
constexpr int kRowLatency = 2;
constexpr int kLevelLatency = 3;
constexpr int kAggLatency = 2;
constexpr int kBudgetSlack = 30;
constexpr uint64_t kJobWatchdog = 20000;

// Commit notice fields
constexpr int kCommitCodeLsb = 0;
constexpr int kCommitInstrLsb = 4;
constexpr int kCommitPhaseLsb = 11;
constexpr int kCommitAuxLsb = 22;
constexpr int kCommitPriceLsb = 86;
constexpr uint64_t kOpUncross = 6;
constexpr uint64_t kOpFence = 7;
constexpr uint64_t kOpState = 14;

// Side totals entry fields
constexpr int kAggQueueWidth = 94;
constexpr int kAggMarketTotalLsb = 46;
constexpr int kAggThroughTotalLsb = kAggQueueWidth + 46;
constexpr int kAggOutsideTotalLsb = 2 * kAggQueueWidth + 46;
constexpr int kAggInbandLsb = 282;
constexpr int kAggIoLsb = 330;
constexpr int kAggQueueCountLsb = 30;
constexpr int kAggWords = 12;
constexpr int kSideBuy = 0;
constexpr int kSideSell = 1;

// Outcomes
constexpr int kOutTrade = 0;
constexpr int kOutNoCross = 1;
constexpr int kOutExtend = 2;
constexpr int kOutNoTrade = 3;

const char* outcome_name(int outcome) {
  static const char* names[] = {"trade", "no cross", "extend", "no trade"};
  return names[outcome & 3];
}

template <typename Wide>
void set_bits(Wide& wide, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1)
      wide[bit / 32] |= mask;
    else
      wide[bit / 32] &= ~mask;
  }
}

template <typename Wide>
void clear_wide(Wide& wide, int words) {
  for (int i = 0; i < words; ++i) wide[i] = 0;
}

struct Level {
  uint64_t qty = 0;
  uint16_t head = 0;
};

// Queue totals with their order counts; a live order holds at least one lot. IO levels rest in
// the band beside the regular ones and take no part in choosing the price.
struct Book {
  std::map<int, Level> buy;
  std::map<int, Level> sell;
  std::map<int, uint64_t> io_buy;
  std::map<int, uint64_t> io_sell;
  uint64_t buy_market = 0;
  uint64_t buy_through = 0;
  uint64_t buy_outside = 0;
  uint64_t sell_market = 0;
  uint64_t sell_through = 0;
  uint64_t sell_outside = 0;
  int buy_market_count = 0;
  int buy_through_count = 0;
  int buy_outside_count = 0;
  int sell_market_count = 0;
  int sell_through_count = 0;
  int sell_outside_count = 0;
};

// Give each non-empty queue total an order count no larger than the total
void count_orders(Book& book, std::mt19937_64& rng) {
  auto count = [&](uint64_t total) { return total == 0 ? 0 : 1 + static_cast<int>(rng() % std::min<uint64_t>(total, 6)); };
  book.buy_market_count = count(book.buy_market);
  book.buy_through_count = count(book.buy_through);
  book.buy_outside_count = count(book.buy_outside);
  book.sell_market_count = count(book.sell_market);
  book.sell_through_count = count(book.sell_through);
  book.sell_outside_count = count(book.sell_outside);
}

struct Job {
  int instrument = 0;
  Book book;
  int collar_low = 900;
  int collar_high = 1150;
  int ext_count = 0;
  int ext_max = 2;
  int ext_step = 50;
  uint64_t ref_price = 0;
  std::string name;
};

struct Decision {
  int outcome = 0;
  int tick = 0;
  uint64_t volume = 0;
  uint64_t extra = 0;
  int io_side = kSideBuy;
  bool use_ref = false;
  bool beyond = false;
  uint64_t aux = 0;
};

uint64_t job_aux(const Job& job) {
  uint64_t aux = 0;
  aux |= static_cast<uint64_t>(job.collar_low & 0x7ff);
  aux |= static_cast<uint64_t>(job.collar_high & 0x7ff) << 11;
  aux |= static_cast<uint64_t>(job.ext_count & 0xff) << 22;
  aux |= static_cast<uint64_t>(job.ext_max & 0xff) << 30;
  aux |= static_cast<uint64_t>(job.ext_step & 0x7ff) << 38;
  return aux;
}

// Band indices with a level of either class on either side
std::vector<int> level_ticks(const Book& book) {
  std::vector<int> ticks;
  for (auto& entry : book.buy) ticks.push_back(entry.first);
  for (auto& entry : book.sell) ticks.push_back(entry.first);
  for (auto& entry : book.io_buy) ticks.push_back(entry.first);
  for (auto& entry : book.io_sell) ticks.push_back(entry.first);
  std::sort(ticks.begin(), ticks.end());
  ticks.erase(std::unique(ticks.begin(), ticks.end()), ticks.end());
  return ticks;
}

int distinct_prices(const Book& book) { return static_cast<int>(level_ticks(book).size()); }

// IO buys at the band index and above, and IO sells at it and below
uint64_t io_demand_at(const Book& book, int tick) {
  uint64_t total = 0;
  for (auto& entry : book.io_buy)
    if (entry.first >= tick) total += entry.second;
  return total;
}

uint64_t io_supply_at(const Book& book, int tick) {
  uint64_t total = 0;
  for (auto& entry : book.io_sell)
    if (entry.first <= tick) total += entry.second;
  return total;
}

// Brute-force evaluation of the equilibrium rules over every candidate
Decision reference_decision(const Job& job) {
  const Book& book = job.book;
  std::vector<int> candidates;
  for (auto& entry : book.buy) candidates.push_back(entry.first);
  for (auto& entry : book.sell) candidates.push_back(entry.first);
  candidates.push_back(kRefIndex);
  std::sort(candidates.begin(), candidates.end());
  candidates.erase(std::unique(candidates.begin(), candidates.end()), candidates.end());

  struct Point {
    int tick;
    uint64_t volume;
    int64_t surplus;
  };
  std::vector<Point> points;
  for (int p : candidates) {
    uint64_t demand = book.buy_market + book.buy_through;
    uint64_t supply = book.sell_market + book.sell_through;
    for (auto& entry : book.buy)
      if (entry.first >= p) demand += entry.second.qty;
    for (auto& entry : book.sell)
      if (entry.first <= p) supply += entry.second.qty;
    points.push_back({p, std::min(demand, supply), static_cast<int64_t>(demand) - static_cast<int64_t>(supply)});
  }

  uint64_t best_volume = 0;
  for (auto& point : points) best_volume = std::max(best_volume, point.volume);
  Decision decision;
  decision.aux = job_aux(job);

  // The in-band winner: highest volume, lowest absolute surplus, pressure, then the reference
  int chosen = kRefIndex;
  int64_t chosen_surplus = 0;
  if (best_volume != 0) {
    std::vector<Point> remaining;
    for (auto& point : points)
      if (point.volume == best_volume) remaining.push_back(point);
    uint64_t best_abs = UINT64_MAX;
    for (auto& point : remaining) best_abs = std::min(best_abs, static_cast<uint64_t>(std::llabs(point.surplus)));
    std::vector<Point> tied;
    for (auto& point : remaining)
      if (static_cast<uint64_t>(std::llabs(point.surplus)) == best_abs) tied.push_back(point);
    bool all_positive = true;
    bool all_negative = true;
    for (auto& point : tied) {
      if (point.surplus <= 0) all_positive = false;
      if (point.surplus >= 0) all_negative = false;
    }
    if (all_positive) {
      chosen = tied.back().tick;
    } else if (all_negative) {
      chosen = tied.front().tick;
    } else {
      chosen = tied.front().tick;
      int best_distance = INT32_MAX;
      for (auto& point : tied) {
        int distance = std::abs(point.tick - kRefIndex);
        if (distance < best_distance || (distance == best_distance && point.tick > chosen)) {
          best_distance = distance;
          chosen = point.tick;
        }
      }
    }
    for (auto& point : tied)
      if (point.tick == chosen) chosen_surplus = point.surplus;
  }

  // The IO side opposite the surplus fills what it can of it
  uint64_t extra = 0;
  if (chosen_surplus > 0) extra = std::min<uint64_t>(chosen_surplus, io_supply_at(book, chosen));
  if (chosen_surplus < 0) extra = std::min<uint64_t>(-chosen_surplus, io_demand_at(book, chosen));

  // The equilibrium beyond a band edge, and the books with no supply or no demand
  uint64_t total_demand = book.buy_market + book.buy_through;
  uint64_t total_supply = book.sell_market + book.sell_through;
  for (auto& entry : book.buy) total_demand += entry.second.qty;
  for (auto& entry : book.sell) total_supply += entry.second.qty;
  bool beyond_high = best_volume != 0 && chosen_surplus > 0 && book.buy_through_count > 0 &&
                     book.buy_market + book.buy_through >= total_supply;
  bool beyond_low = best_volume != 0 && chosen_surplus < 0 && book.sell_through_count > 0 &&
                    book.sell_market + book.sell_through >= total_demand;
  if (total_supply == 0 && (book.buy_market_count + book.buy_through_count) > 0 && book.sell_outside_count > 0)
    beyond_high = true;
  if (total_demand == 0 && (book.sell_market_count + book.sell_through_count) > 0 && book.buy_outside_count > 0)
    beyond_low = true;

  if (!beyond_high && !beyond_low && best_volume == 0) {
    decision.outcome = kOutNoCross;
    decision.tick = kRefIndex;
    decision.volume = 0;
    decision.use_ref = true;
    return decision;
  }

  bool low;
  bool high;
  if (beyond_high || beyond_low) {
    decision.beyond = true;
    decision.tick = beyond_high ? kBandTicks - 1 : 0;
    decision.volume = beyond_high ? total_supply : total_demand;
    decision.use_ref = false;
    high = beyond_high;
    low = beyond_low;
  } else {
    decision.tick = chosen;
    decision.volume = best_volume;
    decision.use_ref = (chosen == kRefIndex);
    low = chosen < job.collar_low;
    high = chosen > job.collar_high;
  }
  if (!low && !high) {
    decision.outcome = kOutTrade;
    decision.extra = extra;
    decision.volume += extra;
    decision.io_side = chosen_surplus > 0 ? kSideSell : kSideBuy;
  } else if (job.ext_count < job.ext_max) {
    decision.outcome = kOutExtend;
    int new_low = low ? std::max(0, job.collar_low - job.ext_step) : job.collar_low;
    int new_high = high ? std::min(kBandTicks - 1, job.collar_high + job.ext_step) : job.collar_high;
    Job widened = job;
    widened.collar_low = new_low;
    widened.collar_high = new_high;
    widened.ext_count = job.ext_count + 1;
    decision.aux = job_aux(widened) | (static_cast<uint64_t>(high) << 49) |
                   (static_cast<uint64_t>(decision.tick) << 50) | (static_cast<uint64_t>(decision.beyond) << 61);
  } else {
    decision.outcome = kOutNoTrade;
  }
  return decision;
}

struct Pending {
  uint64_t due;
  int instrument;
  int index;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_.reset(new VerilatedContext);
    top_.reset(new Vbw_unx(context_.get()));
    clock_.reset(new bw_tb::Clock<Vbw_unx>(top_.get(), context_.get()));
    idle_inputs();
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < 4; ++i) step();
    top_->rst_n = 1;
  }

  ~Bench() { top_->final(); }

  VerilatedContext* context() { return context_.get(); }

  uint64_t random(uint64_t limit) { return limit ? rng_() % limit : 0; }

  // Random book around a crossing region
  Book random_book(int levels_buy, int levels_sell, int buy_center, int sell_center, int spread, uint64_t qty_max) {
    Book book;
    for (int i = 0; i < levels_buy; ++i) {
      int tick = std::clamp(buy_center + static_cast<int>(random(2 * spread + 1)) - spread, 0, kBandTicks - 1);
      book.buy[tick] = Level{1 + random(qty_max), static_cast<uint16_t>(random(1 << 15))};
    }
    for (int i = 0; i < levels_sell; ++i) {
      int tick = std::clamp(sell_center + static_cast<int>(random(2 * spread + 1)) - spread, 0, kBandTicks - 1);
      book.sell[tick] = Level{1 + random(qty_max), static_cast<uint16_t>(random(1 << 15))};
    }
    if (random(3) == 0) book.buy_market = random(qty_max * 4);
    if (random(3) == 0) book.sell_market = random(qty_max * 4);
    if (random(4) == 0) book.buy_through = random(qty_max * 4);
    if (random(4) == 0) book.sell_through = random(qty_max * 4);
    if (random(3) == 0) book.buy_outside = 1 + random(qty_max);
    if (random(3) == 0) book.sell_outside = 1 + random(qty_max);
    count_orders(book, rng_);
    return book;
  }

  // IO levels on both sides around a center, some at ticks of regular levels and some alone
  void add_io(Book& book, int levels, int center, int spread, uint64_t qty_max) {
    std::vector<int> regular;
    for (auto& entry : book.buy) regular.push_back(entry.first);
    for (auto& entry : book.sell) regular.push_back(entry.first);
    for (int i = 0; i < levels; ++i) {
      int tick = std::clamp(center + static_cast<int>(random(2 * spread + 1)) - spread, 0, kBandTicks - 1);
      if (!regular.empty() && random(3) == 0) tick = regular[random(regular.size())];
      if (random(2)) book.io_buy[tick] = 1 + random(qty_max);
      else book.io_sell[tick] = 1 + random(qty_max);
    }
  }

  // Keep order counts consistent with the totals of directed books
  static void settle_counts(Book& book) {
    auto settle = [](uint64_t total, int& count) {
      if (total == 0) count = 0;
      else if (count == 0) count = 1;
    };
    settle(book.buy_market, book.buy_market_count);
    settle(book.buy_through, book.buy_through_count);
    settle(book.buy_outside, book.buy_outside_count);
    settle(book.sell_market, book.sell_market_count);
    settle(book.sell_through, book.sell_through_count);
    settle(book.sell_outside, book.sell_outside_count);
  }

  // Through orders on one side that reach the whole other side, so the book may cross beyond the band
  void add_heavy_through(Book& book, bool buy_side) {
    uint64_t other = 0;
    for (auto& entry : (buy_side ? book.sell : book.buy)) other += entry.second.qty;
    other += buy_side ? book.sell_market + book.sell_through : book.buy_market + book.buy_through;
    uint64_t market = buy_side ? book.buy_market : book.sell_market;
    uint64_t need = other > market ? other - market : 0;
    // Sometimes fall one short, or land exactly on the other side's total
    uint64_t through = need + (random(3) == 0 ? 0 : random(need / 4 + 2));
    if (random(5) == 0 && through > 1) --through;
    if (buy_side) book.buy_through = through;
    else book.sell_through = through;
    count_orders(book, rng_);
  }

  Job random_job(const std::string& name) {
    Job job;
    job.name = name;
    job.instrument = static_cast<int>(random(kInstruments));
    uint64_t qty_max = random(3) == 0 ? (1ull << 36) : (random(2) ? 1000000 : 50);
    int levels = static_cast<int>(random(4)) == 0 ? static_cast<int>(random(600)) : static_cast<int>(random(60));
    int center = 600 + static_cast<int>(random(850));
    int gap = static_cast<int>(random(80)) - 30;
    int spread = 5 + static_cast<int>(random(200));
    job.book = random_book(levels, levels, center + gap, center - gap, spread, qty_max);
    if (random(4) == 0) add_heavy_through(job.book, random(2) == 0);
    if (random(2) == 0) add_io(job.book, 1 + static_cast<int>(random(levels + 20)), center, spread + 40, qty_max);
    job.collar_low = 1024 - static_cast<int>(random(400));
    job.collar_high = 1024 + static_cast<int>(random(400));
    job.ext_max = static_cast<int>(random(4));
    job.ext_count = static_cast<int>(random(job.ext_max + 1));
    job.ext_step = static_cast<int>(random(600));
    job.ref_price = rng_();
    return job;
  }

  // Run a list of jobs, with notices spaced by the given gaps, and check each decision
  bool run_jobs(std::vector<Job> jobs, const std::vector<int>& gaps, int ready_percent, int reset_at = -1) {
    for (Job& job : jobs) settle_counts(job.book);
    jobs_ = jobs;
    int next_notice = 0;
    uint64_t notice_due = cycle_ + (gaps.empty() ? 0 : gaps[0]);
    std::vector<uint64_t> notice_cycle(jobs.size(), 0);
    std::vector<bool> notice_idle(jobs.size(), false);
    size_t decided = 0;
    bool ok = true;
    uint64_t start = cycle_;
    bw_tb::Watchdog watchdog(kJobWatchdog * jobs.size());
    watchdog.Start(start);
    uint64_t previous_taken = 0;
    probes_.clear();
    while (decided < jobs.size()) {
      if (watchdog.Expired(cycle_)) {
        printf("  FAIL %s: watchdog, %zu of %zu decisions\n", jobs[0].name.c_str(), decided, jobs.size());
        return false;
      }
      if (reset_at >= 0 && cycle_ - start == static_cast<uint64_t>(reset_at)) {
        // Reset in mid-scan: everything queued is dropped
        top_->rst_n = 0;
        idle_inputs();
        scheduled_rows_.clear();
        scheduled_levels_.clear();
        scheduled_aggs_.clear();
        step();
        step();
        top_->rst_n = 1;
        first_valid_cycle_ = 0;
        printf("  reset at cycle %d of the job, scan restarts\n", reset_at);
        return true;
      }
      idle_inputs();
      drive_responses();
      if (next_notice < static_cast<int>(jobs.size()) && cycle_ >= notice_due) {
        const Job& job = jobs[next_notice];
        clear_wide(top_->commit_data, 5);
        set_bits(top_->commit_data, kCommitCodeLsb, 4, kOpUncross);
        set_bits(top_->commit_data, kCommitInstrLsb, 7, job.instrument);
        set_bits(top_->commit_data, kCommitAuxLsb, 64, job_aux(job) | (random(2) ? (0x3full << 50) : 0));
        set_bits(top_->commit_data, kCommitPriceLsb, 64, job.ref_price);
        top_->commit_valid = 1;
        notice_cycle[next_notice] = cycle_;
        notice_idle[next_notice] = !top_->busy;
        ++next_notice;
        if (next_notice < static_cast<int>(jobs.size()))
          notice_due = cycle_ + 1 + (next_notice < static_cast<int>(gaps.size()) ? gaps[next_notice] : 0);
      } else if (random(20) == 0) {
        // Notices of other ops must be ignored
        clear_wide(top_->commit_data, 5);
        set_bits(top_->commit_data, kCommitCodeLsb, 4, random(2) ? kOpFence : kOpState);
        set_bits(top_->commit_data, kCommitInstrLsb, 7, random(kInstruments));
        set_bits(top_->commit_data, kCommitPhaseLsb, 3, random(8));
        top_->commit_valid = 1;
      }
      top_->dec_ready = static_cast<int>(random(100)) < ready_percent;
      top_->eval();
      sample_requests();
      if (top_->dec_valid && first_valid_cycle_ == 0) first_valid_cycle_ = cycle_;
      if (top_->dec_valid && top_->dec_ready) {
        const Job& job = jobs[decided];
        if (!check_decision(job, notice_cycle[decided], notice_idle[decided], previous_taken)) ok = false;
        previous_taken = cycle_;
        first_valid_cycle_ = 0;
        ++decided;
      }
      step();
    }
    return ok;
  }

  bool check_decision(const Job& job, uint64_t notice, bool idle, uint64_t previous_taken) {
    Decision expected = reference_decision(job);
    bool ok = true;
    auto fail = [&](const char* what, uint64_t got, uint64_t want) {
      printf("  FAIL %s: %s got %llu expected %llu\n", job.name.c_str(), what, static_cast<unsigned long long>(got),
             static_cast<unsigned long long>(want));
      ok = false;
    };
    if (top_->dec_instrument != job.instrument) fail("instrument", top_->dec_instrument, job.instrument);
    if (top_->dec_outcome != expected.outcome) fail("outcome", top_->dec_outcome, expected.outcome);
    if (top_->dec_tick != expected.tick) fail("tick", top_->dec_tick, expected.tick);
    if (top_->dec_volume != expected.volume) fail("volume", top_->dec_volume, expected.volume);
    if (top_->dec_extra != expected.extra) fail("extra volume", top_->dec_extra, expected.extra);
    if (expected.outcome == kOutTrade && top_->dec_io_side != expected.io_side)
      fail("IO side", top_->dec_io_side, expected.io_side);
    if (top_->dec_use_ref != expected.use_ref) fail("use_ref", top_->dec_use_ref, expected.use_ref);
    if (top_->dec_beyond != expected.beyond) fail("beyond", top_->dec_beyond, expected.beyond);
    if (top_->dec_ref_price != job.ref_price) fail("reference price", top_->dec_ref_price, job.ref_price);
    if (top_->dec_aux != expected.aux) fail("aux", top_->dec_aux, expected.aux);
    if (!expected.use_ref && !expected.beyond) {
      auto buy = job.book.buy.find(expected.tick);
      auto sell = job.book.sell.find(expected.tick);
      bool head_ok = (buy != job.book.buy.end() && buy->second.head == top_->dec_head) ||
                     (sell != job.book.sell.end() && sell->second.head == top_->dec_head);
      if (!head_ok) fail("head of a level at the tick", top_->dec_head, 0);
    }

    // Probes cover exactly the band indices with a level of either class and the reference,
    // ascending, one per cycle
    std::vector<int> candidates = level_ticks(job.book);
    candidates.push_back(kRefIndex);
    std::sort(candidates.begin(), candidates.end());
    candidates.erase(std::unique(candidates.begin(), candidates.end()), candidates.end());
    std::vector<int> probed;
    uint64_t first_probe = 0;
    uint64_t last_probe = 0;
    while (!probes_.empty() && probes_.front().instrument == job.instrument &&
           probed.size() < candidates.size()) {
      if (probed.empty()) first_probe = probes_.front().due;
      last_probe = probes_.front().due;
      probed.push_back(probes_.front().index);
      probes_.pop_front();
    }
    if (probed != candidates) {
      printf("  FAIL %s: probed %zu ticks, expected the %zu candidates in ascending order\n", job.name.c_str(),
             probed.size(), candidates.size());
      ok = false;
    }
    if (!probed.empty() && last_probe - first_probe + 1 > candidates.size() + 2) {
      printf("  FAIL %s: %zu probes took %llu cycles\n", job.name.c_str(), candidates.size(),
             static_cast<unsigned long long>(last_probe - first_probe + 1));
      ok = false;
    }

    // Budget from the notice for a trigger that found the unit idle
    int prices = distinct_prices(job.book);
    uint64_t latency = first_valid_cycle_ - notice;
    uint64_t budget = static_cast<uint64_t>(prices) + kBudgetSlack;
    if (idle) {
      worst_margin_ = std::min(worst_margin_, static_cast<int64_t>(budget) - static_cast<int64_t>(latency));
      if (latency > budget) {
        printf("  FAIL %s: decision %llu cycles after the notice, budget L + %d = %llu\n", job.name.c_str(),
               static_cast<unsigned long long>(latency), kBudgetSlack, static_cast<unsigned long long>(budget));
        ok = false;
      }
    } else if (previous_taken != 0) {
      uint64_t queued = first_valid_cycle_ - previous_taken;
      if (queued > budget) {
        printf("  FAIL %s: queued job decided %llu cycles after the previous one was taken\n", job.name.c_str(),
               static_cast<unsigned long long>(queued));
        ok = false;
      }
    }
    ++outcomes_[top_->dec_outcome & 3];
    if (top_->dec_beyond) ++beyond_;
    if (verbose_ || !ok)
      printf("  %s: instrument %d, L %d, %s at %d%s, volume %llu (extra %llu), %llu cycles\n", job.name.c_str(),
             job.instrument, prices, outcome_name(top_->dec_outcome), top_->dec_tick,
             top_->dec_beyond ? " beyond the band" : "", static_cast<unsigned long long>(top_->dec_volume),
             static_cast<unsigned long long>(top_->dec_extra), static_cast<unsigned long long>(latency));
    if (top_->dec_extra != 0) ++io_trades_;
    return ok;
  }

  void idle_inputs() {
    top_->commit_valid = 0;
    clear_wide(top_->commit_data, 5);
    top_->lvl_scan_rsp_valid = 0;
    top_->lvl_scan_req_ready = 1;
    top_->bmp_scan_req_ready = 1;
    top_->lvl_change_valid = 0;
    top_->lvl_change_io = 0;
    top_->bmp_change_valid = 0;
    top_->bmp_change_io = 0;
    top_->ind_sync = 0;
    top_->ver_version = 0;
    top_->ind_job_valid = 0;
    top_->price_req_ready = 0;
    top_->price_rsp_valid = 0;
    top_->lvl_scan_rsp_buy_found = random(2);
    top_->lvl_scan_rsp_sell_found = random(2);
    top_->lvl_scan_rsp_buy_qty = rng_() & 0xffffffffffffull;
    top_->lvl_scan_rsp_sell_qty = rng_() & 0xffffffffffffull;
    top_->lvl_scan_rsp_buy_io_found = random(2);
    top_->lvl_scan_rsp_sell_io_found = random(2);
    top_->lvl_scan_rsp_buy_io_qty = rng_() & 0xffffffffffffull;
    top_->lvl_scan_rsp_sell_io_qty = rng_() & 0xffffffffffffull;
    top_->bmp_scan_rsp_valid = 0;
    top_->bmp_scan_rsp_buy_word = rng_();
    top_->bmp_scan_rsp_sell_word = rng_();
    top_->bmp_scan_rsp_buy_io_word = rng_();
    top_->bmp_scan_rsp_sell_io_word = rng_();
    top_->agg_scan_rsp_valid = 0;
    top_->dec_ready = 0;
  }

  const Book* book_of(int instrument) {
    for (auto& job : jobs_)
      if (job.instrument == instrument) return &job.book;
    return nullptr;
  }

  template <typename Side>
  uint64_t row_word(const Side& side, int row) {
    uint64_t word = 0;
    for (auto& entry : side)
      if (entry.first / kWordBits == row) word |= 1ull << (entry.first % kWordBits);
    return word;
  }

  template <typename Side>
  uint32_t summary(const Side& side) {
    uint32_t rows = 0;
    for (auto& entry : side) rows |= 1u << (entry.first / kWordBits);
    return rows;
  }

  // Present the responses due in this cycle
  void drive_responses() {
    const Book* sum_book = book_of(sum_instrument_);
    top_->bmp_scan_sum_buy = sum_book ? summary(sum_book->buy) : static_cast<uint32_t>(rng_());
    top_->bmp_scan_sum_sell = sum_book ? summary(sum_book->sell) : static_cast<uint32_t>(rng_());
    top_->bmp_scan_sum_buy_io = sum_book ? summary(sum_book->io_buy) : static_cast<uint32_t>(rng_());
    top_->bmp_scan_sum_sell_io = sum_book ? summary(sum_book->io_sell) : static_cast<uint32_t>(rng_());
    while (!scheduled_rows_.empty() && scheduled_rows_.front().due == cycle_) {
      const Book* book = book_of(scheduled_rows_.front().instrument);
      int row = scheduled_rows_.front().index;
      top_->bmp_scan_rsp_valid = 1;
      top_->bmp_scan_rsp_buy_word = book ? row_word(book->buy, row) : 0;
      top_->bmp_scan_rsp_sell_word = book ? row_word(book->sell, row) : 0;
      top_->bmp_scan_rsp_buy_io_word = book ? row_word(book->io_buy, row) : 0;
      top_->bmp_scan_rsp_sell_io_word = book ? row_word(book->io_sell, row) : 0;
      scheduled_rows_.pop_front();
    }
    while (!scheduled_levels_.empty() && scheduled_levels_.front().due == cycle_) {
      const Book* book = book_of(scheduled_levels_.front().instrument);
      int tick = scheduled_levels_.front().index;
      top_->lvl_scan_rsp_valid = 1;
      auto buy = book ? book->buy.find(tick) : std::map<int, Level>::const_iterator();
      auto sell = book ? book->sell.find(tick) : std::map<int, Level>::const_iterator();
      bool buy_found = book && buy != book->buy.end();
      bool sell_found = book && sell != book->sell.end();
      top_->lvl_scan_rsp_buy_found = buy_found;
      top_->lvl_scan_rsp_sell_found = sell_found;
      if (buy_found) {
        top_->lvl_scan_rsp_buy_qty = buy->second.qty;
        top_->lvl_scan_rsp_buy_head = buy->second.head;
      }
      if (sell_found) {
        top_->lvl_scan_rsp_sell_qty = sell->second.qty;
        top_->lvl_scan_rsp_sell_head = sell->second.head;
      }
      // IO levels answer in the same probe, with noise in the quantity of a missing one
      auto io_buy = book ? book->io_buy.find(tick) : std::map<int, uint64_t>::const_iterator();
      auto io_sell = book ? book->io_sell.find(tick) : std::map<int, uint64_t>::const_iterator();
      bool io_buy_found = book && io_buy != book->io_buy.end();
      bool io_sell_found = book && io_sell != book->io_sell.end();
      top_->lvl_scan_rsp_buy_io_found = io_buy_found;
      top_->lvl_scan_rsp_sell_io_found = io_sell_found;
      if (io_buy_found) top_->lvl_scan_rsp_buy_io_qty = io_buy->second;
      if (io_sell_found) top_->lvl_scan_rsp_sell_io_qty = io_sell->second;
      scheduled_levels_.pop_front();
    }
    while (!scheduled_aggs_.empty() && scheduled_aggs_.front().due == cycle_) {
      const Book* book = book_of(scheduled_aggs_.front().instrument);
      clear_wide(top_->agg_scan_rsp_buy_entry, kAggWords);
      clear_wide(top_->agg_scan_rsp_sell_entry, kAggWords);
      // Heads and tails carry noise the scan must ignore
      for (int q = 0; q < 3; ++q) {
        set_bits(top_->agg_scan_rsp_buy_entry, q * kAggQueueWidth, 30, rng_());
        set_bits(top_->agg_scan_rsp_sell_entry, q * kAggQueueWidth, 30, rng_());
      }
      if (book) {
        set_bits(top_->agg_scan_rsp_buy_entry, kAggQueueCountLsb, 16, book->buy_market_count);
        set_bits(top_->agg_scan_rsp_buy_entry, kAggQueueWidth + kAggQueueCountLsb, 16, book->buy_through_count);
        set_bits(top_->agg_scan_rsp_buy_entry, 2 * kAggQueueWidth + kAggQueueCountLsb, 16, book->buy_outside_count);
        set_bits(top_->agg_scan_rsp_sell_entry, kAggQueueCountLsb, 16, book->sell_market_count);
        set_bits(top_->agg_scan_rsp_sell_entry, kAggQueueWidth + kAggQueueCountLsb, 16, book->sell_through_count);
        set_bits(top_->agg_scan_rsp_sell_entry, 2 * kAggQueueWidth + kAggQueueCountLsb, 16, book->sell_outside_count);
        set_bits(top_->agg_scan_rsp_buy_entry, kAggOutsideTotalLsb, 48, book->buy_outside);
        set_bits(top_->agg_scan_rsp_sell_entry, kAggOutsideTotalLsb, 48, book->sell_outside);
        uint64_t buy_inband = 0;
        for (auto& entry : book->buy) buy_inband += entry.second.qty;
        uint64_t sell_inband = 0;
        for (auto& entry : book->sell) sell_inband += entry.second.qty;
        set_bits(top_->agg_scan_rsp_buy_entry, kAggMarketTotalLsb, 48, book->buy_market);
        set_bits(top_->agg_scan_rsp_buy_entry, kAggThroughTotalLsb, 48, book->buy_through);
        set_bits(top_->agg_scan_rsp_buy_entry, kAggInbandLsb, 48, buy_inband);
        set_bits(top_->agg_scan_rsp_sell_entry, kAggMarketTotalLsb, 48, book->sell_market);
        set_bits(top_->agg_scan_rsp_sell_entry, kAggThroughTotalLsb, 48, book->sell_through);
        set_bits(top_->agg_scan_rsp_sell_entry, kAggInbandLsb, 48, sell_inband);
        uint64_t io_buy_total = 0;
        for (auto& entry : book->io_buy) io_buy_total += entry.second;
        uint64_t io_sell_total = 0;
        for (auto& entry : book->io_sell) io_sell_total += entry.second;
        set_bits(top_->agg_scan_rsp_buy_entry, kAggIoLsb, 48, io_buy_total);
        set_bits(top_->agg_scan_rsp_sell_entry, kAggIoLsb, 48, io_sell_total);
      }
      top_->agg_scan_rsp_valid = 1;
      scheduled_aggs_.pop_front();
    }
  }

  // Take the requests of this cycle and schedule their responses
  void sample_requests() {
    sum_instrument_ = top_->bmp_scan_sum_instrument;
    if (top_->bmp_scan_req_valid)
      scheduled_rows_.push_back({cycle_ + kRowLatency, top_->bmp_scan_req_instrument, top_->bmp_scan_req_row});
    if (top_->lvl_scan_req_valid) {
      scheduled_levels_.push_back({cycle_ + kLevelLatency, top_->lvl_scan_req_instrument, top_->lvl_scan_req_tick});
      probes_.push_back({cycle_, top_->lvl_scan_req_instrument, top_->lvl_scan_req_tick});
    }
    if (top_->agg_scan_req_valid) scheduled_aggs_.push_back({cycle_ + kAggLatency, top_->agg_scan_req_instrument, 0});
  }

  // The summary port answers one cycle after the instrument is presented
  void step() {
    clock_->Rise();
    clock_->Fall();
    ++cycle_;
    if (kSumLatency != 1) abort();
  }

  void settle(int cycles) {
    for (int i = 0; i < cycles; ++i) {
      idle_inputs();
      drive_responses();
      top_->eval();
      sample_requests();
      step();
    }
  }

  bool busy() { return top_->busy; }

  int64_t worst_margin_ = INT64_MAX;
  int outcomes_[4] = {0, 0, 0, 0};
  int beyond_ = 0;
  int io_trades_ = 0;
  bool verbose_ = true;

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbw_unx> top_;
  std::unique_ptr<bw_tb::Clock<Vbw_unx>> clock_;
  uint64_t cycle_ = 0;
  uint64_t first_valid_cycle_ = 0;
  int sum_instrument_ = 0;
  std::vector<Job> jobs_;
  std::deque<Pending> scheduled_rows_;
  std::deque<Pending> scheduled_levels_;
  std::deque<Pending> scheduled_aggs_;
  std::deque<Pending> probes_;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("bw_unx testbench", seed);
  Bench bench(seed);
  bw_tb::Tally tally;
  auto report = [&](const std::string& name, bool ok) { tally.Record(name, ok); };
  // Check the bench's own reference against figures worked out by hand before the run
  auto hand = [&](const Job& job, int outcome, int tick, uint64_t volume, uint64_t extra) {
    Decision expected = reference_decision(job);
    bool ok = expected.outcome == outcome && expected.tick == tick && expected.volume == volume &&
              expected.extra == extra;
    if (!ok)
      printf("  FAIL %s: reference gives %s at %d, volume %llu, extra %llu against the hand-worked figures\n",
             job.name.c_str(), outcome_name(expected.outcome), expected.tick,
             static_cast<unsigned long long>(expected.volume), static_cast<unsigned long long>(expected.extra));
    report(job.name + "_hand", ok);
  };
  auto single = [&](Job job, int ready_percent) {
    bool ok = bench.run_jobs({job}, {0}, ready_percent);
    bench.settle(4);
    if (bench.busy()) {
      printf("  FAIL %s: still busy after the decision\n", job.name.c_str());
      ok = false;
    }
    report(job.name, ok);
  };

  // Book that does not cross
  {
    Job job = bench.random_job("no_cross");
    job.book = bench.random_book(40, 40, 900, 1100, 60, 100000);
    job.book.buy_market = job.book.sell_market = job.book.buy_through = job.book.sell_through = 0;
    single(job, 100);
  }

  // Empty book
  {
    Job job = bench.random_job("empty_book");
    job.book = Book();
    single(job, 100);
  }

  // Only market orders, so the price is the reference price
  {
    Job job = bench.random_job("market_only");
    job.book = Book();
    job.book.buy_market = 5000;
    job.book.sell_market = 3000;
    single(job, 100);
    job.name = "market_and_through_only";
    job.book.buy_through = 1ull << 30;
    job.book.sell_market = (1ull << 40) + 7;
    single(job, 100);
  }

  // Maximum-volume plateau whose surplus changes sign inside it
  {
    Job job = bench.random_job("plateau_sign_change");
    job.collar_low = 0;
    job.collar_high = 2047;
    job.book = Book();
    job.book.buy[1010] = Level{100, 11};
    job.book.buy[1002] = Level{10, 12};
    job.book.sell[1000] = Level{100, 13};
    job.book.sell[1006] = Level{10, 14};
    single(job, 100);
    job.name = "plateau_sign_change_above_reference";
    job.book = Book();
    job.book.buy[1060] = Level{100, 21};
    job.book.buy[1052] = Level{10, 22};
    job.book.sell[1050] = Level{100, 23};
    job.book.sell[1056] = Level{10, 24};
    single(job, 100);
    job.name = "plateau_buy_pressure";
    job.book = Book();
    job.book.buy[1010] = Level{120, 31};
    job.book.sell[1000] = Level{50, 32};
    job.book.sell[1004] = Level{50, 33};
    job.book.buy_market = 0;
    single(job, 100);
    job.name = "plateau_sell_pressure";
    job.book = Book();
    job.book.sell[1000] = Level{120, 41};
    job.book.buy[1010] = Level{50, 42};
    job.book.buy[1006] = Level{50, 43};
    single(job, 100);
    job.name = "plateau_across_reference";
    job.book = Book();
    job.book.buy[1030] = Level{100, 51};
    job.book.sell[1018] = Level{100, 52};
    single(job, 100);
  }

  // Equilibrium one tick outside the collar, exactly on its edge, and at the maximum count
  {
    auto crossing = [&](int tick) {
      Book book;
      book.buy[tick] = Level{700, 61};
      book.sell[tick] = Level{500, 62};
      book.buy[tick - 40 < 0 ? 0 : tick - 40] = Level{5, 63};
      book.sell[tick + 40 > 2047 ? 2047 : tick + 40] = Level{5, 64};
      return book;
    };
    Job job = bench.random_job("collar_high_plus_one");
    job.collar_low = 1000;
    job.collar_high = 1100;
    job.ext_count = 0;
    job.ext_max = 3;
    job.ext_step = 30;
    job.book = crossing(1101);
    single(job, 100);
    job.name = "collar_high_edge";
    job.book = crossing(1100);
    single(job, 100);
    job.name = "collar_low_minus_one";
    job.book = crossing(999);
    single(job, 100);
    job.name = "collar_low_edge";
    job.book = crossing(1000);
    single(job, 100);
    job.name = "extension_count_at_max";
    job.ext_count = 3;
    job.book = crossing(1101);
    single(job, 100);
    job.name = "extension_clamped_high";
    job.ext_count = 1;
    job.collar_high = 2000;
    job.ext_step = 100;
    job.book = crossing(2030);
    single(job, 100);
    job.name = "extension_clamped_low";
    job.collar_low = 20;
    job.book = crossing(10);
    single(job, 100);
  }

  // Breach beyond each edge with volume in the band
  {
    Job job = bench.random_job("beyond_high_with_inband_volume");
    job.collar_low = 1000;
    job.collar_high = 1100;
    job.ext_count = 0;
    job.ext_max = 2;
    job.ext_step = 30;
    job.book = Book();
    job.book.buy[1000] = Level{50, 81};
    job.book.buy[1010] = Level{30, 82};
    job.book.sell[990] = Level{100, 83};
    job.book.sell[1005] = Level{60, 84};
    job.book.buy_through = 200;
    job.book.buy_through_count = 2;
    single(job, 100);
    job.name = "beyond_high_at_maximum_count";
    job.ext_count = 2;
    single(job, 100);
    job.name = "beyond_low_with_inband_volume";
    job.ext_count = 1;
    job.book = Book();
    job.book.sell[1040] = Level{50, 85};
    job.book.sell[1030] = Level{30, 86};
    job.book.buy[1050] = Level{100, 87};
    job.book.buy[1035] = Level{60, 88};
    job.book.sell_through = 160;
    job.book.sell_through_count = 3;
    job.book.sell_market = 5;
    job.book.sell_market_count = 1;
    single(job, 100);
    job.name = "beyond_low_clamped_collar";
    job.collar_low = 10;
    single(job, 100);
  }

  // No supply (or no demand) with an order resting beyond the far edge
  {
    Job job = bench.random_job("zero_supply_market_buys");
    job.collar_low = 1000;
    job.collar_high = 1100;
    job.ext_count = 0;
    job.ext_max = 1;
    job.ext_step = 20;
    job.book = Book();
    job.book.buy_market = 700;
    job.book.buy_market_count = 2;
    job.book.buy[1020] = Level{40, 91};
    job.book.sell_outside = 90;
    job.book.sell_outside_count = 1;
    single(job, 100);
    job.name = "zero_supply_through_buys";
    job.book = Book();
    job.book.buy_through = 300;
    job.book.buy_through_count = 1;
    job.book.sell_outside = 90;
    job.book.sell_outside_count = 2;
    single(job, 100);
    job.name = "zero_demand_market_sells";
    job.book = Book();
    job.book.sell_market = 700;
    job.book.sell_market_count = 3;
    job.book.sell[1060] = Level{40, 92};
    job.book.buy_outside = 10;
    job.book.buy_outside_count = 1;
    single(job, 100);
    job.name = "zero_demand_through_sells";
    job.book = Book();
    job.book.sell_through = 55;
    job.book.sell_through_count = 1;
    job.book.buy_outside = 10;
    job.book.buy_outside_count = 1;
    single(job, 100);
    job.name = "zero_demand_through_sells_at_maximum_count";
    job.ext_count = 1;
    single(job, 100);
  }

  // Through buys of 10 and 50 beyond the top edge against a sell of 40 report the edge
  {
    Job job = bench.random_job("two_through_buys_against_one_sell");
    job.collar_low = 900;
    job.collar_high = 1150;
    job.ext_count = 0;
    job.ext_max = 3;
    job.ext_step = 100;
    job.book = Book();
    job.book.buy_through = 60;
    job.book.buy_through_count = 2;
    job.book.sell[1030] = Level{40, 93};
    single(job, 100);
    job.name = "two_through_buys_against_one_sell_no_trade";
    job.ext_count = 3;
    single(job, 100);
  }

  // Through orders with nothing on the other side do not cross
  {
    Job job = bench.random_job("through_buys_alone");
    job.book = Book();
    job.book.buy_through = 500;
    job.book.buy_through_count = 2;
    single(job, 100);
    job.name = "through_sells_alone";
    job.book = Book();
    job.book.sell_through = 500;
    job.book.sell_through_count = 1;
    job.book.sell_outside = 20;
    job.book.sell_outside_count = 1;
    single(job, 100);
  }

  // Zero surplus at the winner with through buys equal to the whole supply trades in the band
  {
    Job job = bench.random_job("through_equal_to_supply_trades");
    job.collar_low = 900;
    job.collar_high = 1150;
    job.book = Book();
    job.book.buy_through = 40;
    job.book.buy_through_count = 1;
    job.book.sell[1030] = Level{40, 94};
    single(job, 100);
    job.name = "through_equal_to_demand_trades";
    job.book = Book();
    job.book.sell_through = 75;
    job.book.sell_through_count = 2;
    job.book.buy[1010] = Level{25, 95};
    job.book.buy[1020] = Level{50, 96};
    single(job, 100);
  }

  // Budget with many distinct prices and with one price in every row
  {
    Job job = bench.random_job("budget_dense_book");
    job.book = bench.random_book(700, 700, 1030, 1010, 400, 1ull << 36);
    single(job, 100);
    job.name = "budget_one_price_per_row";
    job.book = Book();
    for (int row = 0; row < kRows; ++row) {
      if (row % 2) job.book.buy[row * kWordBits + 63] = Level{1000 + static_cast<uint64_t>(row), 70};
      else job.book.sell[row * kWordBits + 5] = Level{900 + static_cast<uint64_t>(row), 71};
    }
    single(job, 100);
    job.name = "budget_full_band";
    job.book = Book();
    for (int tick = 0; tick < kBandTicks; ++tick) {
      if (tick % 3 != 1) job.book.buy[tick] = Level{1 + static_cast<uint64_t>(tick % 17) * 100000, 72};
      if (tick % 3 != 2) job.book.sell[tick] = Level{1 + static_cast<uint64_t>(tick % 13) * 100000, 73};
    }
    single(job, 100);
  }

  // Carries across the halves of the 48-bit sums
  {
    Job job = bench.random_job("wide_quantities");
    job.book = bench.random_book(200, 200, 1024, 1024, 300, (1ull << 38));
    job.book.buy_market = (1ull << 44) - 1;
    job.book.sell_through = (1ull << 44) + 12345;
    single(job, 100);
  }

  // Back-to-back jobs, notices in consecutive cycles
  {
    std::vector<Job> jobs;
    std::vector<int> used;
    for (int i = 0; i < 6; ++i) {
      Job job = bench.random_job("back_to_back_" + std::to_string(i));
      while (std::find(used.begin(), used.end(), job.instrument) != used.end()) job.instrument = (job.instrument + 1) % 128;
      used.push_back(job.instrument);
      jobs.push_back(job);
    }
    bool ok = bench.run_jobs(jobs, {0, 0, 0, 0, 0, 0}, 60);
    report("back_to_back_jobs", ok);
  }

  // Reset in mid-scan, then a notice in the first cycle after reset
  {
    Job job = bench.random_job("reset_mid_scan");
    job.book = bench.random_book(300, 300, 1024, 1024, 200, 1000);
    bench.run_jobs({job}, {0}, 100, 40);
    job.name = "first_cycle_after_reset";
    bool ok = bench.run_jobs({job}, {0}, 100);
    report("reset_mid_scan_then_first_cycle_notice", ok);
  }

  // The specification's example: IO sells of 150 at 1,025 and 100 at 1,035 against a buy surplus of
  // 200 at 1,030 add 150, and the IO sell beyond the price stays
  {
    Job job = bench.random_job("io_specification_example");
    job.collar_low = 1000;
    job.collar_high = 1050;
    job.book = Book();
    job.book.buy[1030] = Level{500, 101};
    job.book.sell[1020] = Level{300, 102};
    job.book.io_sell[1025] = 150;
    job.book.io_sell[1035] = 100;
    hand(job, kOutTrade, 1030, 450, 150);
    single(job, 100);
  }

  // An IO sell that covers the surplus exactly, and one that is larger than it
  {
    Job job = bench.random_job("io_covers_surplus");
    job.collar_low = 1000;
    job.collar_high = 1050;
    job.book = Book();
    job.book.buy[1030] = Level{500, 103};
    job.book.sell[1020] = Level{300, 104};
    job.book.io_sell[1025] = 200;
    hand(job, kOutTrade, 1030, 500, 200);
    single(job, 100);
    job.name = "io_larger_than_surplus";
    job.book.io_sell[1025] = 350;
    job.book.io_sell[1030] = 20;
    hand(job, kOutTrade, 1030, 500, 200);
    single(job, 100);
    job.name = "io_sell_surplus_mirror";
    job.book = Book();
    job.book.sell[1010] = Level{400, 105};
    job.book.buy[1020] = Level{150, 106};
    job.book.io_buy[1015] = 60;
    job.book.io_buy[1010] = 70;
    job.book.io_buy[1005] = 80;
    hand(job, kOutTrade, 1010, 280, 130);
    single(job, 100);
  }

  // IO orders on the surplus side never add volume, and a zero surplus takes none
  {
    Job job = bench.random_job("io_on_surplus_side");
    job.collar_low = 1000;
    job.collar_high = 1050;
    job.book = Book();
    job.book.buy[1030] = Level{500, 107};
    job.book.sell[1020] = Level{300, 108};
    job.book.io_buy[1030] = 200;
    job.book.io_buy[1040] = 100;
    job.book.io_sell[1040] = 100;
    hand(job, kOutTrade, 1030, 300, 0);
    single(job, 100);
    job.name = "io_zero_surplus";
    job.book = Book();
    job.book.buy[1030] = Level{100, 109};
    job.book.sell[1020] = Level{100, 110};
    job.book.io_buy[1025] = 40;
    job.book.io_sell[1022] = 40;
    hand(job, kOutTrade, 1024, 100, 0);
    single(job, 100);
  }

  // IO orders resting with no regular cross, and a book of IO orders alone, trade nothing
  {
    Job job = bench.random_job("io_no_regular_cross");
    job.book = Book();
    job.book.buy[1000] = Level{100, 111};
    job.book.sell[1050] = Level{100, 112};
    job.book.io_buy[1060] = 50;
    job.book.io_sell[990] = 50;
    hand(job, kOutNoCross, kRefIndex, 0, 0);
    single(job, 100);
    job.name = "io_only_book";
    job.book = Book();
    job.book.io_buy[1030] = 70;
    job.book.io_buy[1031] = 70;
    job.book.io_sell[1010] = 90;
    hand(job, kOutNoCross, kRefIndex, 0, 0);
    single(job, 100);
  }

  // A band index with IO levels alone is never a candidate. With a sell surplus at every candidate
  // the lowest of the tie wins, so an IO-only index at 1,010 would take the price from 1,024.
  {
    Job job = bench.random_job("io_only_tick_would_win");
    job.collar_low = 900;
    job.collar_high = 1150;
    job.book = Book();
    job.book.sell_market = 200;
    job.book.buy[1040] = Level{100, 113};
    job.book.sell[1030] = Level{1, 114};
    job.book.io_buy[1010] = 60;
    job.book.io_sell[1010] = 60;
    hand(job, kOutTrade, 1024, 100, 0);
    single(job, 100);
    // Mirror: with a buy surplus at every candidate the highest wins, and IO at 1,045 would take it
    job.name = "io_only_tick_would_win_high";
    job.book = Book();
    job.book.buy_market = 200;
    job.book.sell[1000] = Level{100, 115};
    job.book.buy[1010] = Level{1, 116};
    job.book.io_sell[1045] = 60;
    job.book.io_buy[1045] = 60;
    hand(job, kOutTrade, 1024, 100, 0);
    single(job, 100);
  }

  // A tie across the reference with surpluses of both signs: the reference wins, and the IO sums
  // differ at every point that could win
  {
    Job job = bench.random_job("io_tie_reference_wins");
    job.collar_low = 900;
    job.collar_high = 1150;
    job.book = Book();
    job.book.buy[1040] = Level{100, 117};
    job.book.buy[1015] = Level{20, 118};
    job.book.sell[1000] = Level{100, 119};
    job.book.sell[1020] = Level{20, 120};
    job.book.io_buy[1030] = 15;
    job.book.io_buy[1000] = 10;
    job.book.io_buy[1045] = 3;
    job.book.io_sell[1010] = 7;
    hand(job, kOutTrade, 1024, 118, 18);
    single(job, 100);
    // The same tie without the reference inside it: every candidate above the reference
    job.name = "io_tie_nearest_above_wins";
    job.book = Book();
    job.book.buy[1080] = Level{100, 121};
    job.book.buy[1055] = Level{20, 122};
    job.book.sell[1040] = Level{100, 123};
    job.book.sell[1060] = Level{20, 124};
    job.book.io_sell[1038] = 9;
    job.book.io_sell[1035] = 4;
    job.book.io_sell[1050] = 6;
    job.book.io_buy[1070] = 11;
    job.book.io_buy[1058] = 5;
    hand(job, kOutTrade, 1040, 113, 13);
    single(job, 100);
  }

  // A plateau with a buy surplus at every point: the far end wins and takes the IO sells up to it
  {
    Job job = bench.random_job("io_plateau_far_end_high");
    job.collar_low = 900;
    job.collar_high = 1150;
    job.book = Book();
    job.book.buy[1050] = Level{200, 125};
    job.book.sell[990] = Level{100, 126};
    job.book.io_sell[1000] = 30;
    job.book.io_sell[1040] = 40;
    job.book.io_sell[1060] = 50;
    hand(job, kOutTrade, 1050, 170, 70);
    single(job, 100);
    job.name = "io_plateau_far_end_low";
    job.book = Book();
    job.book.sell[1000] = Level{200, 127};
    job.book.buy[1060] = Level{100, 128};
    job.book.io_buy[995] = 25;
    job.book.io_buy[1010] = 35;
    job.book.io_buy[1070] = 45;
    hand(job, kOutTrade, 1000, 180, 80);
    single(job, 100);
  }

  // Outside the collar and beyond the band the IO orders add nothing
  {
    Job job = bench.random_job("io_outside_collar_extends");
    job.collar_low = 1000;
    job.collar_high = 1100;
    job.ext_count = 0;
    job.ext_max = 2;
    job.ext_step = 30;
    job.book = Book();
    job.book.buy[1101] = Level{700, 129};
    job.book.sell[1101] = Level{500, 130};
    job.book.io_sell[1090] = 100;
    hand(job, kOutExtend, 1101, 500, 0);
    single(job, 100);
    job.name = "io_outside_collar_no_trade";
    job.ext_count = 2;
    hand(job, kOutNoTrade, 1101, 500, 0);
    single(job, 100);
    job.name = "io_beyond_band_high";
    job.ext_count = 0;
    job.book = Book();
    job.book.buy[1000] = Level{50, 131};
    job.book.buy[1010] = Level{30, 132};
    job.book.sell[990] = Level{100, 133};
    job.book.sell[1005] = Level{60, 134};
    job.book.buy_through = 200;
    job.book.buy_through_count = 2;
    job.book.io_sell[995] = 500;
    job.book.io_buy[1020] = 500;
    hand(job, kOutExtend, kBandTicks - 1, 160, 0);
    single(job, 100);
  }

  // Carries across the halves of the IO sums and the extra volume
  {
    Job job = bench.random_job("io_wide_quantities");
    job.collar_low = 0;
    job.collar_high = 2047;
    job.book = Book();
    job.book.buy[1030] = Level{(1ull << 40) + 5, 135};
    job.book.sell[1020] = Level{(1ull << 24) + 3, 136};
    job.book.io_sell[1021] = (1ull << 24) - 1;
    job.book.io_sell[1022] = (1ull << 24) - 1;
    job.book.io_sell[1023] = (1ull << 30) + 77;
    single(job, 100);
  }

  // Budget with IO levels alone on a third of the band
  {
    Job job = bench.random_job("io_budget_dense");
    job.book = Book();
    for (int tick = 0; tick < kBandTicks; ++tick) {
      if (tick % 3 == 0) job.book.buy[tick] = Level{1 + static_cast<uint64_t>(tick % 17) * 1000, 137};
      if (tick % 3 == 1) job.book.sell[tick] = Level{1 + static_cast<uint64_t>(tick % 13) * 1000, 138};
      if (tick % 3 == 2) job.book.io_sell[tick] = 1 + static_cast<uint64_t>(tick % 11);
      if (tick % 5 == 0) job.book.io_buy[tick] = 1 + static_cast<uint64_t>(tick % 7);
    }
    single(job, 100);
  }

  // Random books with backpressure on the decision
  {
    bench.verbose_ = false;
    int random_ok = 0;
    int random_total = 200;
    for (int i = 0; i < random_total; ++i) {
      Job job = bench.random_job("random_" + std::to_string(i));
      bool ok = bench.run_jobs({job}, {static_cast<int>(bench.random(3))}, 30 + static_cast<int>(bench.random(71)));
      if (ok) ++random_ok;
      report(job.name, ok);
      if (i % 50 == 49) printf("  %d random books done\n", i + 1);
    }
    bench.verbose_ = true;
  }

  printf("outcomes: %d trade, %d no cross, %d extend, %d no trade, %d of them beyond the band\n", bench.outcomes_[0],
         bench.outcomes_[1], bench.outcomes_[2], bench.outcomes_[3], bench.beyond_);
  printf("trades with IO volume: %d\n", bench.io_trades_);
  printf("worst budget margin %lld cycles\n", static_cast<long long>(bench.worst_margin_));
  return tally.Finish(bench.context());
}
