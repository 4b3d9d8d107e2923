#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"

struct HeldResult {
  std::vector<std::string> failures;
  std::string detail;
};

// RELEASE RECORD
// Every write the main's port accepts, in release order, with the cycle R from
// which it may leave and the cycle P in which it is presented on axi_req_o or
// main_can_reg_o. The monitor owns the harness's cycle hook while it lives.
class ReleaseMonitor {
 public:
  struct Beat {
    uint64_t data = 0, strb = 0;
    bool last = false;
  };
  struct Write {
    uint64_t accepted = 0;
    AxiAx ax;
    Mode mode = MODE_FAIL_SILENT;
    bool window = false;
    bool error = false;  // more than 16 beats, never presented
    bool dropped = false;  // by a rollback, never presented
    bool measured = false;
    uint64_t wlast = 0;  // WLAST handshake at the main's port
    uint64_t presented = 0;
    uint64_t aw_taken = 0;  // AW accepted on axi_req_o
    uint64_t done = 0;      // last W beat taken by the bus, or last window access
    AxiAx bus_ax;           // as first presented on axi_req_o
    std::vector<Beat> main_beats, out_beats;
    std::vector<uint64_t> window_addr;  // address of each window access
    int beats() const { return int(ax.len) + 1; }
  };

  struct Bound {
    uint64_t release = 0;  // R
    uint64_t limit = 0;    // the latest P the specification allows
    int errors = 0, stalls = 0, window_reads = 0;
    bool behind = false;   // the second term applies
  };

  struct Stats {
    size_t writes = 0;
    size_t idle = 0;         // first write with every older one gone before R
    int worst_margin = 1 << 30;
    uint64_t worst_delay = 0;  // largest P - R
    uint64_t worst_limit = 0;  // its limit - R
    size_t over_limit = 0, idle_late = 0;
    std::string line(const std::string& name) const;
  };

  explicit ReleaseMonitor(Harness& harness);
  ~ReleaseMonitor();
  ReleaseMonitor(const ReleaseMonitor&) = delete;
  ReleaseMonitor& operator=(const ReleaseMonitor&) = delete;

  // forget everything seen, for a reset of the block
  void clear();
  // writes accepted from now on are measured
  void measure() { measuring_ = true; }
  void pause() { measuring_ = false; }
  // writes first to last - 1 were dropped by a rollback
  void drop(size_t first, size_t last);
  // called at the end of every sampled cycle
  std::function<void(uint64_t cycle, const BlockIn& in, const BlockOut& out)> before_sample;

  const std::deque<Write>& writes() const { return writes_; }
  // snap_ack cycles of the main, in order
  const std::vector<uint64_t>& snaps() const { return snaps_; }
  // R of a write, 0 while it is not known
  uint64_t release_cycle(size_t index) const;
  // The limit on P of a write. Writes ahead of it that are not presented yet
  // count with their own limit, and stall cycles with those seen so far.
  Bound bound(size_t index) const;
  // Presented writes against their limits. Failures name the write.
  Stats check(std::vector<std::string>& failures);
  // Cycle by which every write whose R is known has had all its beats taken,
  // with the stall cycles seen so far. 0 when none is waiting.
  uint64_t drain_deadline() const;
  size_t stall_count() const { return stalls_.size(); }
  // presentations and window accesses that match no accepted write
  size_t unmatched() const { return unmatched_; }
  size_t checker_writes() const { return checker_writes_; }
  size_t main_window_writes() const { return main_window_writes_; }
  const std::vector<uint64_t>& rst_req_rises() const { return rst_req_rises_; }

 private:
  void sample(uint64_t cycle, const BlockIn& in, const BlockOut& out);
  uint64_t stalls_between(uint64_t from, uint64_t to) const;
  uint64_t holds_between(uint64_t from, uint64_t to) const;

  Harness& h_;
  bool measuring_ = false;
  std::deque<Write> writes_;
  std::vector<uint64_t> snaps_, stream_ends_;
  std::vector<uint64_t> stalls_;  // cycles with an AW or W beat presented and not taken
  struct Hold {
    uint64_t first = 0, last = 0;
  };
  std::vector<Hold> holds_;        // window reads holding main_can_reg_o
  std::deque<int> window_reads_;   // accesses of window reads not yet made
  int read_accesses_ = 0;
  bool aw_waiting_ = false, rst_req_ = false;
  size_t next_wlast_ = 0, next_bus_ = 0, next_bus_beats_ = 0, next_window_ = 0, last_aw_ = ~size_t(0);
  size_t unmatched_ = 0, checker_writes_ = 0, main_window_writes_ = 0;
  std::vector<uint64_t> rst_req_rises_;
};

// Release bound with a ready bus and with backpressure, in both lockstep modes
HeldResult release_bound(const HarnessOptions& beats, const HarnessOptions& window);
// Single and double upsets in held commands. store names the command words.
HeldResult held_cmd_upset(const HarnessOptions& beats, const HarnessOptions& window, const std::string& store);
// A write to CNT_CORRECTED while corrections of held commands and beats wait to be added
HeldResult cnt_corrected_clear(const HarnessOptions& options, const std::string& store);
