#pragma once

#include <string>
#include <vector>

#include "harness.h"

struct CanResult {
  std::vector<std::string> failures;
  std::string detail;
};

// A disagreement at every field of base, extended and remote frames, from either
// copy, on four channels with different bit timings, in rollback mode
CanResult can_fields(const HarnessOptions& options);
// Four channels in mid-frame when one disagrees in fail-silent mode, then reset
CanResult can_failsilent_others(const HarnessOptions& options);
// Error and overload flags of another node on the bus, then a disagreement
CanResult can_other_flags(const HarnessOptions& options);
// A disagreement during a rollback caused elsewhere, before and after the re-arm
CanResult can_in_rollback(const HarnessOptions& options);
// A second disagreement on one channel just within and beyond the FTTI
CanResult can_repeat_window(const HarnessOptions& options);
// Copies that differ in split mode, on four channels with different bit timings
CanResult can_split(const HarnessOptions& options);
// Checker dominant while the channel is masked, up to and in the re-arm cycle
CanResult can_masked(const HarnessOptions& options);
// Split to lockstep with frames on the bus at four bit timings, then a disagreement
// in the first frame of every channel
CanResult can_entry_timings(const HarnessOptions& options);
// Disagreements in the self-test injection cycles of the CAN slice and the guardians
CanResult can_selftest_meet(const HarnessOptions& options);
// A disagreement of the copies in a guardian channel's own injection cycle
// (offset 0) or in the cycle after it (offset 1), on every channel, in rollback
// and fail-silent mode
CanResult can_injection_meet(const HarnessOptions& options, int offset);
// A frame from both copies of every channel in the first bits after rst_ni
CanResult can_after_reset(const HarnessOptions& options);
// Disagreements in the ACK delimiter, every EOF bit and the intermission after an ACK
// that moved the copies' grid late or early by the jump width, and a short pulse of one
// copy followed by the copies' SOF, at 125, 500 or 1000 kbit/s
CanResult can_ack_resync(const HarnessOptions& options, int kbit);
