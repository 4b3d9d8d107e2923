#pragma once

#include <string>
#include <vector>

#include "harness.h"

struct SeResult {
  std::vector<std::string> failures;
  std::string detail;
};

// AR field groups of a side-effecting read upset in each cycle from its
// presentation to its issue, one run per case, in rollback and fail-silent mode,
// then a re-run read whose AR differs from a pending record (program sewrites)
SeResult se_read_upset(const HarnessOptions& options);
// An R beat and a B held by the main across a rollback start or a fatal fault,
// taken in each cycle from the start to the half resets (program basic)
SeResult ports_response_hold(const HarnessOptions& options);
