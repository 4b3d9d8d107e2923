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
// Read A in window 1 with a snapshot taken while it is on the bus, a rollback to
// that checkpoint, then read C with A's AR fields (same) or another address
// (programs serecord and serecordother)
SeResult se_record_after_snapshot(const HarnessOptions& options, bool same);
// Read B presented before read A is answered, its checkpoint taken meanwhile, then
// a rollback while B's record lives (program sesecond)
SeResult se_second_read(const HarnessOptions& options);
// Read A in window 1 answered, a rollback to its checkpoint that leaves the record
// pending, and a MODE write of fail-silent or split in the rollback, after the release,
// after the re-run read's acceptance or after its answer (program semode)
SeResult se_record_mode_change(const HarnessOptions& options, Mode target);
