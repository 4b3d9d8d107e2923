#pragma once

#include <string>
#include <vector>

#include "harness.h"

struct ReviewResult {
  std::vector<std::string> failures;
  std::string detail;
};

// Bus B responses out of order across IDs while entries free in acceptance order
ReviewResult b_out_of_order(const HarnessOptions& options);
// Error bursts mixed into the released stream, in both lockstep modes
ReviewResult release_bound_errors(const HarnessOptions& options);
// A window write released behind a 16-beat window read that the main takes slowly
ReviewResult window_write_behind_read(const HarnessOptions& options);
// A window read posted around the release of a committed window write
ReviewResult window_read_meets_write(const HarnessOptions& options);
// An uncorrectable command at the head of the release next to a mismatch in rollback mode.
// store names the command words.
ReviewResult cmd_ue_with_mismatch(const HarnessOptions& options, const std::string& store);
// An uncorrectable command or beat behind committed writes that drain during a rollback.
// store names the command words.
ReviewResult cmd_ue_in_rollback(const HarnessOptions& options, const std::string& store);
// An uncorrectable command or beat reached by the release after a fatal fault in
// fail-silent mode. store names the command words.
ReviewResult cmd_ue_after_fatal(const HarnessOptions& options, const std::string& store);
// A flipped copy of the finished flag of a write that has finished but keeps its
// entry behind an older write, then a read of a page no write holds. The paths
// name the two copies.
ReviewResult page_finished_upset(const HarnessOptions& options, const std::string& done, const std::string& done_n);
// An uncorrectable beat in a committed CAN window write, between window and bus writes
ReviewResult window_beat_ue(const HarnessOptions& options);
// Corrected held beats of committed writes while a rollback checks two slots with a corrected word,
// and with log set while it replays corrected log entries
ReviewResult corrected_together(const HarnessOptions& options, bool log);
// The example of the held command check: command upsets before, in and after the take cycle.
// store names the command words.
ReviewResult cmd_take_cycle(const HarnessOptions& options, const std::string& store);
// Commands taken before the E of an uncorrectable beat are counted, later ones not taken.
// store names the command words.
ReviewResult beat_ue_take_stop(const HarnessOptions& options, const std::string& store);
