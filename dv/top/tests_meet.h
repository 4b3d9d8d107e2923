#pragma once

#include <string>
#include <vector>

#include "harness.h"

struct MeetResult {
  std::vector<std::string> failures;
  std::string detail;
};

// A single flipped bit in every log RAM word while the halves are in reset, so
// that every replayed entry is corrected (program fill)
MeetResult replay_corrected(const HarnessOptions& options);
// A MODE write to fail-silent during the replay of a rollback, then a mismatch
// in the new mode
MeetResult mode_write_in_rollback(const HarnessOptions& options);
// Counter clears and IRQ_STATUS W1C writes from three cycles before to two
// cycles after a commit or a rollback start
MeetResult clear_meets_event(const HarnessOptions& options);
// A second software request at every cycle of a checkpoint (programs idle and
// slowreads), requests during a rollback, and a request around the cycle of a
// timer trigger
MeetResult trigger_meets_checkpoint(const HarnessOptions& options, const HarnessOptions& reads);
// A MODE write while a change to another mode is under way, from rollback and
// from split mode (program idle)
MeetResult mode_write_in_mode_change(const HarnessOptions& options);
// A CAN disagreement and a retire mismatch in fail-silent mode, and a mismatch
// after the re-arm and the FTTI expiry, each in one cycle and one cycle apart
MeetResult fatal_causes_together(const HarnessOptions& options);
// A second mismatch before the comparator is re-armed, in rollback mode
MeetResult mismatch_before_rearm(const HarnessOptions& options);
// rst_ni during the restore of a rollback, then a rollback after the reset
MeetResult reset_in_rollback(const HarnessOptions& options);
