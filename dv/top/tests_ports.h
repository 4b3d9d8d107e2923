#pragma once

#include <string>
#include <vector>

#include "harness.h"

struct PortsResult {
  std::vector<std::string> failures;
  std::string detail;
};

// Random backpressure on every AXI4 channel, system side and core side, in one mode
PortsResult ports_backpressure(const HarnessOptions& options, Mode mode);
// A rollback start swept across AR, AW and W offers, with reads outstanding on the bus
PortsResult ports_rollback_sweep(const HarnessOptions& options);
// An AW accepted in the snap_ack cycle, then a mismatch before the next commit
PortsResult ports_snap_ack_write(const HarnessOptions& options);
// A write waiting at the boundary of a change from fail-silent to rollback mode, then a rollback
PortsResult ports_mode_change_write(const HarnessOptions& options);
// Page-hit and side-effecting reads after held writes (programs basic and sewrites)
PortsResult ports_held_reads(const HarnessOptions& basic, const HarnessOptions& sewrites);
// rst_ni in mid-traffic, then an access in the first cycle after it ends
PortsResult ports_reset(const HarnessOptions& options);
// Loads and stores right after stores to one doubleword, with rollbacks (program samedw)
PortsResult ports_same_doubleword(const HarnessOptions& options);
// Every register read after a write, and while the counters move
PortsResult ports_registers(const HarnessOptions& options);
// Undo-logging stall on the stream with loads and stores after stores (program stall30)
PortsResult ports_stall(const HarnessOptions& options);
// TCM load and store discarded in the rollback start, and a store in the release cycle (program samedw)
PortsResult ports_tcm_rollback(const HarnessOptions& options);
