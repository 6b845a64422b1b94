// Unit testbench harness

#ifndef BW_TB_H
#define BW_TB_H

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace bw_tb {

// Read the seed from +seed=N, 1 without it
inline uint64_t Seed(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
  }
  return seed;
}

// Print the banner of a run
inline void Banner(const char* bench, uint64_t seed) {
  std::printf("%s, seed %llu\n", bench, static_cast<unsigned long long>(seed));
}

// Drive the clock of a model with a clk input. Rise() and Fall() each
// evaluate the model and advance the context's time by one unit.
template <typename Top>
class Clock {
 public:
  Clock(Top* top, VerilatedContext* context) : top_(top), context_(context) {}

  void Rise() {
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  void Fall() {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
  }

  // One whole cycle from the low phase: inputs set before it are taken at the edge
  void Cycle() {
    Fall();
    Rise();
  }

  uint64_t cycle() const { return cycle_; }

 private:
  Top* top_;
  VerilatedContext* context_;
  uint64_t cycle_ = 0;
};

// Cycle limit of one case, counted from Start()
class Watchdog {
 public:
  explicit Watchdog(uint64_t limit) : limit_(limit) {}

  void Start(uint64_t now) { start_ = now; }
  bool Expired(uint64_t now) const { return now - start_ > limit_; }
  uint64_t limit() const { return limit_; }

 private:
  uint64_t limit_;
  uint64_t start_ = 0;
};

// Take a failed assertion of the model once, and clear it so that the next case
// starts clean
inline bool TakeAssertion(VerilatedContext* context) {
  if (!context->gotError()) return false;
  context->gotError(false);
  return true;
}

// Pass and fail count of the cases of one run
class Tally {
 public:
  // Count one case and print its verdict
  bool Record(const std::string& name, bool pass) {
    if (pass) {
      ++passed_;
      std::printf("  pass %s\n", name.c_str());
    } else {
      ++failed_;
      std::printf("  FAIL %s\n", name.c_str());
    }
    return pass;
  }

  // Count one case of a long series, which prints its own failures
  bool Count(bool pass) {
    pass ? ++passed_ : ++failed_;
    return pass;
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

  // Write coverage, print the last line and give the exit status. An assertion
  // that no case took counts as one more failure.
  int Finish(VerilatedContext* context) {
    if (context != nullptr && context->gotError()) {
      std::printf("an assertion failed outside the cases\n");
      ++failed_;
    }
#if VM_COVERAGE
    if (context != nullptr) context->coveragep()->write("coverage.dat");
#endif
    std::printf("%d passed, %d failed\n", passed_, failed_);
    return (failed_ == 0 && passed_ > 0) ? 0 : 1;
  }

 private:
  int passed_ = 0;
  int failed_ = 0;
};

}  // namespace bw_tb

#endif
