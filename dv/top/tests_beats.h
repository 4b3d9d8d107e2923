#pragma once

#include <string>
#include <vector>

#include "harness.h"

struct BeatsResult {
  std::vector<std::string> failures;
  std::string detail;
};

// Upsets of held beats in rollback and fail-silent mode (program beats)
BeatsResult held_beat_upset(const HarnessOptions& options);
// Bursts of 17, 32 and 256 beats in split mode (program longburst)
BeatsResult split_long_burst(const HarnessOptions& options);
