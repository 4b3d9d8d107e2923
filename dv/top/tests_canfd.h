#pragma once

#include <string>

#include "canfd.h"
#include "tests_can.h"

// FD and classical frames through channel 0 at one nominal and data rate pair,
// clean, with a disagreement in the arbitration, data and CRC phases, after an
// arbitration loss and after another node's error flag, in rollback mode
CanResult canfd_rate_pair(const HarnessOptions& options, const FdRates& rates, const std::string& vcd);
// The cases of one kind alone at 1 Mbit/s with 8 Mbit/s: "lost" (arbitration
// loss), "other_flag" (another node's error flag) or "third_bit" (a frame in the
// third intermission bit)
CanResult canfd_cases(const HarnessOptions& options, const std::string& kind, const std::string& vcd);
// The FD models against each other and against sigrok-cli, without the block
CanResult canfd_models(const std::string& out);
// Disagreements in the ACK delimiter, every EOF bit and the intermission after a late
// or early ACK at 1 Mbit/s with 8 Mbit/s, and a short pulse of one copy followed by
// the copies' SOF
CanResult canfd_ack_resync(const HarnessOptions& options);
