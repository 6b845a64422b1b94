// Multiplier unit testbench

#include <cstddef>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_bw_mul_pipe.h"
#include "bw_tb.h"

namespace {

using u128 = unsigned __int128;

// Cycles from an operand pair to its product, as the price conversion and the
// random end draw are timed
constexpr int kLatency = 6;
constexpr uint64_t kRandomCycles = 60000;

u128 Mask(int width) { return width >= 128 ? ~u128(0) : ((u128(1) << width) - 1); }

std::string Hex(u128 value) {
  char text[40];
  std::snprintf(text, sizeof text, "%llx%016llx", static_cast<unsigned long long>(value >> 64),
                static_cast<unsigned long long>(value));
  std::string s(text);
  size_t first = s.find_first_not_of('0');
  return first == std::string::npos ? "0" : s.substr(first);
}

// Schoolbook product of two operands of up to 64 bits in 32-bit digits, kept
// apart from the compiler's 128-bit multiply so the two can be compared
u128 DigitProduct(uint64_t a, uint64_t b) {
  uint32_t x[2] = {static_cast<uint32_t>(a), static_cast<uint32_t>(a >> 32)};
  uint32_t y[2] = {static_cast<uint32_t>(b), static_cast<uint32_t>(b >> 32)};
  uint32_t digit[4] = {0, 0, 0, 0};
  for (int i = 0; i < 2; ++i) {
    uint64_t carry = 0;
    for (int j = 0; j < 2; ++j) {
      uint64_t t = static_cast<uint64_t>(x[i]) * y[j] + digit[i + j] + carry;
      digit[i + j] = static_cast<uint32_t>(t);
      carry = t >> 32;
    }
    digit[i + 2] = static_cast<uint32_t>(carry);
  }
  u128 result = 0;
  for (int k = 3; k >= 0; --k) result = (result << 32) | digit[k];
  return result;
}

// One operand pair offered in one cycle
struct Item {
  bool valid = false;
  uint64_t a = 0;
  uint64_t b = 0;
  uint32_t tag = 0;
};

// Access to one multiplier instance of the testbench top
struct Lane {
  std::string name;
  int a_width;
  int b_width;
  int p_width;
  int tag_width;
  std::function<void(const Item&)> drive;
  std::function<bool()> out_valid;
  std::function<u128()> out_product;
  std::function<uint32_t()> out_tag;

  // Offers by cycle, oldest first; a dropped offer stays as an invalid entry
  std::deque<Item> history;
  uint64_t products = 0;
  uint64_t max_seen_latency = 0;

