#pragma once

#include <string>
#include <vector>

#include "harness.h"

struct PageResult {
  std::vector<std::string> failures;
  std::string detail;
};

// A page bit of a held write upset in its command word, then a read of that
// write's page, for every page bit and three places in the held set, and
// flipped page parity bits. store and parity name the stored words and bits.
PageResult page_upset(const HarnessOptions& options, const std::string& store, const std::string& parity);
// Per-entry bits that decide whether a held write holds a page, as paths below flm_top
struct PageFlagPaths {
  std::string error_burst, split, split_n, done, done_n, release_bad;
};
// Each of those bits flipped in the oldest, a middle and the youngest held
// write of a round, with a read of that write's page or of another page behind it
PageResult page_flag_upset(const HarnessOptions& options, const PageFlagPaths& paths);
// A read of the page of a write whose bus B is held back, and a read right
// after a change into split mode with committed writes still queued
PageResult page_hold_bus(const HarnessOptions& options);
// FIXED, INCR and WRAP bursts of several sizes to and from the CAN register window
PageResult can_window_bursts(const HarnessOptions& options);
