#pragma once

#include <string>
#include <vector>

#include "harness.h"

struct RecordReviewResult {
  std::vector<std::string> failures;
  std::string detail;
};

// Read A answered in rollback mode, a MODE write of fail-silent and then of split
// whose checkpoint follows A, and a rollback before that commit (program seonce)
RecordReviewResult se_record_change_abandoned(const HarnessOptions& options);
// Read A answered, a checkpoint after it with the rollback start in its commit
// cycle, and a MODE write of fail-silent during that rollback (program seonce)
RecordReviewResult se_record_commit_in_start(const HarnessOptions& options);
