#pragma once

#include <string>

#include "harness.h"
#include "tests_can.h"

// In voting, an upset in the receive path and in the transmit path of each of the three
// controller copies of channel 0, at 125, 500 or 1000 kbit/s classical, or with data_kbit
// 8000 at 1 Mbit/s with 8 Mbit/s CAN FD
CanResult vote_can_upsets(const HarnessOptions& options, int kbit, int data_kbit, const std::string& vcd);
// Entries into voting from each mode and returns to each mode with a frame on the bus
CanResult vote_entry_exit_frames(const HarnessOptions& options, const std::string& vcd);