  uint64_t a_max() const { return static_cast<uint64_t>(Mask(a_width)); }
  uint64_t b_max() const { return static_cast<uint64_t>(Mask(b_width)); }
  uint32_t tag_max() const { return static_cast<uint32_t>(Mask(tag_width)); }
};

template <std::size_t Words>
u128 Wide(const VlWide<Words>& value) {
  u128 result = 0;
  for (int w = static_cast<int>(Words) - 1; w >= 0; --w) result = (result << 32) | value[w];
  return result;
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_.reset(new VerilatedContext);
    top_.reset(new Vtb_bw_mul_pipe(context_.get()));
    clock_.reset(new bw_tb::Clock<Vtb_bw_mul_pipe>(top_.get(), context_.get()));
    Vtb_bw_mul_pipe* t = top_.get();

    lanes_.push_back(Lane{"forward 40x41", 40, 41, 81, 1,
                          [t](const Item& i) {
                            t->fwd_s_valid = i.valid;
                            t->fwd_s_a = i.a;
                            t->fwd_s_b = i.b;
                            t->fwd_s_tag = i.tag;
                          },
                          [t] { return t->fwd_m_valid != 0; }, [t] { return Wide(t->fwd_m_product); },
                          [t] { return static_cast<uint32_t>(t->fwd_m_tag); }});
    lanes_.push_back(Lane{"back 41x32", 41, 32, 73, 1,
                          [t](const Item& i) {
                            t->back_s_valid = i.valid;
                            t->back_s_a = i.a;
                            t->back_s_b = static_cast<uint32_t>(i.b);
                            t->back_s_tag = i.tag;
                          },
                          [t] { return t->back_m_valid != 0; }, [t] { return Wide(t->back_m_product); },
                          [t] { return static_cast<uint32_t>(t->back_m_tag); }});
    lanes_.push_back(Lane{"draw 40x32", 40, 32, 72, 7,
                          [t](const Item& i) {
                            t->draw_s_valid = i.valid;
                            t->draw_s_a = i.a;
                            t->draw_s_b = static_cast<uint32_t>(i.b);
                            t->draw_s_tag = i.tag;
                          },
                          [t] { return t->draw_m_valid != 0; }, [t] { return Wide(t->draw_m_product); },
                          [t] { return static_cast<uint32_t>(t->draw_m_tag); }});

    // Take one reset edge unchecked, since the outputs start from a random state
    t->clk = 0;
    t->rst_n = 0;
    for (Lane& lane : lanes_) lane.drive(Item{});
    t->eval();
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

  // Reset from a random start state, then nothing may come out
  void case_reset_quiet() {
    reset(3);
    idle(2 * kLatency);
  }

  // One isolated offer: the product must come exactly kLatency cycles later
  void case_latency() {
    reset(2);
    for (Lane& lane : lanes_) {
      Item item{true, lane.a_max(), lane.b_max(), lane.tag_max()};
      std::vector<Item> offers(lanes_.size());
      offers[&lane - &lanes_[0]] = item;
      step(offers);
      int seen_at = -1;
      for (int wait = 1; wait <= 3 * kLatency; ++wait) {
        bool valid_now = lane.out_valid();
        if (valid_now && seen_at < 0) seen_at = wait;
        step({});
      }
      std::printf("  %s: product %d cycles after its operands\n", lane.name.c_str(), seen_at);
      if (seen_at != kLatency) fail(lane.name + ": latency is not " + std::to_string(kLatency));
    }
  }

  // Zero, one, all ones, single bits and 16-bit digit boundaries, back to back
  void case_corners() {
    reset(2);
    for (size_t index = 0; index < lanes_.size(); ++index) {
      Lane& lane = lanes_[index];
      std::vector<std::pair<uint64_t, uint64_t>> pairs;
      const uint64_t amax = lane.a_max();
      const uint64_t bmax = lane.b_max();
      const uint64_t values_a[] = {0, 1, 2, amax, amax - 1, amax >> 1, (amax >> 1) + 1, 0xffff, 0x10000,
                                   0xffffffffull & amax, 0x100000000ull & amax, 0xffffffffffffull & amax,
                                   0x5555555555555555ull & amax, 0xaaaaaaaaaaaaaaaaull & amax};
      const uint64_t values_b[] = {0, 1, 2, bmax, bmax - 1, bmax >> 1, (bmax >> 1) + 1, 0xffff, 0x10000,
                                   0xffffffffull & bmax, 0x100000000ull & bmax, 0xffffffffffffull & bmax,
                                   0x5555555555555555ull & bmax, 0xaaaaaaaaaaaaaaaaull & bmax};
      for (uint64_t a : values_a)
        for (uint64_t b : values_b) pairs.push_back({a, b});

      // Every 16-bit digit of one operand all ones against the other at its maximum
      for (int lo = 0; lo < lane.a_width; lo += 16) pairs.push_back({(Mask(16) << lo) & amax, bmax});
      for (int lo = 0; lo < lane.b_width; lo += 16) pairs.push_back({amax, (Mask(16) << lo) & bmax});

      // Every single bit against every single bit
      for (int i = 0; i < lane.a_width; ++i)
        for (int j = 0; j < lane.b_width; ++j) pairs.push_back({1ull << i, 1ull << j});

      // Every single bit against all ones
      for (int i = 0; i < lane.a_width; ++i) pairs.push_back({1ull << i, bmax});
      for (int j = 0; j < lane.b_width; ++j) pairs.push_back({amax, 1ull << j});

      std::printf("  %s: %zu corner pairs\n", lane.name.c_str(), pairs.size());
      uint32_t tag = 0;
      for (const auto& pair : pairs) {
        std::vector<Item> offers(lanes_.size());
        offers[index] = Item{true, pair.first, pair.second, tag++ & lane.tag_max()};
        step(offers);
      }
      idle(kLatency + 2);
    }
  }

  // Random operands on all three instances at once, with back-to-back, gapped and
  // burst offers
  void case_random_stream() {
    reset(2);
    struct Mix {
      const char* name;
      int valid_percent;
      int burst;
    };
    const Mix mixes[] = {{"back to back", 100, 0}, {"gapped 50%", 50, 0}, {"sparse 10%", 10, 0},
                         {"bursts", 0, 1}, {"alternate", 0, 2}};
    for (const Mix& mix : mixes) {
      uint64_t before = total_products();
      for (uint64_t n = 0; n < kRandomCycles / 5; ++n) {
        std::vector<Item> offers(lanes_.size());
        for (size_t index = 0; index < lanes_.size(); ++index) {
          bool valid;
          if (mix.burst == 1) {
            // Runs of up to 12 offers and up to 8 idle cycles
            if (burst_left_[index] == 0) {
              burst_on_[index] = !burst_on_[index];
              burst_left_[index] = 1 + random(burst_on_[index] ? 12 : 8);
            }
            --burst_left_[index];
            valid = burst_on_[index];
          } else if (mix.burst == 2) {
            valid = ((n + index) & 1) == 0;
          } else {
            valid = static_cast<int>(random(100)) < mix.valid_percent;
          }
          if (valid) offers[index] = random_item(lanes_[index]);
        }
        step(offers);
      }
      idle(kLatency + 2);
      std::printf("  %s: %llu products checked\n", mix.name,
                  static_cast<unsigned long long>(total_products() - before));
    }
  }

  // Reset with products in flight and offers held during reset; nothing from
  // before or during reset may come out, and an offer in the first cycle after
  // reset must
  void case_reset_in_flight() {
    reset(2);
    uint64_t before = total_products();
    for (int round = 0; round < 20; ++round) {
      int lead = 1 + static_cast<int>(random(2 * kLatency));
      for (int i = 0; i < lead; ++i) step(random_offers(100));
      int length = 1 + static_cast<int>(random(3));
      for (int i = 0; i < length; ++i) {
        top_->rst_n = 0;
        step(random_offers(100));
      }
      top_->rst_n = 1;
      step(random_offers(100));
      for (int i = 0; i < 2 * kLatency; ++i) step(random_offers(60));
    }
    idle(kLatency + 2);
    std::printf("  20 resets, %llu products checked\n", static_cast<unsigned long long>(total_products() - before));
  }

 private:
  uint64_t random(uint64_t limit) { return limit ? rng_() % limit : 0; }

  uint64_t total_products() const {
    uint64_t total = 0;
    for (const Lane& lane : lanes_) total += lane.products;
    return total;
  }

  // Uniform, small, dense and top-heavy operands
  uint64_t random_operand(int width) {
    const uint64_t mask = static_cast<uint64_t>(Mask(width));
    switch (random(5)) {
      case 0:
        return rng_() & static_cast<uint64_t>(Mask(1 + static_cast<int>(random(16))));
      case 1:
        return mask & ~(rng_() & rng_() & rng_());
      case 2:
        return mask & ~(rng_() >> (64 - 1 - random(8)));
      default:
        return rng_() & mask;
    }
  }

  Item random_item(const Lane& lane) {
    return Item{true, random_operand(lane.a_width), random_operand(lane.b_width),
                static_cast<uint32_t>(rng_()) & lane.tag_max()};
  }

  std::vector<Item> random_offers(int percent) {
    std::vector<Item> offers(lanes_.size());
    for (size_t index = 0; index < lanes_.size(); ++index)
      if (static_cast<int>(random(100)) < percent) offers[index] = random_item(lanes_[index]);
    return offers;
  }

  void fail(const std::string& what) {
    if (errors_ < 8) std::printf("  error at cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
    ++errors_;
  }

  // Check the outputs of this cycle against the offers kLatency cycles back
  void check_outputs() {
    for (Lane& lane : lanes_) {
      Item expected;
      if (lane.history.size() >= static_cast<size_t>(kLatency)) expected = lane.history[lane.history.size() - kLatency];
      bool valid = lane.out_valid();
      if (valid != expected.valid) {
        fail(lane.name + (valid ? ": product with no operands " : ": no product for operands ") +
             std::to_string(kLatency) + " cycles back");
        continue;
      }
      if (!valid) continue;
      ++lane.products;
      const u128 reference = static_cast<u128>(expected.a) * expected.b;
      if (reference != DigitProduct(expected.a, expected.b)) fail("reference products disagree");
      const u128 product = lane.out_product() & Mask(lane.p_width);
      if (product != (reference & Mask(lane.p_width)))
        fail(lane.name + ": " + Hex(expected.a) + " x " + Hex(expected.b) + " gave " + Hex(product) +
             ", expected " + Hex(reference));
      if (lane.out_tag() != expected.tag)
        fail(lane.name + ": tag " + std::to_string(lane.out_tag()) + ", expected " + std::to_string(expected.tag));
    }
  }

  // One cycle with the given offers; a lane without one idles
  void step(const std::vector<Item>& offers) {
    for (size_t index = 0; index < lanes_.size(); ++index)
      lanes_[index].drive(index < offers.size() ? offers[index] : Item{});
    top_->eval();
    const bool in_reset = !top_->rst_n;
    check_outputs();
    for (size_t index = 0; index < lanes_.size(); ++index) {
      Lane& lane = lanes_[index];
      // A reset edge drops whatever is in flight and whatever is offered with it
      if (in_reset) {
        for (Item& item : lane.history) item.valid = false;
        lane.history.push_back(Item{});
      } else {
        lane.history.push_back(index < offers.size() ? offers[index] : Item{});
      }
      while (lane.history.size() > static_cast<size_t>(kLatency)) lane.history.pop_front();
    }
    clock_->Cycle();
    ++cycle_;
    if (bw_tb::TakeAssertion(context_.get())) fail("assertion failed in the design");
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step({});
  }

  // Hold reset for the given cycles with every input idle
  void reset(int cycles) {
    top_->rst_n = 0;
    idle(cycles);
    top_->rst_n = 1;
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_bw_mul_pipe> top_;
  std::unique_ptr<bw_tb::Clock<Vtb_bw_mul_pipe>> clock_;
  std::vector<Lane> lanes_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int burst_left_[3] = {0, 0, 0};
  bool burst_on_[3] = {false, false, false};
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("bw_mul_pipe testbench", seed);
  Verilated::fatalOnError(false);
  Bench bench(seed);
  bench.context()->fatalOnError(false);

  bw_tb::Tally tally;
  auto run = [&](const char* name, void (Bench::*body)()) { tally.Record(name, bench.run_case(name, body)); };
  run("reset_quiet", &Bench::case_reset_quiet);
  run("latency", &Bench::case_latency);
  run("corners", &Bench::case_corners);
  run("random_stream", &Bench::case_random_stream);
  run("reset_in_flight", &Bench::case_reset_in_flight);
  return tally.Finish(bench.context());
}
