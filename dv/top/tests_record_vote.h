#pragma once

#include <string>
#include <vector>

#include "harness.h"

struct RecordVoteResult {
  std::vector<std::string> failures;
  std::string detail;
};

// Read A answered in rollback mode, a rollback to the checkpoint before it and a
// MODE write of voting during that rollback (program seonce)
RecordVoteResult se_record_vote_entry(const HarnessOptions& options);
// Read A answered in voting, a fault of the main that rolls back to the checkpoint
// before it, and a MODE write of fail-silent and then of split during that rollback
RecordVoteResult se_record_vote_exit(const HarnessOptions& options);
// Read A still on the bus at a fault of the main in voting, a MODE write of
// fail-silent during the rollback, and an outvote while the change waits
RecordVoteResult se_record_outvote_wait(const HarnessOptions& options);
