// Test selection and the pass/fail summary
#pragma once
#include <string>

#include "tb_harness.h"

namespace tb {

int run_tests(Dut* dut, const std::string& tests, uint64_t seed, const std::string& cases_dir, uint64_t tod_step);

}  // namespace tb
