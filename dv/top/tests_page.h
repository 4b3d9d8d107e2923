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
// A read of the page of a write whose bus B is held back, and a read right
// after a change into split mode with committed writes still queued
PageResult page_hold_bus(const HarnessOptions& options);
// FIXED, INCR and WRAP bursts of several sizes to and from the CAN register window
PageResult can_window_bursts(const HarnessOptions& options);
