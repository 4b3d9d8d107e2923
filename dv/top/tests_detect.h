#pragma once

#include <functional>
#include <string>
#include <vector>

#include "harness.h"

struct DetectResult {
  std::vector<std::string> failures;
  std::string detail;
};

// Every compared bit of the checker flipped for one cycle, one rollback each,
// and the low and high bit of the main's retire fields and of its AXI4 and TCM
// request fields while idle (rollback mode, one run)
DetectResult detect_every_bit(const HarnessOptions& options);
// The low and high bit of every compared field in fail-silent mode, one run each
DetectResult detect_fields_failsilent(const HarnessOptions& options);
// Mismatches timed against reset release, a rollback, a checkpoint, a mode
// change and a stalled main, lasting and repeated ones, and split mode. The
// cases run program basic, and those of a stalled main run ports, writes33 or fill.
DetectResult detect_cycles(const std::function<HarnessOptions(const std::string&)>& options_for);
