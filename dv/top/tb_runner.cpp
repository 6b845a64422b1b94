// Test selection and the pass/fail summary
#include <cstdio>
#include <sstream>
#include <stdexcept>

#include "tb_harness.h"
#include "tb_monitor.h"
#include "tb_runner.h"

namespace tb {

bw::Params params_from_geometry(uint32_t geometry) {
  bw::Params p;
  p.num_instruments = int(geometry & 0xFFFF);
  p.num_orders = 1 << ((geometry >> 16) & 0xFF);
  p.num_levels = 1 << ((geometry >> 24) & 0xFF);
  // The block has the auction kinds and order classes of release 1.1
  p.auction_kinds = true;
  // Bucket counts are not in GEOMETRY: the layout and full sizes of the specification
  if (p.num_instruments >= 128) {
    p.oid_buckets = 8192;
    p.lvl_buckets = 4096;
  } else {
    p.oid_buckets = 512;
    p.lvl_buckets = 512;
  }
  return p;
}

int run_tests(Dut* dut, const std::string& tests, uint64_t seed, const std::string& cases_dir, uint64_t tod_step) {
  // Read the geometry once to size the model
  bw::Params probe_params;
  Harness probe(dut, probe_params, seed);
  probe.reset(8, false);
  uint32_t geometry = probe.apb_read(bw::REG_GEOMETRY);
  bw::Params params = params_from_geometry(geometry);
  if (params.num_instruments < 1 || params.num_instruments > 128 || params.num_orders > 32768 ||
      params.num_levels > 8192 || params.num_levels < 2) {
    std::printf("ERROR: GEOMETRY reads 0x%08x, which is no size of the specification\n", geometry);
    std::printf("0 passed, 1 failed\n");
    return 1;
  }
  std::printf("geometry: %d instruments, %d orders, %d levels; seed %llu\n", params.num_instruments,
              params.num_orders, params.num_levels, (unsigned long long)seed);

  // Fail the run on a fault of the power-up reset, which belongs to no test
  const int power_up_errors = probe.errors();
  if (power_up_errors) std::printf("power-up reset FAILED with %d errors\n", power_up_errors);

  Harness h(dut, params, seed);
  int passed = 0;
  int failed = 0;
  std::istringstream list(tests);
  std::string name;
  while (std::getline(list, name, ',')) {
    if (name.empty()) continue;
    std::printf("test %s\n", name.c_str());
    std::fflush(stdout);
    int before = h.errors();
    try {
      h.set_tod_step(tod_step);
      h.reset(8, true);
      // Every test runs the book monitor, and its book is compared once more at the end
      Monitor monitor(h);
      h.monitor = &monitor;
      auto& registry = test_registry();
      auto it = registry.find(name);
      if (it != registry.end()) {
        it->second(h);
      } else {
        run_case_file(h, cases_dir + "/" + name + ".case");
        h.drain();
      }
      if (h.model().pending() != 0) h.error("test ended with messages outstanding: " + h.model().pending_summary());
      monitor.final_checkpoint("end of the test");
      h.monitor = nullptr;
    } catch (const std::exception& e) {
      h.monitor = nullptr;
      std::printf("test %s stopped: %s\n", name.c_str(), e.what());
      if (h.errors() == before) h.error(e.what());
    }
    bool ok = h.errors() == before;
    std::printf("cover %s: %s\n", name.c_str(), h.cover_summary().c_str());
    std::printf("test %s %s (%llu records, %llu messages, cycle %llu)\n", name.c_str(), ok ? "passed" : "FAILED",
                (unsigned long long)h.frames_sent, (unsigned long long)h.messages_seen,
                (unsigned long long)h.cycle());
    std::fflush(stdout);
    if (ok)
      ++passed;
    else
      ++failed;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  std::fflush(stdout);
  return failed || power_up_errors ? 1 : 0;
}

}  // namespace tb
