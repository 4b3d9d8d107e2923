#pragma once

#include <string>
#include <vector>

#include "harness.h"

struct VoteResult {
  std::vector<std::string> failures;
  std::string detail;
};

VoteResult vote_faults_each_half(const HarnessOptions& options);
VoteResult vote_faults_random(const HarnessOptions& options);
VoteResult vote_resync_bound_full(const HarnessOptions& options);
VoteResult vote_resync_in_ckpt(const HarnessOptions& options);
VoteResult vote_main_fault_rollback(const HarnessOptions& options);
VoteResult vote_remaining_mismatch(const HarnessOptions& options);
VoteResult vote_mismatch_in_rollback(const HarnessOptions& options);
VoteResult vote_two_slices_one_cycle(const HarnessOptions& options);
VoteResult vote_se_read_outvote(const HarnessOptions& options);
VoteResult vote_selftest(const HarnessOptions& options);
VoteResult vote_selftest_miss(const HarnessOptions& options);
VoteResult vote_mode_changes(const HarnessOptions& options);
VoteResult vote_reset_in_resync(const HarnessOptions& options);
VoteResult vote_ftti_resync(const HarnessOptions& options);
// split against voting on the same store stream
VoteResult vote_stall(const HarnessOptions& options);
