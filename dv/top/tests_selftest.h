#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "harness.h"

struct SelftestResult {
  std::vector<std::string> failures;
  std::string detail;
};

SelftestResult selftest_checkpoints(const HarnessOptions& options);
SelftestResult selftest_miss_rollback(const HarnessOptions& options);
SelftestResult selftest_failsilent_write(const HarnessOptions& options);
// Misses that meet a mismatch in one cycle, a mismatch before the repeated bit
// is checked, RB_LIMIT and a mode change
SelftestResult selftest_meets_fault(const HarnessOptions& options);
// Runs the copy of the design with a stuck compare bit, built in out/stuck
SelftestResult selftest_stuck_bit(const HarnessOptions& options, const std::string& progs, const std::string& out);
// The test itself, inside that copy
SelftestResult selftest_stuck_copy(const HarnessOptions& options, const std::string& out);
