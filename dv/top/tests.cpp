#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <algorithm>
#include <cstring>
#include <functional>
#include <map>
#include <optional>
#include <string>

#include "check.h"
#include "draw.h"
#include "harness.h"
#include "tests_beats.h"
#include "tests_detect.h"
#include "tests_can.h"
#include "tests_canfd.h"
#include "tests_canfd_cases.h"
#include "tests_vote_can.h"
#include "tests_held.h"
#include "tests_meet.h"
#include "tests_page.h"
#include "tests_ports.h"
#include "tests_record_review.h"
#include "tests_record_vote.h"
#include "tests_review.h"
#include "tests_se.h"
#include "tests_slot.h"
#include "tests_selftest.h"
#include "tests_vote.h"

// COMMAND LINE
struct Args {
  std::string test;
  std::string progs;  // folder with <program>.log and <program>.bin
  std::string out;    // folder for captures
  uint64_t seed = 1;
  int rounds = 2;  // faults per slice and half
  std::string program;
  uint64_t probe_cycles = 200;
  int probe_mode = -1;
  std::string slot[2];
  std::string command_store;  // command words of the held writes, below flm_top
  std::string page_parity;    // their page parity bits, below flm_top
  PageFlagPaths page_flags;   // the other per-entry bits of the page rule, below flm_top
};

static Args args;

constexpr uint64_t MAX_BASE_ID = 0x7ef;  // the seven high ID bits never all recessive

static HarnessOptions options_for(const std::string& program, const std::string& vcd = "") {
  HarnessOptions o;
  o.main_log = args.progs + "/" + program + ".log";
  o.image = args.progs + "/" + program + ".bin";
  o.seed = args.seed;
  o.slot_path[0] = args.slot[0];
  o.slot_path[1] = args.slot[1];
  if (!vcd.empty()) o.vcd = args.out + "/" + vcd;
  return o;
}

// RESULT
struct Result {
  std::vector<std::string> failures;
  std::string detail;
  bool expect(bool condition, const std::string& text) {
    if (!condition) {
      failures.push_back(text);
      std::printf("  FAIL: %s\n", text.c_str());
    }
    return condition;
  }
};

static void take_errors(Result& r, Harness& h) {
  for (size_t i = 0; i < h.errors.size() && i < 10; i++) r.failures.push_back(h.errors[i]);
  if (h.errors.size() > 10)
    r.failures.push_back(std::to_string(h.errors.size() - 10) + " further scoreboard errors");
}

// COMMON SET-UP
// Out of reset with the address windows set and CKPT_TIMER written where a
// timer is given, then the mode entered. Fail-silent is the mode after reset.
static void bring_up(Result& r, Harness& h, Mode mode, std::optional<uint32_t> timer = std::nullopt) {
  reset_block(h);
  h.configure_windows();
  if (timer) h.write_reg(reg::CKPT_TIMER, *timer);
  if (mode == MODE_ROLLBACK) r.expect(h.set_mode(MODE_ROLLBACK), "rollback mode entered");
  if (mode == MODE_SPLIT) r.expect(h.set_mode(MODE_SPLIT), "split mode entered");
}

// (a) APB4 REGISTERS
static Result test_apb() {
  Result r;
  Harness h(options_for("basic"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  h.check_reset_values = true;
  h.set_reset(true);
  h.run(6);
  h.set_reset(false);

  // access in the first cycle after reset ends: its access phase falls before R0
  bool err = false;
  uint64_t c0 = h.cycle();
  uint32_t id = h.read_reg(reg::ID, &err);
  r.expect(id == reg::ID_VALUE && !err, "ID read in the first cycle after reset returned " +
                                            std::to_string(id) + (err ? " with PSLVERR" : ""));
  r.expect(h.apb_waits >= 1, "access phase before R0 gets a wait state (got " + std::to_string(h.apb_waits) + ")");
  h.run(8);
  r.expect(h.main_rst_rise == c0 + 3, "main_rst_no rises in R0+1 (cycle " +
                                          std::to_string(int64_t(h.main_rst_rise - c0)) + " after release, expected 3)");
  r.expect(h.chk_rst_rise == h.main_rst_rise + STAGGER, "chk_rst_no rises STAGGER cycles after main_rst_no");

  // setup phase in R0 completes without wait states
  reset_block(h, 4);
  h.run(2);
  uint64_t waits = h.apb_waits;
  id = h.read_reg(reg::ID, &err);
  r.expect(id == reg::ID_VALUE && !err && h.apb_waits == waits, "access with its setup phase in R0");
  r.expect(h.read_reg(reg::ID) == reg::ID_VALUE, "ID register");
  r.expect(h.read_reg(reg::KEY) == 0, "KEY reads 0 after reset");

  // closed: configuration write refused
  uint32_t timer_reset = h.read_reg(reg::CKPT_TIMER);
  r.expect(h.write_reg(reg::CKPT_TIMER, 1234), "configuration write before the key gives PSLVERR");
  r.expect(h.read_reg(reg::CKPT_TIMER) == timer_reset, "refused write leaves CKPT_TIMER unchanged");

  // open
  r.expect(!h.write_reg(reg::KEY, reg::KEY_OPEN_VALUE), "KEY_OPEN accepted");
  r.expect(h.read_reg(reg::KEY) == 1, "KEY reads open");
  r.expect(!h.write_reg(reg::CKPT_TIMER, 1234), "open configuration write accepted");
  r.expect(h.read_reg(reg::CKPT_TIMER) == 1234, "CKPT_TIMER reads back");

  // lock
  r.expect(!h.write_reg(reg::IRQ_STATUS, 0xffffffffu), "IRQ_STATUS clear");
  r.expect(!h.write_reg(reg::KEY, reg::KEY_LOCK_VALUE), "KEY_LOCK accepted");
  r.expect(h.read_reg(reg::KEY) == 2, "KEY reads locked");
  r.expect(h.write_reg(reg::CKPT_TIMER, 99), "locked write gives PSLVERR");
  r.expect(h.read_reg(reg::CKPT_TIMER) == 1234, "locked write ignored");
  r.expect(h.write_reg(reg::KEY, reg::KEY_OPEN_VALUE), "KEY_OPEN after lock gives PSLVERR");
  r.expect(h.read_reg(reg::KEY) == 2, "KEY_OPEN after lock does not reopen");
  r.expect(h.write_reg(reg::CKPT_TIMER, 77), "locked write still refused after a second key");
  r.expect((h.read_reg(reg::IRQ_STATUS) >> 6) & 1, "IRQ_STATUS records the locked write");

  // map errors
  r.expect(h.write_reg(reg::ID, 0), "write to a read-only register gives PSLVERR");
  bool unmapped = false;
  uint32_t value = h.read_reg(0xffc, &unmapped);
  r.expect(unmapped && value == 0, "unmapped read gives PSLVERR and reads 0");
  r.expect(h.write_reg(0xffc, 1), "unmapped write gives PSLVERR");
  r.expect(!h.write_reg(reg::CKPT_REQ, 0), "operational register writable while locked");

  // reset ends the lock, then an access in its first cycle
  reset_block(h, 5);
  uint32_t key = h.read_reg(reg::KEY, &err);
  r.expect(key == 0 && !err, "KEY reads 0 in the first cycle after the second reset");
  r.expect(h.read_reg(reg::CKPT_TIMER) == timer_reset, "CKPT_TIMER back to its reset value");
  r.expect(timer_reset == 0, "CKPT_TIMER resets to 0");
  r.expect(h.read_reg(reg::FTTI) == 16384, "FTTI reset value");
  r.expect(h.read_reg(reg::RB_LIMIT) == 3, "RB_LIMIT reset value");
  r.expect(h.read_reg(reg::CAN_BT0) == 0x00033604u, "CAN_BT0 reset value");
  take_errors(r, h);
  return r;
}

// (b) LOCKSTEP WITHOUT FAULTS
static Result test_lockstep_failsilent() {
  Result r;
  Harness h(options_for("basic"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  bring_up(r, h, MODE_FAIL_SILENT, 1500);
  r.expect(wait_running(h), "main half runs");
  h.run(30000);
  size_t index = h.main->index();
  h.run(500);
  // a write leaves once compared, so everything issued 500 cycles ago is out
  size_t expected = h.model->writes_before(index).size();
  r.expect(h.device->writes.size() >= expected, "device saw " + std::to_string(h.device->writes.size()) +
                                                    " writes, " + std::to_string(expected) + " were due");
  r.expect(h.err_edges.empty(), "error pin stays static");
  r.expect(!h.commits.empty(), "checkpoints committed in fail-silent mode");
  r.detail = std::to_string(h.main_retired) + " retired, " + std::to_string(h.device->writes.size()) +
             " device writes";
  take_errors(r, h);
  return r;
}

static Result test_lockstep_clean() {
  Result r;
  Harness h(options_for("basic"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  ReleaseMonitor release(h);
  bring_up(r, h, MODE_ROLLBACK, 1500);
  r.expect(wait_running(h), "main half runs");
  h.run(40000);
  // final checkpoint so that every write of the run is released
  h.write_reg(reg::CKPT_REQ, 1);
  h.run(2000);
  r.expect(h.err_edges.empty(), "error pin stays static");
  r.expect(!h.rst_req(), "no reset request");
  r.expect(h.slots_attached(), "slot RAMs reachable for the CRC check");
  r.expect(!h.commits.empty(), "checkpoints committed");
  size_t committed = h.commits.empty() ? 0 : h.commits.back().index;
  size_t expected = h.model->writes_before(committed).size();
  // The last commit can fall in the final cycles of the run, so its writes get the release bound.
  uint64_t deadline = 0;
  h.run_until(20000, [&] {
    deadline = release.drain_deadline();
    return h.device->writes.size() >= expected || !deadline || h.cycle() > deadline;
  });
  r.expect(h.device->writes.size() >= expected,
           "device saw " + std::to_string(h.device->writes.size()) + " writes, committed intervals hold " +
               std::to_string(expected) + " (release bound passed in cycle " + std::to_string(deadline) + ")");
  r.expect(h.main_retired > 2000, "main retired " + std::to_string(h.main_retired));
  r.detail = std::to_string(h.main_retired) + " retired, " + std::to_string(h.commits.size()) +
             " commits, " + std::to_string(h.device->writes.size()) + " device writes, " +
             std::to_string(h.device->pops.size()) + " pops";
  take_errors(r, h);
  return r;
}

// (c) RANDOM SINGLE-BIT FLIPS
struct LatencyStats {
  int min = 1 << 30, max = -1, count = 0;
  void add(int latency) {
    if (latency < min) min = latency;
    if (latency > max) max = latency;
    count++;
  }
};

static LatencyStats latency_stats;

static int measure_latency(Harness& h, const FaultRecord& f) {
  for (uint64_t edge : h.err_edges)
    if (edge > f.diverge_cycle) return int(edge - f.diverge_cycle);
  return -1;
}

// Recoverable pattern: an inversion every 8 cycles from the first edge. Once the
// main is released and 16 cycles have passed since the start, the pattern stops
// at its next inversion to 0, or at once when the pin is 0. When the settle
// cycle falls on an inversion, either reading of "at once" is accepted.
static std::vector<uint64_t> recoverable_edges(uint64_t start, uint64_t release, bool edge_first) {
  uint64_t settle = std::max(release, start + 16);
  std::vector<uint64_t> edges;
  uint64_t c = start;
  for (; edge_first ? c <= settle : c < settle; c += 8) edges.push_back(c);
  if (edges.size() % 2 == 1) edges.push_back(c);
  return edges;
}

static std::string edge_text(const std::vector<uint64_t>& edges) {
  std::string text = "{";
  for (size_t i = 0; i < edges.size() && i < 64; i++) text += (i ? " " : "") + std::to_string(edges[i]);
  if (edges.size() > 64) text += " ... (" + std::to_string(edges.size()) + ")";
  return text + "}";
}

static Result test_faults(Mode mode) {
  Result r;
  const char* mode_name = mode == MODE_ROLLBACK ? "rollback" : "fail-silent";
  int fault_number = 0;
  for (int round = 0; round < args.rounds; round++)
  for (int half = 0; half < 2; half++) {
    for (int s = 0; s < NUM_FAULT_SLICES; s++) {
      Harness h(options_for("basic"));
      if (!r.expect(h.ok(), h.load_error())) return r;
      reset_block(h);
      h.configure_windows();
      h.write_reg(reg::CKPT_TIMER, 700);
      if (mode == MODE_ROLLBACK && !h.set_mode(MODE_ROLLBACK, 50000)) {
        r.expect(false, "rollback mode not entered");
        take_errors(r, h);
        return r;
      }
      if (!wait_running(h)) {
        r.expect(false, "main half does not run");
        take_errors(r, h);
        return r;
      }
      h.write_reg(reg::IRQ_ENABLE, 0x3);
      h.run(1000 + (args.seed * 977 + fault_number * 131) % 2000);
      fault_number++;
      FaultPlan plan;
      plan.earliest = h.cycle();
      plan.main = half == 0;
      plan.slice = Slice(s);
      h.plan_fault(plan);
      h.fault_window = true;
      size_t edges_before = h.err_edges.size();
      h.run_until(20000, [&] { return !h.faults.empty() && h.faults[0].diverge_cycle != 0; });
      std::string name = std::string(plan.main ? "main " : "checker ") + SLICE_NAMES[s];
      if (h.faults.empty() || !h.faults[0].diverge_cycle) {
        r.expect(false, name + ": fault never reached a compared output");
        continue;
      }
      const FaultRecord f = h.faults[0];
      h.run(40);
      int latency = measure_latency(h, f);
      r.expect(h.err_edges.size() > edges_before, name + ": no error pin edge");
      if (latency >= 0) latency_stats.add(latency);
      r.expect(latency == PIN_LATENCY,
               name + ": mismatch-to-pin latency " + std::to_string(latency) + " (expected 3)");
      // the fault is seen in E = D+2, its IRQ_STATUS bit is set in E+1 and irq_o follows in E+2
      bool irq_on_time = false;
      for (uint64_t rise : h.irq_rises) irq_on_time |= rise == f.diverge_cycle + 4;
      r.expect(irq_on_time, name + ": irq_o does not rise in D+4");

      if (mode == MODE_FAIL_SILENT) {
        r.expect(h.rst_req(), name + ": fail-silent raises the reset request");
        if (h.rst_req_seen)
          r.expect(h.rst_req_rise == f.diverge_cycle + PIN_LATENCY,
                   name + ": reset request rose at D+" +
                       std::to_string(int64_t(h.rst_req_rise - f.diverge_cycle)));
        // fatal pattern: an inversion every 2 cycles until reset
        std::vector<uint64_t> seen(h.err_edges.begin() + edges_before, h.err_edges.end());
        std::vector<uint64_t> want;
        for (uint64_t c = f.diverge_cycle + PIN_LATENCY; c < h.cycle(); c += 2) want.push_back(c);
        r.expect(seen == want, name + ": error pin edges " + edge_text(seen) + ", expected " + edge_text(want));
      } else {
        size_t restores = h.restore_cycles.size();
        h.run_until(5000, [&] { return h.main_restart_cycles.size() && h.main_restart_cycles.back() > f.diverge_cycle && h.restore_cycles.size(); });
        r.expect(h.restore_cycles.size() > restores || !h.restore_cycles.empty(),
                 name + ": no restore after the mismatch");
        r.expect(!h.rst_req(), name + ": rollback mode must not request a reset");
        r.expect((h.read_reg(reg::CNT_ROLLBACK) & 0xffff) == 1, name + ": CNT_ROLLBACK is 1");
        r.expect((h.read_reg(reg::IRQ_STATUS) & 5) == 5, name + ": IRQ_RECOVERABLE and IRQ_RB_DONE set");
        h.fault_window = false;
        h.run(3000);
        std::vector<uint64_t> seen(h.err_edges.begin() + edges_before, h.err_edges.end());
        uint64_t release = 0;
        for (uint64_t c : h.main_restart_cycles)
          if (c > f.diverge_cycle && !release) release = c;
        std::vector<uint64_t> want = recoverable_edges(f.diverge_cycle + PIN_LATENCY, release, false);
        std::vector<uint64_t> other = recoverable_edges(f.diverge_cycle + PIN_LATENCY, release, true);
        bool pin_ok = release && (seen == want || seen == other);
        r.expect(pin_ok, name + ": error pin edges " + edge_text(seen) + ", expected " + edge_text(want));
        if (!pin_ok) {
          std::vector<uint64_t> snaps, restores;
          for (const CommitRecord& c : h.commits)
            if (c.cycle > f.diverge_cycle) snaps.push_back(c.cycle);
          for (uint64_t c : h.restore_cycles)
            if (c > f.diverge_cycle) restores.push_back(c);
          std::printf("  %s: commits seen at %s, restores at %s, CNT_ROLLBACK %u, CNT_MISMATCH %u\n",
                      name.c_str(), edge_text(snaps).c_str(), edge_text(restores).c_str(),
                      h.read_reg(reg::CNT_ROLLBACK) & 0xffff, h.read_reg(reg::CNT_MISMATCH) & 0xffff);
        }
        r.expect(!h.err(), name + ": error pin back to static after recovery");
      }
      for (size_t i = 0; i < h.errors.size() && i < 3; i++) r.failures.push_back(name + ": " + h.errors[i]);
      std::printf("  %s %s: D=%" PRIu64 " bit %d latency %d\n", mode_name, name.c_str(),
                  f.diverge_cycle, f.bit, latency);
    }
  }
  return r;
}

// (d) ROLLBACK WITH A FULL LOG
static Result test_rollback_full() {
  Result r;
  Harness h(options_for("fill"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  bring_up(r, h, MODE_ROLLBACK, 0);
  r.expect(wait_running(h), "main half runs");
  // Slow streams keep the high-water checkpoint open, so stores fill the log.
  h.main->set_stream_delay(600);
  h.chk->set_stream_delay(600);
  uint64_t stall_run = 0, stalls = h.main_tcm_stalls;
  bool full = h.run_until(20000, [&] {
    stall_run = h.main_tcm_stalls == stalls + 1 ? stall_run + 1 : 0;
    stalls = h.main_tcm_stalls;
    return stall_run > 20;
  });
  r.expect(full, "log never filled (no store stall seen)");
  // The fault comes up to 64 cycles into the stall, because the open checkpoint can
  // commit a few hundred cycles after the log fills.
  SeedDraw draw(args.seed, 15);
  const uint64_t wait = draw.pick(0, 64), stalled = h.main_tcm_stalls;
  const size_t commits = h.commits.size();
  h.run(wait);
  r.expect(h.commits.size() == commits && h.main_tcm_stalls - stalled == wait,
           "the log is no longer full after " + std::to_string(wait) + " cycles (stimulus): " +
               std::to_string(h.main_tcm_stalls - stalled) + " stalls, " +
               std::to_string(h.commits.size() - commits) + " commits");
  FaultPlan plan;
  plan.earliest = h.cycle();
  plan.slice = draw.choose(std::vector<Slice>{S_READY, S_RETIRE, S_TCM});
  // A flipped TCM request of the main would go to the tap as a store of its own.
  plan.main = plan.slice != S_TCM && draw.flip();
  h.plan_fault(plan);
  h.fault_window = true;
  h.run(5);
  uint64_t first_edge = 0;
  h.run_until(100, [&] { return !h.err_edges.empty(); });
  if (!h.err_edges.empty()) first_edge = h.err_edges.front();
  r.expect(first_edge != 0, "no error pin edge");
  bool restarted = h.run_until(3000, [&] {
    return first_edge && !h.main_restart_cycles.empty() && h.main_restart_cycles.back() > first_edge &&
           !h.restore_cycles.empty();
  });
  h.fault_window = false;
  r.expect(restarted, "main never restarted after the rollback");
  if (restarted) {
    uint64_t cycles = h.main_restart_cycles.back() - first_edge;
    std::printf("rollback with a full log: %" PRIu64 " cycles from the first pin edge to the restarted fetch (limit 1300)\n",
                cycles);
    r.expect(cycles <= 1300, "rollback took " + std::to_string(cycles) + " cycles");
    r.detail = std::to_string(cycles) + " cycles, " + SLICE_NAMES[plan.slice] + " fault in the " +
               (plan.main ? "main" : "checker");
  }
  h.run(2000);
  take_errors(r, h);
  return r;
}

// (e) LOGGING STALL
static uint64_t cycles_to_retire(Mode mode, uint64_t count, Harness& h) {
  reset_block(h);
  h.configure_windows();
  h.write_reg(reg::CKPT_TIMER, 0);
  if (mode != MODE_FAIL_SILENT) h.set_mode(mode);
  wait_running(h);
  return retire_cycles(h, count);
}

static Result test_stall() {
  Result r;
  const uint64_t count = 30000;
  Harness split(options_for("stores30"));
  Harness rollback(options_for("stores30"));
  if (!r.expect(split.ok(), split.load_error())) return r;
  size_t stores = 0;
  for (const Insn& insn : split.main_log.insns) stores += insn.store && in_tcm(insn.addr);
  std::printf("  TCM stores are %.1f %% of the retired instructions\n",
              100.0 * double(stores) / double(split.main_log.insns.size()));
  uint64_t base = cycles_to_retire(MODE_SPLIT, count, split);
  uint64_t logged = cycles_to_retire(MODE_ROLLBACK, count, rollback);
  if (!base || !logged) {
    std::printf("undo-logging stall: not measured, the %s run did not retire %" PRIu64 " instructions\n",
                base ? "rollback-mode" : "split-mode", count);
    r.expect(false, "stall not measured");
    take_errors(r, split);
    take_errors(r, rollback);
    return r;
  }
  double percent = 100.0 * (double(logged) - double(base)) / double(base);
  std::printf("undo-logging stall: %.2f %% (%" PRIu64 " cycles against %" PRIu64 " in split mode, limit 3 %%)\n",
              percent, logged, base);
  r.expect(split.mode == MODE_SPLIT && rollback.mode == MODE_ROLLBACK, "modes entered");
  r.expect(percent < 3.0, "stall " + std::to_string(percent) + " %");
  r.detail = std::to_string(percent) + " %";
  take_errors(r, split);
  take_errors(r, rollback);
  return r;
}

// (f) CORNER CASES
static Result test_reset_mid_checkpoint() {
  Result r;
  Harness h(options_for("basic"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  bring_up(r, h, MODE_ROLLBACK, 800);
  r.expect(h.run_until(20000, [&] { return h.commits.size() >= 2; }), "two commits");
  size_t commits = h.commits.size();
  uint32_t committed_seq = h.commits.empty() ? 0 : h.commits.back().seq;
  SeedDraw draw(args.seed, 18);
  const int word = int(draw.value(90, 16, 94));
  r.expect(h.run_until(20000, [&] { return h.main->stream_pos() == word; }), "next checkpoint streams");
  h.run(4);
  reset_block(h, int(draw.pick(3, 10)));
  h.mode = MODE_FAIL_SILENT;
  h.device->writes.clear();
  h.device->pops.clear();
  h.model->restart();
  h.main_max_index = 0;
  h.run(300);
  r.expect(h.commits.size() == commits, "no commit across the reset");
  uint32_t status = h.read_reg(reg::STATUS);
  int newest = (status >> 6) & 1;
  uint32_t seq = h.read_reg(newest ? reg::SLOT1_SEQ : reg::SLOT0_SEQ);
  r.expect(((status >> (4 + newest)) & 1) == 1, "newest slot valid after reset");
  r.expect(seq == committed_seq, "newest valid slot after reset holds sequence " + std::to_string(seq) +
                                     ", last commit was " + std::to_string(committed_seq));
  uint32_t torn = h.read_reg(reg::CNT_TORN) & 0xffff;
  r.expect(torn == 1, "CNT_TORN counts the slot written at reset, read " + std::to_string(torn));
  // the next checkpoint takes the next number and goes to the torn slot
  h.configure_windows();
  h.write_reg(reg::CKPT_REQ, 1);
  h.run_until(5000, [&] { return h.commits.size() > commits; });
  r.expect(h.commits.size() > commits && h.commits.back().seq == committed_seq + 1,
           "first checkpoint after reset continues the sequence");
  take_errors(r, h);
  return r;
}

static Result test_mismatch_in_rollback() {
  Result r;
  Harness h(options_for("basic"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  bring_up(r, h, MODE_ROLLBACK, 700);
  wait_running(h);
  SeedDraw draw(args.seed, 17);
  h.run(draw.pick(3000, 6000));
  h.fault_window = true;
  h.plan_fault({h.cycle(), false, draw.choose(std::vector<Slice>{S_RETIRE, S_READY, S_TCM})});
  h.run_until(2000, [&] { return h.main_in_reset(); });
  r.expect(h.main_in_reset(), "half reset asserted by the rollback");
  // the comparator is re-armed at the latest when main_rst_no rises
  h.run_until(2000, [&] { return !h.main_in_reset(); });
  h.run(draw.pick(4, 34));
  FaultPlan second{h.cycle(), false, S_READY};
  h.plan_fault(second);
  h.run(60);
  r.expect(h.faults.size() == 2, "second fault injected");
  if (h.faults.size() == 2) {
    uint64_t d = h.faults[1].diverge_cycle;
    bool edge = false;
    for (uint64_t e : h.err_edges) edge |= e == d + PIN_LATENCY;
    r.expect(edge, "own pin edge at D+3 of the mismatch during rollback");
    r.expect(h.rst_req(), "escalation to fail-silent raises the reset request");
    uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
    r.expect(cause == 2, "FAULT_CAUSE is CAUSE_RB_MISMATCH, read " + std::to_string(cause));
    r.expect(h.main_in_reset(), "halves held in reset after the escalation");
  }
  take_errors(r, h);
  return r;
}

// Lines of sigrok-cli's CAN decoder output in one annotation row that contain
// the given text (every line when it is empty). The capture has one time unit
// per clock at a nominal 1 MHz, so the bit rate is scaled by the same factor.
static int sigrok_count(const std::string& vcd, int channel, int bit_clocks, const char* row,
                        const char* what) {
  std::string cmd = "sigrok-cli -I vcd -i " + vcd + " -P can:can_rx=rxd" + std::to_string(channel) +
                    ":nominal_bitrate=" + std::to_string(1000000 / bit_clocks) + " -A can=" + row +
                    " 2>/dev/null";
  FILE* pipe = popen(cmd.c_str(), "r");
  if (!pipe) return -1;
  char line[512];
  int count = 0;
  while (std::fgets(line, sizeof line, pipe))
    if (std::strstr(line, what)) count++;
  int status = pclose(pipe);
  return status == 0 ? count : -1;
}

// The decoder does not find its way back after an error flag and has no error
// frame decoding of its own, so the RXD capture of one channel is cut at every
// bus idle of 11 bits and each piece is decoded alone. A piece is a clean frame
// when it reaches EOF after an ACK without a warning. Any other piece that
// starts a frame is counted as flagged, because a flag breaks the frame.
struct SigrokResult {
  int clean = 0, flagged = 0, pieces = 0;
  bool ran = true;
};

static SigrokResult sigrok_pieces(const std::string& vcd, int channel, int bit_clocks) {
  SigrokResult result;
  FILE* in = std::fopen(vcd.c_str(), "r");
  if (!in) {
    result.ran = false;
    return result;
  }
  std::vector<std::pair<uint64_t, int>> changes;
  char line[256];
  uint64_t now = 0;
  std::string id = "r" + std::to_string(channel);
  while (std::fgets(line, sizeof line, in)) {
    if (line[0] == '#') now = std::strtoull(line + 1, nullptr, 10);
    else if ((line[0] == '0' || line[0] == '1') && std::string(line + 1).compare(0, id.size(), id) == 0 &&
             (line[1 + id.size()] == '\n' || line[1 + id.size()] == 0))
      changes.push_back({now, line[0] - '0'});
  }
  std::fclose(in);
  uint64_t idle = 11ull * bit_clocks;
  size_t start = 0;
  for (size_t k = 0; k < changes.size(); k++) {
    bool last = k + 1 == changes.size();
    bool gap = changes[k].second == 1 && (last || changes[k + 1].first - changes[k].first >= idle);
    if (!gap) continue;
    // piece from the first falling edge after start to this rising edge plus the idle bits
    size_t first = start;
    while (first <= k && changes[first].second == 1) first++;
    if (first <= k) {
      std::string piece = vcd + ".piece" + std::to_string(result.pieces);
      FILE* out = std::fopen(piece.c_str(), "w");
      std::fprintf(out, "$timescale 1 us $end\n$scope module can $end\n$var wire 1 r%d rxd%d $end\n"
                        "$upscope $end\n$enddefinitions $end\n#0\n1r%d\n", channel, channel, channel);
      uint64_t base = changes[first].first - 4 * bit_clocks;
      for (size_t m = first; m <= k; m++)
        std::fprintf(out, "#%llu\n%dr%d\n", (unsigned long long)(changes[m].first - base), changes[m].second,
                     channel);
      std::fprintf(out, "#%llu\n", (unsigned long long)(changes[k].first - base + idle));
      std::fclose(out);
      std::string cmd = "sigrok-cli -I vcd -i " + piece + " -P can:can_rx=rxd" + std::to_string(channel) +
                        ":nominal_bitrate=" + std::to_string(1000000 / bit_clocks) +
                        " -A can=fields:warnings 2>/dev/null";
      FILE* pipe = popen(cmd.c_str(), "r");
      int frames = 0, clean = 0;
      bool ok = false, acked = false, eof = false;
      // A warning about an EOF comes on the line after it, so the verdict on a frame
      // waits for that line, which may also be the next frame's start.
      while (pipe && std::fgets(line, sizeof line, pipe)) {
        std::string text(line);
        bool warning = text.find("must") != std::string::npos;
        if (eof) {
          if (ok && acked && !warning) clean++;
          eof = false;
          ok = false;
        }
        if (text.find("Start of frame") != std::string::npos) {
          frames++;
          ok = true;
          acked = false;
        } else if (warning) {
          ok = false;
        } else if (text.find("ACK slot: ACK") != std::string::npos) {
          acked = true;
        } else if (text == "can-1: End of frame\n") {
          eof = true;
        }
      }
      if (eof && ok && acked) clean++;
      if (!pipe || pclose(pipe) != 0) result.ran = false;
      result.pieces++;
      result.clean += clean;
      result.flagged += frames - clean;
    }
    start = k + 1;
  }
  return result;
}

static Result test_can_flag(Mode mode, int bit_clocks, bool last_eof_bit, const char* vcd) {
  Result r;
  HarnessOptions o = options_for("basic", vcd);
  o.can_bit_clocks = bit_clocks;
  Harness h(o);
  if (!r.expect(h.ok(), h.load_error())) return r;
  reset_block(h);
  h.configure_windows();
  if (bit_clocks != 80) {
    uint32_t brp = bit_clocks / 16 - 1;
    for (int c = 0; c < CAN_CHANNELS; c++)
      h.write_reg(reg::CAN_BT0 + 4 * c, (3u << 16) | (3u << 12) | (6u << 8) | brp);
  }
  if (mode == MODE_ROLLBACK) r.expect(h.set_mode(MODE_ROLLBACK), "rollback mode entered");

  // channel, frame, copy and bit drawn from the seed
  SeedDraw draw(args.seed, 11);
  const int ch = int(draw.pick(0, CAN_CHANNELS - 1));
  CanFrame frame{0x123, {0xde, 0xad, 0xbe, 0xef}};
  frame.id = uint32_t(draw.value(frame.id, 0, MAX_BASE_ID));
  frame.data = draw.bytes(draw.value(4, 1, 8), frame.data);
  const bool flip_main = draw.value(0, 0, 1) == 1;
  uint64_t start = h.cycle() + 20 * bit_clocks;
  for (int n = 0; n < 2; n++) {
    h.main_can[ch].queue(frame, start + n);
    h.chk_can[ch].queue(frame, start + n + STAGGER);
  }
  int ack_slot = 0;
  size_t frame_bits = can_frame_bits(frame, &ack_slot).size();
  // the last EOF bit, or one from the ID to the last CRC bit
  uint64_t flip_bit = last_eof_bit ? frame_bits - 1 : draw.value(30, 1, uint64_t(ack_slot) - 2);
  CanCopy& flipped = flip_main ? h.main_can[ch] : h.chk_can[ch];
  h.run_until(40 * bit_clocks, [&] { return flipped.sending(); });
  h.run(flip_bit * bit_clocks - 2);
  flipped.flip_next_bit();
  h.fault_window = true;
  h.run(300 * bit_clocks);
  h.close_vcd();
  std::printf("  channel %d, id %03x, %zu data bytes, bit %" PRIu64 " of the %s copy flipped\n", ch, frame.id,
              frame.data.size(), flip_bit, flip_main ? "main" : "checker");
  r.expect(!h.disagree_cycles[ch].empty(), "disagreement seen at the guardian inputs");
  r.expect(!h.flag_starts[ch].empty(), "guardian error flag on TXD");
  if (!h.flag_starts[ch].empty() && !h.flag_boundaries[ch].empty()) {
    uint64_t boundary = h.flag_boundaries[ch][0];
    r.expect(boundary != 0, "the main copy was transmitting at the disagreement");
    int64_t offset = int64_t(h.flag_starts[ch][0]) - int64_t(boundary);
    int64_t after = int64_t(h.flag_starts[ch][0]) - int64_t(h.disagree_cycles[ch][0]);
    std::printf("guardian flag at %d clocks per bit: %" PRId64 " cycles after the disagreement, offset %" PRId64
                " from the main copy's next bit start plus 2\n",
                bit_clocks, after, offset);
    r.expect(boundary && offset == 0, "flag start offset " + std::to_string(offset) + " (expected 0)");
    r.detail = "flag offset " + std::to_string(offset);
  }
  r.expect(h.txd_violations == 0, "no disagreeing bit on TXD outside the flag");
  if (mode == MODE_ROLLBACK) {
    r.expect(h.can_node[ch].received.size() >= 1, "the frame went out clean after the re-arm");
  } else {
    r.expect(h.rst_req(), "fail-silent CAN disagreement raises the reset request");
    uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
    r.expect(cause == 9, "FAULT_CAUSE is CAUSE_CAN_FAILSILENT, read " + std::to_string(cause));
  }
  SigrokResult decoded = sigrok_pieces(args.out + "/" + vcd, ch, bit_clocks);
  r.expect(decoded.ran, "sigrok-cli ran");
  r.expect(decoded.clean == int(h.can_node[ch].received.size()),
           "sigrok read " + std::to_string(decoded.clean) + " clean frames, the bus carried " +
               std::to_string(h.can_node[ch].received.size()));
  r.expect(decoded.flagged >= int(h.flag_starts[ch].size()),
           "sigrok flagged " + std::to_string(decoded.flagged) + " pieces for " +
               std::to_string(h.flag_starts[ch].size()) + " guardian flags");
  r.detail += ", sigrok " + std::to_string(decoded.clean) + " clean and " + std::to_string(decoded.flagged) +
              " flagged";
  take_errors(r, h);
  return r;
}

// Only the checker copy starts a frame on an idle bus, so the guardian has no
// frame of the main copy to time the flag by.
static Result test_can_checker_only() {
  Result r;
  Harness h(options_for("basic", "can_chk_only.vcd"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  const int bit = 80;
  bring_up(r, h, MODE_ROLLBACK);
  SeedDraw draw(args.seed, 12);
  const int ch = int(draw.pick(0, CAN_CHANNELS - 1));
  CanFrame frame{0x0f0, {0x5a}};
  frame.id = uint32_t(draw.value(frame.id, 0, MAX_BASE_ID));
  frame.data = draw.bytes(draw.value(1, 1, 8), frame.data);
  h.chk_can[ch].queue(frame, h.cycle() + 20 * bit + draw.pick(0, bit - 1));
  h.fault_window = true;
  h.run(200 * bit);
  h.close_vcd();
  r.expect(!h.disagree_cycles[ch].empty(), "disagreement seen at the guardian inputs");
  r.expect(!h.flag_starts[ch].empty(), "guardian error flag on TXD");
  if (!h.flag_starts[ch].empty() && !h.disagree_cycles[ch].empty()) {
    int64_t after = int64_t(h.flag_starts[ch][0]) - int64_t(h.disagree_cycles[ch][0]);
    std::printf("guardian flag with the checker copy alone: %" PRId64 " cycles after the disagreement\n", after);
    r.expect(after > 0 && after <= bit, "flag " + std::to_string(after) + " cycles after the disagreement");
    r.detail = "flag after " + std::to_string(after) + " cycles";
  }
  r.expect(h.txd_violations == 0, "no disagreeing bit on TXD outside the flag");
  r.expect(!h.rst_req(), "no escalation");
  r.expect(((h.read_reg(reg::STATUS) >> (12 + ch)) & 1) == 1, "channel " + std::to_string(ch) + " Armed again");
  SigrokResult decoded = sigrok_pieces(args.out + "/can_chk_only.vcd", ch, bit);
  r.expect(decoded.ran, "sigrok-cli ran");
  r.expect(decoded.flagged >= int(h.flag_starts[ch].size()),
           "sigrok flagged " + std::to_string(decoded.flagged) + " pieces for " +
               std::to_string(h.flag_starts[ch].size()) + " guardian flags");
  take_errors(r, h);
  return r;
}

static Result test_split_to_lockstep_frame() {
  Result r;
  Harness h(options_for("basic", "split_switch.vcd"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  bring_up(r, h, MODE_SPLIT);
  SeedDraw draw(args.seed, 13);
  const int ch = int(draw.value(1, 0, CAN_CHANNELS - 1));
  CanFrame frame{0x2a5, {1, 2, 3, 4, 5, 6, 7, 8}};
  frame.id = uint32_t(draw.value(frame.id, 0, MAX_BASE_ID));
  frame.data = draw.bytes(draw.value(8, 1, 8), frame.data);
  int ack_slot = 0;
  const uint64_t frame_bits = can_frame_bits(frame, &ack_slot).size();
  h.main_can[ch].queue(frame, h.cycle() + 100);
  h.chk_can[ch].queue(frame, h.cycle() + 100 + STAGGER);
  h.run_until(5000, [&] { return h.main_can[ch].sending(); });
  // the MODE write comes in a bit of the frame drawn from the seed
  h.run(draw.pick(0, frame_bits - 2) * 80 + draw.pick(0, 79));
  h.write_reg(reg::MODE, MODE_FAIL_SILENT);
  h.run(20000);
  h.close_vcd();
  r.expect(h.can_node[ch].received.size() == 1, "frame on the bus finished undisturbed");
  r.expect((h.read_reg(reg::MODE) & 3) == MODE_FAIL_SILENT, "lockstep entered after the frame");
  r.expect(h.err_edges.empty(), "no error across the switch");
  take_errors(r, h);
  return r;
}

// DESIGN REVIEW CASES
// FULL COMMIT BUFFER
// The hook follows the held writes as the aw_ready rule counts them: a write
// counts from its AW acceptance to the end of b+2 of its bus B, and the device
// answers in order. Its beats count from the AW acceptance until they are read
// for the held beat check, which the hook times as that check's rules give: the
// command of w is taken in the latest of R, the cycle after the command before it
// and the cycle before the last beat of the write before it is read, beat 0 is read
// two cycles later, each later beat at the earliest one cycle after the one before,
// and no beat is read while 20 read beats wait to enter the W register of
// axi_req_o. The buffer is full at the end of a cycle with 32 writes or more than
// 112 beats held, and the checkpoint request holds from then while a write of an
// open interval is among them.
struct BufferWatch {
  static constexpr uint64_t WRITES = 32, BEATS = 112, READ_AHEAD = 20;
  struct Interval {
    uint64_t full = 0;      // first cycle ending with the buffer full, after the last commit
    bool by_beats = false;  // full with fewer than 32 writes
    uint64_t request = 0;   // snap_req rise
    uint64_t ack = 0, commit = 0;
    uint64_t waiting = 0;   // AW presented and refused in the snap_req rise cycle, 1 + its index
    bool software = false;  // started by a CKPT_REQ write
  };
  std::vector<Interval> intervals{Interval{}};
  std::vector<uint64_t> accept_cycles, bus_aw_cycles, b_cycles;
  std::vector<uint64_t> write_beats, release_from;  // AWLEN+1 and R of each write, R 0 while uncommitted
  std::vector<uint16_t> writes_end, beats_end;      // held at the end of each cycle
  uint64_t committed = 0, closing = 0;  // writes accepted before the last committed and the last snap_ack
  uint64_t last_word = 0;
  size_t freed = 0;  // writes whose entry is free by the end of this cycle
  uint64_t ready_from = 0;  // aw_ready checked from this cycle, with the port open
  uint64_t ready_errors = 0, first_ready_error = 0;
  bool request_before = false;
  bool software_next = false;  // a CKPT_REQ write starts the next checkpoint

  // beat reads, from the first write after the mode change
  bool modelled = false;
  size_t reading = 0;      // write of the next beat to be read
  uint64_t beat = 0;       // that beat within the write
  uint64_t reserved = 0, reads = 0, entered = 0;
  uint64_t take = 0, take_before = 0, last_read = 0;
  bool w_before = false, w_taken_before = false;

  // Writes accepted up to the snap_ack of the mode change left in fail-silent mode,
  // and their beats count as read once presented on axi_req_o. The start must come
  // before the first commit after the change.
  bool start(uint64_t cycle) {
    ready_from = cycle;
    modelled = true;
    reading = committed;
    uint64_t before = 0;
    for (size_t w = 0; w < committed; w++) before += write_beats[w];
    return reads == before;
  }
  uint64_t writes_at(uint64_t cycle) const { return cycle < writes_end.size() ? writes_end[cycle] : 0; }
  uint64_t beats_at(uint64_t cycle) const { return cycle < beats_end.size() ? beats_end[cycle] : 0; }
  bool full_at(uint64_t cycle) const { return writes_at(cycle) >= WRITES || beats_at(cycle) > BEATS; }

  void read_beat(uint64_t cycle) {
    if (!modelled) {
      reads = entered;
      return;
    }
    if (reading >= accept_cycles.size() || !release_from[reading]) return;
    uint64_t earliest = last_read + 1;
    if (beat == 0) {
      take = std::max({release_from[reading], take_before + 1, last_read ? last_read - 1 : 0});
      earliest = std::max(earliest, take + 2);
    }
    if (cycle < earliest || reads - entered >= READ_AHEAD) return;
    reads++;
    last_read = cycle;
    if (++beat == write_beats[reading]) {
      beat = 0;
      take_before = take;
      reading++;
    }
  }

  void clock(uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    Interval& open = intervals.back();
    const bool snap_req = out.main_ctrl.snap_req;
    if (snap_req && !request_before && !open.request) {
      open.request = cycle;
      open.software = software_next;
      software_next = false;
      if (in.main_axi.aw_valid && !out.main_axi.aw_ready) open.waiting = accept_cycles.size() + 1;
    }
    request_before = snap_req;

    // a beat first presented in this cycle entered the W register at the end of the last one
    if (out.axi.w_valid && (!w_before || w_taken_before)) entered++;
    w_before = out.axi.w_valid;
    w_taken_before = out.axi.w_valid && in.axi_rsp.w_ready;
    read_beat(cycle);

    if (in.main_axi.aw_valid && out.main_axi.aw_ready && out.main_rst_n) {
      accept_cycles.push_back(cycle);
      write_beats.push_back(in.main_axi.aw.len + 1);
      release_from.push_back(0);
      reserved += in.main_axi.aw.len + 1;
    }
    if (out.axi.aw_valid && in.axi_rsp.aw_ready) bus_aw_cycles.push_back(cycle);
    if (out.axi.b_ready && in.axi_rsp.b_valid) b_cycles.push_back(cycle);
    if (in.main_stat.snap_ack && snap_req) {
      open.ack = cycle;
      closing = accept_cycles.size();
    }
    if (in.main_stat.ckpt_valid && in.main_stat.ckpt_last && out.main_ctrl.ckpt_ready) last_word = cycle;
    if (last_word && cycle == last_word + 8) {
      open.commit = cycle;
      for (uint64_t w = committed; w < closing; w++) release_from[w] = cycle + 1;
      committed = closing;
      intervals.push_back(Interval{});
    }

    // aw_ready in this cycle follows the counts at the end of the last one
    if (ready_from && cycle >= ready_from) {
      const bool want = !full_at(cycle - 1) && !snap_req;
      if (out.main_axi.aw_ready != want && !ready_errors++) first_ready_error = cycle;
    }
    while (freed < b_cycles.size() && b_cycles[freed] + 2 <= cycle) freed++;
    if (writes_end.size() <= cycle) {
      writes_end.resize(cycle + 1);
      beats_end.resize(cycle + 1);
    }
    writes_end[cycle] = uint16_t(accept_cycles.size() - freed);
    beats_end[cycle] = uint16_t(reserved - reads);
    Interval& now = intervals.back();
    if (!now.full && full_at(cycle) && accept_cycles.size() > committed) {
      now.full = cycle;
      now.by_beats = writes_at(cycle) < WRITES;
    }
  }
};

// One run of program writes33 with peripheral stores merged into bursts of up to
// burst beats. The timer is off and the program only writes, so a full buffer is
// the only trigger after the mode change.
static void buffer_full_run(Result& r, int burst, uint64_t cycles, bool beats_expected, std::string& detail) {
  const std::string run = burst > 1 ? "bursts of " + num(uint64_t(burst)) + ": " : "single beats: ";
  Harness h(options_for("writes33"));
  if (!r.expect(h.ok(), h.load_error())) return;
  h.main->set_burst_writes(burst);
  h.chk->set_burst_writes(burst);
  BufferWatch buffer;
  h.cycle_hook = [&](uint64_t cycle, const BlockIn& in, const BlockOut& out) { buffer.clock(cycle, in, out); };
  bring_up(r, h, MODE_ROLLBACK, 0);
  r.expect(wait_running(h), run + "main half runs");
  const size_t first = buffer.intervals.size() - 1;
  r.expect(buffer.start(h.cycle()), run + "beats of the writes before the mode change still held after it");
  if (burst > 1) {
    // A software checkpoint first, whose stream waits 600 cycles in both halves. The
    // bursts accepted after its snap_ack fill more than 112 beats, so the buffer is
    // full at its commit and an AW waits through the C+5 of the next checkpoint.
    h.main->set_stream_delay(600);
    h.chk->set_stream_delay(600);
    buffer.software_next = true;
    h.write_reg(reg::CKPT_REQ, 1);
    r.expect(h.run_until(5000, [&] { return buffer.intervals.size() > first + 1; }),
             run + "software checkpoint not committed");
    h.main->set_stream_delay(0);
    h.chk->set_stream_delay(0);
  }
  h.run(cycles);
  h.cycle_hook = nullptr;
  const uint64_t end = h.cycle();
  r.expect(h.commits.size() >= 3, run + "full buffer forces checkpoints");
  size_t due = h.commits.empty() ? 0 : h.model->writes_before(h.commits.front().index).size();
  r.expect(h.device->writes.size() >= due && h.device->writes.size() > 64,
           run + std::to_string(h.device->writes.size()) + " writes released");
  r.expect(h.err_edges.empty(), run + "no error");

  // Every checkpoint after the mode change starts once the buffer has been full at
  // the end of a cycle F since the last commit C, in F+2 or, when that is earlier
  // than C+5, in C+5 (Triggers, Writes in rollback mode). A write refused in the
  // snap_req rise cycle waits through the snap_ack, so it belongs to the next
  // interval. It is accepted once the buffer has room and leaves only after the
  // commit of the next interval.
  std::map<int64_t, int> latencies, after_commit;  // the second for a buffer already full at the last commit
  int waiting = 0, exact = 0, by_beats = 0, waiting_by_beats = 0;
  for (size_t k = first; k + 1 < buffer.intervals.size(); k++) {
    const BufferWatch::Interval& v = buffer.intervals[k];
    const std::string name = run + "checkpoint " + num(k - first + 1);
    if (!r.expect(v.request, name + ": no snap_req")) continue;
    if (v.software) continue;
    const uint64_t commit = k > 0 ? buffer.intervals[k - 1].commit : 0;
    const std::string seen = "snap_req rose in " + num(v.request) + ", the buffer was first full with an open write at the end of " +
                             num(v.full) + (v.by_beats ? " by its beats" : " by its writes") + ", last commit in " +
                             num(commit);
    if (!r.expect(v.full && v.full < v.request, name + ": " + seen)) continue;
    const uint64_t expected = std::max(v.full + 2, commit + 5);
    exact += r.expect(v.request == expected, name + ": " + seen + ", expected " + num(expected));
    by_beats += v.by_beats;
    const bool at_commit = v.full == commit;
    (at_commit ? after_commit : latencies)[int64_t(v.request - (at_commit ? commit : v.full))]++;
    // the stimulus wanted: an AW refused by a full buffer in the snap_req rise cycle,
    // with the next commit early enough in the run for the write to leave after it
    const uint64_t next_commit = buffer.intervals[k + 1].commit;
    if (!v.waiting || !next_commit || next_commit + 500 > end || !buffer.full_at(v.request - 1)) continue;
    const size_t write = size_t(v.waiting - 1);
    const BufferWatch::Interval& next = buffer.intervals[k + 1];
    const uint64_t accepted = write < buffer.accept_cycles.size() ? buffer.accept_cycles[write] : 0;
    const uint64_t left = write < buffer.bus_aw_cycles.size() ? buffer.bus_aw_cycles[write] : 0;
    const bool beats_full = buffer.writes_at(v.request - 1) < BufferWatch::WRITES;
    waiting_by_beats += beats_full;
    if (!waiting++ || (beats_full && waiting_by_beats == 1))
      std::printf("  %s: full at the end of %" PRIu64 ", snap_req %" PRIu64 " with write %zu waiting behind %" PRIu64
                  " writes and %" PRIu64 " beats, snap_ack %" PRIu64 ", commit %" PRIu64 ", write accepted %" PRIu64
                  ", on the bus %" PRIu64 ", next commit %" PRIu64 "\n",
                  name.c_str(), v.full, v.request, write, buffer.writes_at(v.request - 1),
                  buffer.beats_at(v.request - 1), v.ack, v.commit, accepted, left, next.commit);
    // accepted after the snap_ack, once the buffer has room (Handshakes at the main's port)
    r.expect(accepted > v.ack && !buffer.full_at(accepted - 1),
             name + ": the write waiting at snap_req was accepted in " + num(accepted) + " with " +
                 num(buffer.writes_at(accepted - 1)) + " writes and " + num(buffer.beats_at(accepted - 1)) +
                 " beats held at the end of the cycle before, snap_ack in " + num(v.ack));
    r.expect(left > next.commit, name + ": the write waiting at snap_req left in " + num(left) +
                                     ", not after the next commit in " + num(next.commit));
  }
  const int checkpoints = int(buffer.intervals.size() - 1 - first) - (burst > 1);
  r.expect(waiting > 0, run + "stimulus: no checkpoint with an AW refused by a full buffer in its snap_req rise cycle");
  if (beats_expected) {
    r.expect(by_beats > 0, run + "stimulus: no checkpoint forced by more than 112 beats");
    r.expect(waiting_by_beats > 0, run + "stimulus: no AW refused in a snap_req rise cycle by more than 112 beats");
  }
  r.expect(buffer.ready_errors == 0, run + "aw_ready differs in " + num(buffer.ready_errors) +
                                         " cycles from the counts of held writes and beats, the first in " +
                                         num(buffer.first_ready_error));
  std::string spread;
  for (const auto& [cycles, count] : latencies)
    spread += (spread.empty() ? "" : ", ") + num(uint64_t(count)) + " at full+" + num(uint64_t(cycles));
  for (const auto& [cycles, count] : after_commit)
    spread += (spread.empty() ? "" : ", ") + num(uint64_t(count)) + " at commit+" + num(uint64_t(cycles));
  std::printf("  %ssnap_req: %s; %d of %d exact, %d full by beats; %d with a write waiting, %d of them by beats\n",
              run.c_str(), spread.c_str(), exact, checkpoints, by_beats, waiting, waiting_by_beats);
  detail += (detail.empty() ? "" : "; ") + run + num(uint64_t(exact)) + " of " + num(uint64_t(checkpoints)) +
            " exact, " + num(uint64_t(by_beats)) + " by beats, " + num(uint64_t(waiting)) + " waiting";
  take_errors(r, h);
}

static Result test_buffer_full() {
  Result r;
  std::string detail;
  buffer_full_run(r, 1, 30000, false, detail);
  // 40 stores per loop: with bursts of 4, 8 or 16 beats the 29th, 15th or 9th write passes 112 beats
  const int bursts[] = {4, 8, 16};
  buffer_full_run(r, bursts[args.seed % 3], 20000, true, detail);
  r.detail = detail;
  return r;
}

static Result test_se_read_rollback() {
  Result r;
  HarnessOptions o = options_for("basic");
  o.axi_max_delay = 60;
  Harness h(o);
  if (!r.expect(h.ok(), h.load_error())) return r;
  bring_up(r, h, MODE_ROLLBACK);
  wait_running(h);
  for (int round = 0; round < 3; round++) {
    // a mismatch while the device holds a side-effecting read
    size_t pops = h.device->pops.size();
    h.run_until(40000, [&] { return h.device->pops.size() > pops; });
    h.fault_window = true;
    h.plan_fault({h.cycle(), false, S_RETIRE});
    size_t restores = h.restore_cycles.size();
    h.run_until(5000, [&] { return h.restore_cycles.size() > restores; });
    r.expect(h.restore_cycles.size() > restores, "rollback " + std::to_string(round));
    h.run(200);
    h.fault_window = false;
    h.run(3000);
  }
  size_t issued = h.model->fifo_reads_before(h.main_max_index);
  r.expect(h.device->pops.size() <= issued + 1 && h.device->pops.size() + 1 >= issued,
           "device popped " + std::to_string(h.device->pops.size()) + " times for " +
               std::to_string(issued) + " reads of the program");
  r.detail = std::to_string(h.device->pops.size()) + " pops";
  take_errors(r, h);
  return r;
}

static Result test_slot_upset(int bits) {
  Result r;
  Harness h(options_for("basic"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  bring_up(r, h, MODE_ROLLBACK, 3000);
  r.expect(h.slots_attached(), "slot RAMs reachable");
  if (!h.slots_attached()) return r;
  h.run_until(30000, [&] { return h.commits.size() >= 2; });
  h.run(200);
  const CommitRecord c = h.commits.back();
  // word and bits of the committed slot drawn from the seed
  SeedDraw draw(args.seed, 24);
  const int word = int(draw.pick(7, 7 + STATE_WORDS - 1) % STATE_WORDS);
  const int low = int(draw.value(3, 0, 62));
  const int high = int(draw.value(23, uint64_t(low) + 1, 63));
  h.flip_slot_bit(c.slot, word, low);
  if (bits == 2) h.flip_slot_bit(c.slot, word, high);
  h.fault_window = true;
  h.plan_fault({h.cycle(), false, S_RETIRE});
  h.run(3000);
  if (bits == 1) {
    r.expect(!h.restore_cycles.empty(), "rollback restored the corrected slot");
    r.expect((h.read_reg(reg::CNT_CORRECTED) & 0xffff) >= 1, "corrected word counted");
    r.expect(!h.rst_req(), "no escalation");
  } else {
    r.expect(h.rst_req(), "uncorrectable committed slot escalates");
    uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
    r.expect(cause == 4, "FAULT_CAUSE is CAUSE_NO_SLOT, read " + std::to_string(cause));
  }
  take_errors(r, h);
  return r;
}

// HIGH-WATER CHECKPOINT
// The hook counts the main's accepted TCM stores in the lockstep modes, and base
// and mark follow them as the log keeps them: mark at the end of each snap_ack
// cycle, base moved to mark at each commit (L+8). t768 is the cycle in which the
// store that makes 768 live entries is accepted, so the trigger holds from its end.
// A rollback to the last commit leaves no live entry, so base follows the stores
// from the half resets on.
struct LogWatch {
  static constexpr uint64_t HIGH_WATER = 768, DEPTH = 1024;
  struct Checkpoint {
    uint64_t after = 0;    // commit before it, 0 for none since reset
    uint64_t reach = 0;    // t768, or the commit cycle when the live entries already reach 768
    uint64_t request = 0;  // snap_req rise
    uint64_t live = 0;     // live entries at the end of the cycle before it
    uint64_t ack = 0, ack_stores = 0, commit = 0;
    uint64_t software = 0;  // access phase of the CKPT_REQ write that started it
    uint64_t expected() const { return after ? std::max(reach + 2, after + 5) : reach + 2; }
  };
  std::vector<Checkpoint> started;  // every checkpoint that raised snap_req, committed or not
  Checkpoint open;
  uint64_t stores = 0, base = 0, mark = 0;
  uint64_t last_word = 0, commits = 0, last_commit = 0;
  bool request_before = false;   // snap_req in the cycle before
  bool rollback_armed = false;   // the next fall of main_rst_no is a rollback to the last commit
  bool main_live = false;
  uint64_t software_next = 0;    // access phase of a CKPT_REQ write, for the next snap_req
  std::vector<uint64_t> store_cycles;
  std::vector<TcmReq> store_reqs;
  uint64_t full_stalls = 0;      // stores presented and refused with 1,024 live entries
  uint64_t overflows = 0;        // stores accepted with 1,024 live entries

  void close(uint64_t cycle) {
    if (open.request) started.push_back(open);
    open = Checkpoint{};
    open.after = last_commit;
    if (stores - base >= HIGH_WATER) open.reach = cycle;
  }
  void clock(uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    if (rollback_armed && main_live && !out.main_rst_n) {
      rollback_armed = false;
      base = mark = stores;
      open.ack = 0;
      close(cycle);
    }
    main_live = out.main_rst_n;
    const bool snap_req = out.main_ctrl.snap_req;
    if (snap_req && !request_before && !open.request) {
      open.request = cycle;
      open.live = stores - base;
      open.software = software_next;
      software_next = 0;
    }
    request_before = snap_req;
    if (in.main_tcm.valid && in.main_tcm.write && !out.main_tcm.ready && stores - base >= DEPTH) full_stalls++;
    if (in.main_tcm.valid && in.main_tcm.write && out.main_tcm.ready && out.main_rst_n) {
      overflows += stores - base >= DEPTH;
      stores++;
      store_cycles.push_back(cycle);
      store_reqs.push_back(in.main_tcm);
      if (stores - base == HIGH_WATER && !open.reach) open.reach = cycle;
    }
    if (in.main_stat.snap_ack && snap_req) {
      open.ack = cycle;
      open.ack_stores = stores;
    }
    if (in.main_stat.ckpt_valid && in.main_stat.ckpt_last && out.main_ctrl.ckpt_ready) last_word = cycle;
    if (last_word && cycle == last_word + 8) {
      base = mark = open.ack_stores;
      commits++;
      last_commit = cycle;
      open.commit = cycle;
      close(cycle);
    }
  }
  const Checkpoint& last_committed() const {
    for (size_t k = started.size(); k-- > 0;)
      if (started[k].commit) return started[k];
    return open;
  }
  bool store_in(uint64_t cycle) const {
    return std::find(store_cycles.begin(), store_cycles.end(), cycle) != store_cycles.end();
  }
};

static Result test_high_water() {
  Result r;
  Harness h(options_for("fill"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  if (!r.expect(h.slots_attached(), "slot RAMs reachable")) return r;
  LogWatch log;
  h.cycle_hook = [&](uint64_t cycle, const BlockIn& in, const BlockOut& out) { log.clock(cycle, in, out); };
  // The timer is off, and the program makes no peripheral access, so the log is
  // the only trigger after the mode change.
  bring_up(r, h, MODE_ROLLBACK, 0);
  r.expect(wait_running(h), "main half runs");
  const uint64_t mode_commits = log.commits;
  r.expect(mode_commits >= 1, "the mode-change checkpoint committed");
  const size_t first = log.started.size();

  // Three high-water checkpoints, each closing with 768 or more live entries. h0.mark
  // counts the stores up to the end of the snap_ack cycle (Undo log, Slot layout), so
  // it moves from one committed slot to the next by the stores accepted between the
  // two snap_ack cycles.
  constexpr int ROUNDS = 3;
  for (int round = 1; round <= ROUNDS; round++) {
    const size_t slot_commits = h.commits.size();
    const uint64_t mark_before = log.mark;
    const std::string name = "high-water checkpoint " + num(uint64_t(round));
    if (!r.expect(h.run_until(20000, [&] { return log.commits >= mode_commits + uint64_t(round); }),
                  name + " not committed"))
      break;
    h.run(4);
    if (!r.expect(h.commits.size() > slot_commits && slot_commits >= 1, name + ": no committed slot header seen"))
      continue;
    const CommitRecord& before = h.commits[slot_commits - 1];
    const CommitRecord& high = h.commits.back();
    uint64_t h0_before = 0, h0_high = 0;
    r.expect(h.read_slot_word(before.slot, 96, h0_before) && h.read_slot_word(high.slot, 96, h0_high),
             name + ": slot headers readable");
    const uint64_t marks = ((h0_high >> 16) - (h0_before >> 16)) & 0xffff;
    const uint64_t expected = (log.mark - mark_before) & 0xffff;
    r.expect(marks == expected, name + ": h0.mark moved by " + num(marks) + " from the checkpoint before, " +
                                    num(expected) + " stores were accepted between their snap_ack cycles");
    r.expect(marks >= LogWatch::HIGH_WATER, name + " closed with " + num(marks) + " live entries");
  }
  const LogWatch::Checkpoint closed = log.last_committed();
  const uint64_t request = closed.request;
  // the remaining 256 entries absorb the stores until the commit (Undo log)
  r.expect(log.full_stalls == 0, num(log.full_stalls) + " stores refused by a full log before the commit");

  // A store in the tap at the snap_req rise: accepted in that cycle or up to two
  // before, so its append is still in flight. It is older than the snap_ack, so it
  // lies below mark and no rollback to this checkpoint undoes it.
  int64_t in_flight = -1;
  for (int64_t back = 0; back <= 2 && in_flight < 0; back++)
    if (log.store_in(request - uint64_t(back))) in_flight = back;
  r.expect(in_flight >= 0, "stimulus: no store in flight at the snap_req rise in " + num(request));
  TcmReq flight{};
  for (size_t i = 0; i < log.store_cycles.size(); i++)
    if (in_flight >= 0 && log.store_cycles[i] == request - uint64_t(in_flight)) flight = log.store_reqs[i];

  h.fault_window = true;
  log.rollback_armed = true;
  h.plan_fault({h.cycle(), false, S_RETIRE});
  size_t restores = h.restore_cycles.size();
  r.expect(h.run_until(3000, [&] { return h.restore_cycles.size() > restores; }), "rollback restored");
  if (in_flight >= 0 && h.restore_cycles.size() > restores) {
    uint64_t mask = 0;
    for (int b = 0; b < 8; b++)
      if ((flight.strb >> b) & 1) mask |= 0xffull << (8 * b);
    const uint64_t held = h.tcm.mem[flight.addr & 0x7fff];
    r.expect((held & mask) == (flight.wdata & mask),
             "the store accepted in snap_req-" + num(uint64_t(in_flight)) + " to doubleword " + hex(flight.addr) +
                 " was undone by the rollback (TCM " + hex(held) + ", stored " + hex(flight.wdata) + ")");
  }
  h.run(300);
  h.fault_window = false;
  h.run(2000);
  r.expect(!log.rollback_armed, "the main's half reset of the rollback not seen");

  // TRIGGER THROUGH A COMMIT
  // A software checkpoint ten cycles after a commit, whose stream waits 1,250 to 1,400
  // cycles before word 0 in both halves. Over 768 stores follow its snap_ack, so the
  // log trigger holds through its commit.
  const uint64_t stalls_before = log.full_stalls;
  const uint64_t commits_before = log.commits;
  r.expect(h.run_until(20000, [&] { return log.commits > commits_before; }), "no commit before the software request");
  h.run(10);
  const int stream_delay = 1250 + 50 * int(args.seed % 4);
  h.main->set_stream_delay(stream_delay);
  h.chk->set_stream_delay(stream_delay);
  log.software_next = h.cycle() + 1;
  h.write_reg(reg::CKPT_REQ, 1);
  r.expect(h.run_until(20000, [&] { return log.commits > commits_before + 1; }), "software checkpoint not committed");
  h.main->set_stream_delay(0);
  h.chk->set_stream_delay(0);
  r.expect(h.run_until(20000, [&] { return log.commits > commits_before + 2; }),
           "no checkpoint committed after the software one");
  h.run(20);
  h.cycle_hook = nullptr;
  std::printf("  %" PRIu64 " stores refused by a full log during the long stream\n", log.full_stalls - stalls_before);
  r.expect(log.overflows == 0, num(log.overflows) + " stores accepted with 1,024 live entries");

  // Every checkpoint after the mode change but the software one comes from the log.
  // Its snap_req rises in t768+2, or in C+5 when the trigger holds through the commit
  // C before it (Triggers).
  std::string cycles;
  size_t exact = 0, through_commit = 0, checked = 0;
  for (size_t k = first; k < log.started.size(); k++) {
    const LogWatch::Checkpoint& v = log.started[k];
    const std::string name = "checkpoint " + num(uint64_t(k - first + 1));
    if (v.software) {
      std::printf("  %s: software, snap_req rose in %" PRIu64 " after the CKPT_REQ access phase in %" PRIu64 "\n",
                  name.c_str(), v.request, v.software);
      continue;
    }
    const bool at_commit = v.after && v.reach == v.after;
    through_commit += at_commit;
    checked++;
    const std::string rule = !at_commit && v.expected() == v.reach + 2 ? "t768+2" : "C+5";
    const std::string seen = name + ": snap_req rose in " + num(v.request) + " with " + num(v.live) +
                             " live entries, 768th live store accepted in " + num(v.reach) + ", last commit in " +
                             num(v.after) + ", expected " + rule + " = " + num(v.expected());
    std::printf("  %s%s\n", seen.c_str(), v.commit ? "" : " (not committed)");
    if (!r.expect(v.reach != 0, name + ": snap_req rose in " + num(v.request) + " with " + num(v.live) +
                                    " live entries, before the 768th"))
      continue;
    exact += r.expect(v.request == v.expected(), seen);
    cycles += (cycles.empty() ? "" : ", ") + rule;
  }
  r.expect(log.started.size() >= first + ROUNDS + 2, "only " + num(log.started.size() - first) + " checkpoints");
  r.expect(through_commit > 0, "stimulus: no log trigger held through a commit");
  r.detail = num(exact) + " of " + num(checked) + " snap_req exact (" + cycles +
             "), store in flight from snap_req-" + num(uint64_t(in_flight < 0 ? 0 : in_flight));
  take_errors(r, h);
  return r;
}

// SOFTWARE TRIGGER CYCLE
// A CKPT_REQ write with its access phase in P, long after the last commit and with
// the timer off, takes effect at the end of P. Its trigger arrives in P+1 and is
// remembered first, so it starts a checkpoint in P+2 and snap_req rises in P+3
// (Triggers).
static Result test_ckpt_req_cycle() {
  Result r;
  Harness h(options_for("idle"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  uint64_t rise = 0;
  bool before = false;
  h.cycle_hook = [&](uint64_t cycle, const BlockIn&, const BlockOut& out) {
    if (out.main_ctrl.snap_req && !before && !rise) rise = cycle;
    before = out.main_ctrl.snap_req;
  };
  std::map<int64_t, int> delays;
  int exact = 0, rounds = 0;
  for (Mode mode : {MODE_ROLLBACK, MODE_FAIL_SILENT}) {
    const std::string label = mode == MODE_ROLLBACK ? "rollback" : "fail-silent";
    bring_up(r, h, mode, 0);
    r.expect(wait_running(h), label + ": main half runs");
    h.run(1000);
    for (int round = 0; round < 4; round++) {
      const std::string name = label + ", request " + num(uint64_t(round + 1));
      const size_t commits = h.commits.size();
      h.run(100 + 37 * ((args.seed + uint64_t(round)) % 5));
      rise = 0;
      const uint64_t access = h.cycle() + 1;
      h.write_reg(reg::CKPT_REQ, FLM_CKPT_REQ_SW);
      if (!r.expect(h.run_until(5000, [&] { return h.commits.size() > commits; }), name + ": not committed")) break;
      rounds++;
      delays[int64_t(rise) - int64_t(access)]++;
      exact += r.expect(rise == access + 3, name + ": snap_req rose in " + num(rise) + " (P+" +
                                                std::to_string(int64_t(rise) - int64_t(access)) +
                                                ") after the access phase P in " + num(access) + ", expected P+3");
    }
  }
  h.cycle_hook = nullptr;
  std::string spread;
  for (const auto& [delay, count] : delays)
    spread += (spread.empty() ? "" : ", ") + num(uint64_t(count)) + " at P+" + std::to_string(delay);
  r.detail = num(uint64_t(exact)) + " of " + num(uint64_t(rounds)) + " at P+3 (" + spread + ")";
  take_errors(r, h);
  return r;
}

static Result test_can_after_entry() {
  Result r;
  Harness h(options_for("basic", "can_entry.vcd"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  bring_up(r, h, MODE_SPLIT);
  r.expect(h.set_mode(MODE_ROLLBACK), "lockstep with rollback entered");
  // a flipped main TX bit in the first frame after the entry is gated and flagged
  SeedDraw draw(args.seed, 14);
  const int ch = int(draw.value(2, 0, CAN_CHANNELS - 1));
  CanFrame frame{0x155, {0x12, 0x34}};
  frame.id = uint32_t(draw.value(frame.id, 0, MAX_BASE_ID));
  frame.data = draw.bytes(draw.value(2, 1, 8), frame.data);
  const uint64_t flip_bit = draw.pick(1, 12);
  for (int n = 0; n < 2; n++) {
    h.main_can[ch].queue(frame, h.cycle());
    h.chk_can[ch].queue(frame, h.cycle() + STAGGER);
  }
  if (flip_bit > 1) {
    h.run_until(40 * 80, [&] { return h.main_can[ch].sending(); });
    h.run(flip_bit * 80 - 2);
  }
  h.main_can[ch].flip_next_bit();
  h.fault_window = true;
  h.run(400 * 80);
  h.close_vcd();
  r.expect(!h.flag_starts[ch].empty(), "error flag after the disagreement");
  r.expect(h.txd_violations == 0, "no disagreeing bit on TXD");
  r.expect(h.can_node[ch].received.size() >= 1, "frame sent clean after the re-arm");
  r.detail = "channel " + std::to_string(ch) + ", main bit " + std::to_string(flip_bit) + " flipped";
  take_errors(r, h);
  return r;
}

// (g) RESET IN MID-TRAFFIC
static Result test_reset_traffic() {
  Result r;
  Harness h(options_for("basic"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  h.check_reset_values = true;
  // No fault is planned, so err_o must stay 0 in every cycle, in reset and out of it
  // (Error pin, Reset of the block), and rst_req_o with it.
  uint64_t err_high = 0, first_err_high = 0, req_high = 0;
  h.cycle_hook = [&](uint64_t cycle, const BlockIn&, const BlockOut& out) {
    if (out.err && !err_high++) first_err_high = cycle;
    req_high += out.rst_req;
  };
  for (int round = 0; round < 3; round++) {
    reset_block(h, 4 + round);
    h.restart_program();
    bool err = false;
    uint32_t id = h.read_reg(reg::ID, &err);
    r.expect(id == reg::ID_VALUE && !err, "ID read in the first cycle after reset " + std::to_string(round));
    r.expect((h.read_reg(reg::MODE) & 3) == MODE_FAIL_SILENT, "fail-silent after reset");
    h.mode = MODE_FAIL_SILENT;
    h.configure_windows();
    h.write_reg(reg::CKPT_TIMER, 900);
    if (round == 1) h.set_mode(MODE_ROLLBACK);
    wait_running(h);
    h.run_until(20000, [&] { return h.device->outputs().aw_ready && h.main->outputs().axi.aw_valid; });
    h.run(1 + round);
  }
  h.cycle_hook = nullptr;
  r.expect(h.err_edges.empty(), num(h.err_edges.size()) + " err_o edges, the first in " +
                                    num(h.err_edges.empty() ? 0 : h.err_edges.front()) + ", none expected");
  r.expect(err_high == 0, "err_o at 1 in " + num(err_high) + " cycles, the first " + num(first_err_high));
  r.expect(req_high == 0 && !h.rst_req(), "rst_req_o at 1 in " + num(req_high) + " cycles");
  take_errors(r, h);
  return r;
}

// INTERRUPTS ACROSS A ROLLBACK
// irq_i changes every few cycles with line 0 always set, so every masked cycle
// shows. A rollback that restores a checkpoint from before a side-effecting
// read's answer masks main_irq_o from S+1 until the main has taken the
// re-executed read's answer from the record.
static Result test_irq_rollback() {
  Result r;
  HarnessOptions o = options_for("basic");
  o.axi_max_delay = 60;
  Harness h(o);
  if (!r.expect(h.ok(), h.load_error())) return r;
  h.irq_toggle = true;
  bring_up(r, h, MODE_ROLLBACK);
  r.expect(wait_running(h), "main half runs");
  r.expect(h.irq_masked_cycles.empty(), "main_irq_o not masked before any rollback");
  int pending_rounds = 0;
  for (int round = 0; round < 3; round++) {
    // round 0 faults while the device holds the read, the others after its answer
    size_t pops = h.device->pops.size(), answers = h.fifo_answer_cycles.size();
    if (round == 0) h.run_until(40000, [&] { return h.device->pops.size() > pops; });
    else h.run_until(40000, [&] { return h.fifo_answer_cycles.size() > answers; });
    h.run(round == 2 ? 3 : 0);
    size_t read_index = h.model->fifo_read_index(h.device->pops.size() - 1);
    size_t masked_before = h.irq_masked_cycles.size();
    h.fault_window = true;
    h.plan_fault({h.cycle(), false, S_RETIRE});
    size_t restores = h.restore_cycles.size();
    h.run_until(5000, [&] { return h.restore_cycles.size() > restores; });
    std::string name = "round " + std::to_string(round);
    if (h.restore_cycles.size() <= restores || h.faults.size() != size_t(round + 1)) {
      r.expect(false, name + ": no rollback");
      break;
    }
    uint64_t d = h.faults.back().diverge_cycle;
    size_t restored = h.commits.empty() ? 0 : h.commits.back().index;
    bool pending = restored <= read_index;
    pending_rounds += pending;
    size_t answers_before = h.fifo_answer_cycles.size();
    uint64_t pops_at_restore = h.device->pops.size();
    h.run_until(20000, [&] { return h.fifo_answer_cycles.size() > answers_before || !pending; });
    h.fault_window = false;
    h.run(pending ? 50 : 500);
    r.expect(h.device->pops.size() == pops_at_restore || !pending,
             name + ": the re-executed side-effecting read reached the device");
    std::vector<uint64_t> masked(h.irq_masked_cycles.begin() + masked_before, h.irq_masked_cycles.end());
    if (!pending) {
      r.expect(masked.empty(), name + ": main_irq_o masked " + std::to_string(masked.size()) +
                                   " cycles after a rollback with no pending read record");
      continue;
    }
    if (h.fifo_answer_cycles.size() <= answers_before) {
      r.expect(false, name + ": the re-executed side-effecting read was never answered");
      continue;
    }
    uint64_t answer = h.fifo_answer_cycles[answers_before];
    bool contiguous = !masked.empty();
    for (size_t i = 1; i < masked.size(); i++) contiguous &= masked[i] == masked[i - 1] + 1;
    uint64_t first = masked.empty() ? 0 : masked.front(), last = masked.empty() ? 0 : masked.back();
    std::printf("  %s: D=%" PRIu64 " masked %" PRIu64 "..%" PRIu64 ", answer taken in %" PRIu64 "\n",
                name.c_str(), d, first, last, answer);
    r.expect(contiguous && first == d + PIN_LATENCY,
             name + ": main_irq_o mask starts at D+" + std::to_string(int64_t(first - d)) + " (expected D+3, S+1)");
    r.expect(last >= answer && last <= answer + 1,
             name + ": mask ends " + std::to_string(int64_t(last - answer)) +
                 " cycles after the answer was taken (expected 0 or 1)");
  }
  r.expect(pending_rounds >= 1, "no round restored a checkpoint with a pending read record");
  r.detail = std::to_string(pending_rounds) + " rollbacks with a pending record, " +
             std::to_string(h.device->pops.size()) + " pops";
  take_errors(r, h);
  return r;
}

// CAN REGISTER WINDOW
static Result test_can_window() {
  Result r;
  Harness h(options_for("canwin"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  const uint32_t window = 0x5000;
  std::vector<DeviceWrite> expected;
  std::vector<size_t> expected_index;
  for (size_t i = 0; i < h.main_log.insns.size(); i++) {
    const Insn& insn = h.main_log.insns[i];
    if (!insn.store || (insn.addr >> 16) != window) continue;
    expected.push_back({insn.addr & 0xfff, lane_data(insn.addr, insn.store_value), lane_strb(insn.addr, insn.size)});
    expected_index.push_back(i);
  }
  reset_block(h);
  h.configure_windows();
  h.open_can_window(window);
  r.expect(h.set_mode(MODE_ROLLBACK), "rollback mode entered");
  r.expect(wait_running(h), "main half runs");
  h.run(8000);
  // one rollback in the middle drops the writes of the open interval
  h.fault_window = true;
  h.plan_fault({h.cycle(), false, S_RETIRE});
  size_t restores = h.restore_cycles.size();
  r.expect(h.run_until(5000, [&] { return h.restore_cycles.size() > restores; }), "rollback restored");
  h.run(300);
  h.fault_window = false;
  h.run(8000);
  h.write_reg(reg::CKPT_REQ, 1);
  h.run(1500);

  // every window write committed at least 200 cycles ago has reached main_can_reg_o once, in order
  size_t committed = 0;
  for (const CommitRecord& c : h.commits)
    if (c.cycle + 200 <= h.cycle()) committed = c.index;
  size_t due = 0;
  while (due < expected_index.size() && expected_index[due] < committed) due++;
  r.expect(h.can_reg_writes.size() >= due && h.can_reg_writes.size() <= expected.size(),
           "main_can_reg_o carried " + std::to_string(h.can_reg_writes.size()) + " writes, " +
               std::to_string(due) + " were committed");
  for (size_t i = 0; i < h.can_reg_writes.size() && i < expected.size(); i++) {
    const DeviceWrite& a = h.can_reg_writes[i];
    const DeviceWrite& b = expected[i];
    uint64_t mask = 0;
    for (int k = 0; k < 8; k++)
      if ((b.strb >> k) & 1) mask |= 0xffull << (8 * k);
    if (a.addr != b.addr || a.strb != b.strb || (a.data & mask) != (b.data & mask)) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "CAN register write %zu is %03" PRIx64 "/%02" PRIx64 "/%016" PRIx64 ", expected %03" PRIx64
                    "/%02" PRIx64 "/%016" PRIx64 " (duplicate, reordered or dropped)",
                    i, a.addr, a.strb, a.data, b.addr, b.strb, b.data & mask);
      r.expect(false, text);
      break;
    }
  }
  r.expect(h.can_reg_reads > 0, "window reads reached main_can_reg_o");
  r.expect(h.chk_can_reg_accesses == h.can_reg_writes.size() + h.can_reg_reads,
           "checker copies got " + std::to_string(h.chk_can_reg_accesses) + " accesses, the main copies " +
               std::to_string(h.can_reg_writes.size() + h.can_reg_reads));
  r.expect(h.chk_can_regs == h.can_regs, "checker copy registers equal the main copy registers");
  r.expect(h.commits.size() > 10, "window reads after writes force checkpoints");
  r.detail = std::to_string(h.can_reg_writes.size()) + " register writes, " + std::to_string(h.can_reg_reads) +
             " reads, " + std::to_string(h.commits.size()) + " commits";
  take_errors(r, h);
  return r;
}

// AR HELD BY THE BUS ACROSS A ROLLBACK START
static Result test_ar_held_rollback() {
  Result r;
  Harness h(options_for("basic"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  bring_up(r, h, MODE_ROLLBACK);
  r.expect(wait_running(h), "main half runs");
  h.run(SeedDraw(args.seed, 22).pick(1500, 6000));
  h.device->hold_ar = true;
  bool presented = h.run_until(20000, [&] { return h.pins().axi.ar_valid && !in_fifo(h.pins().axi.ar.addr); });
  r.expect(presented, "an ordinary read presented on axi_req_o");
  if (!presented) {
    take_errors(r, h);
    return r;
  }
  uint64_t addr = h.pins().axi.ar.addr;
  size_t reads = h.device->reads.size();
  h.fault_window = true;
  h.plan_fault({h.cycle(), false, S_RETIRE});
  h.run_until(200, [&] { return !h.faults.empty() && h.faults[0].diverge_cycle; });
  uint64_t start = h.faults.empty() ? 0 : h.faults[0].diverge_cycle + 2;
  // the AR stays presented through the start and the half resets
  bool held = true;
  h.run_until(start + 40 - std::min(h.cycle(), start + 40), [&] {
    held &= h.pins().axi.ar_valid && h.pins().axi.ar.addr == addr;
    return false;
  });
  r.expect(held, "AR stays presented with stable fields across the rollback start");
  r.expect(h.main_rst_rise > start, "half resets asserted and released while the AR is held");
  h.device->hold_ar = false;
  h.run_until(200, [&] { return h.device->reads.size() > reads; });
  r.expect(h.device->reads.size() == reads + 1 && h.device->reads[reads] == addr,
           "the held AR is accepted by the bus exactly once");
  size_t restores = h.restore_cycles.size();
  r.expect(h.run_until(5000, [&] { return h.restore_cycles.size() > restores && !h.main_restart_cycles.empty() &&
                                          h.main_restart_cycles.back() > start; }),
           "rollback released");
  h.fault_window = false;
  // no response reaches the main without a read of its own after the release
  uint64_t ar0 = h.main_ar_count, r0 = h.main_r_count;
  bool extra = false;
  for (int i = 0; i < 3000; i++) {
    h.step();
    extra |= h.main_r_count - r0 > h.main_ar_count - ar0;
  }
  r.expect(!extra, "a response of the rolled-back read reached the main");
  r.expect(!h.rst_req(), "no escalation");
  take_errors(r, h);
  return r;
}

// PERMANENT FAULT: A STUCK CHECKER OUTPUT BIT
// Bit 0 of the checker's retire data is stuck at 0, so every retire of an odd
// value mismatches. Each rollback restores the same checkpoint, and the fault
// after the third release escalates.
static Result test_rb_repeat() {
  Result r;
  Harness h(options_for("basic"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  bring_up(r, h, MODE_ROLLBACK);
  r.expect(wait_running(h), "main half runs");
  h.run(SeedDraw(args.seed, 23).pick(2000, 5000));
  uint32_t limit = h.read_reg(reg::RB_LIMIT) & 0xff;
  h.write_reg(reg::IRQ_STATUS, 0xffffffffu);
  size_t commits = h.commits.size(), restores = h.restore_cycles.size();
  h.fault_window = true;
  h.stuck_retire_bit = 0;
  h.run_until(40000, [&] { return h.rst_req(); });
  h.stuck_retire_bit = -1;
  h.run(20);
  r.expect(h.rst_req(), "permanent fault ends in a reset request");
  // A checkpoint may still commit after the bit sticks and before its first divergence.
  uint64_t first_divergence = h.stuck_changes.empty() ? 0 : h.stuck_changes.front();
  size_t later_commits = 0;
  for (size_t i = commits; i < h.commits.size(); i++) later_commits += h.commits[i].cycle > first_divergence;
  r.expect(first_divergence && later_commits == 0, "no commit between the rollbacks (stimulus)");
  size_t done = h.restore_cycles.size() - restores;
  r.expect(done == limit, std::to_string(done) + " rollbacks completed before the escalation, RB_LIMIT is " +
                              std::to_string(limit));
  uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
  r.expect(cause == 8, "FAULT_CAUSE is CAUSE_RB_REPEAT, read " + std::to_string(cause));
  uint32_t count = h.read_reg(reg::CNT_ROLLBACK) & 0xffff;
  r.expect(count == limit + 1, "CNT_ROLLBACK " + std::to_string(count) + ", expected " + std::to_string(limit + 1));
  // D of the last fault is the first stuck retire after the last release
  uint64_t release = h.main_restart_cycles.empty() ? 0 : h.main_restart_cycles.back();
  uint64_t d = 0;
  for (uint64_t c : h.stuck_changes)
    if (c > release) {
      d = c;
      break;
    }
  bool recoverable_edge = false, fatal_edge = false;
  for (uint64_t e : h.err_edges) {
    recoverable_edge |= e == d + 3;
    fatal_edge |= e == d + 4;
  }
  r.expect(d && recoverable_edge && fatal_edge, "err_o edges at D+3 and D+4 of the escalating fault");
  r.expect(h.rst_req_rise == d + 4, "rst_req_o rose at D+" + std::to_string(int64_t(h.rst_req_rise - d)) +
                                        " (expected D+4)");
  r.detail = std::to_string(done) + " rollbacks then CAUSE " + std::to_string(cause);
  take_errors(r, h);
  return r;
}

// SPLIT-TO-LOCKSTEP ENTRY WITH A BUS STUCK DOMINANT
// drawn false keeps the stimulus of seed 1 with the bus delays of the seed
static Result test_entry_timeout(bool drawn) {
  Result r;
  Harness h(options_for("basic"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  SeedDraw draw(drawn ? args.seed : 1, 21);
  const uint32_t timeout = uint32_t(draw.value(4000, 2000, 8000));
  const int stuck = int(draw.value(1, 0, CAN_CHANNELS - 1));
  reset_block(h);
  h.configure_windows();
  h.write_reg(reg::ENTRY_TIMEOUT, timeout);
  r.expect(h.set_mode(MODE_SPLIT), "split mode entered");
  h.bus_stuck[stuck] = true;
  h.run(200);
  size_t commits = h.commits.size();
  h.write_reg(reg::MODE, MODE_ROLLBACK);
  h.run_until(5000, [&] { return h.commits.size() > commits; });
  r.expect(h.commits.size() > commits, "main-only mode checkpoint committed");
  uint64_t commit = h.commits.empty() ? 0 : h.commits.back().cycle;
  uint32_t main_ctl_seen = 0, chk_ctl_seen = 0;
  auto watch_ctl = [&] {
    main_ctl_seen |= h.pins().main_can_ctl.restart | h.pins().main_can_ctl.reset;
    chk_ctl_seen |= h.pins().chk_can_ctl.restart | h.pins().chk_can_ctl.reset;
  };
  h.run_until(timeout + 2000, [&] {
    watch_ctl();
    return h.main_in_reset();
  });
  uint64_t entry = h.cycle();
  r.expect(h.main_in_reset(), "half resets asserted for the entry");
  int64_t wait = int64_t(entry - commit);
  std::printf("  entry %" PRId64 " cycles after the commit, ENTRY_TIMEOUT %u\n", wait, timeout);
  // the commit is seen here one cycle after header word 1 is written
  r.expect(wait >= int64_t(timeout) - 2 && wait <= int64_t(timeout) + 64,
           "entry " + std::to_string(wait) + " cycles after the commit (ENTRY_TIMEOUT " + std::to_string(timeout) + ")");
  h.mode = MODE_ROLLBACK;
  h.run_until(3000, [&] {
    watch_ctl();
    return !h.main_in_reset() && !h.pins().main_ctrl.halt;
  });
  r.expect(main_ctl_seen == 0xf && chk_ctl_seen == 0xf,
           "both copies of every channel restarted at the entry (main " + std::to_string(main_ctl_seen) +
               ", checker " + std::to_string(chk_ctl_seen) + ")");
  h.run(20);
  r.expect((h.read_reg(reg::MODE) & 0x13) == MODE_ROLLBACK, "lockstep with rollback in effect");
  uint32_t status = h.read_reg(reg::STATUS);
  uint32_t armed = (status >> 12) & 0xf;
  r.expect(armed == (0xfu & ~(1u << stuck)),
           "Armed channels " + std::to_string(armed) + ", expected all but channel " + std::to_string(stuck));
  r.expect((h.read_reg(reg::IRQ_STATUS) >> 8) & 1, "IRQ_MODE_DONE raised");
  bool recessive = true;
  h.run_until(2000, [&] {
    recessive &= ((h.pins().can_txd >> stuck) & 1) == 1;
    return false;
  });
  r.expect(recessive, "the Held channel keeps TXD recessive");
  // The bus comes free and the channel re-arms after 11 recessive bits. Its copies
  // were restarted at the entry, so no restart pulse comes now.
  h.bus_stuck[stuck] = false;
  uint64_t free_cycle = h.cycle();
  uint32_t main_late = 0, chk_late = 0;
  h.run_until(11 * 80 + 400, [&] {
    main_late |= h.pins().main_can_ctl.restart | h.pins().main_can_ctl.reset;
    chk_late |= h.pins().chk_can_ctl.restart | h.pins().chk_can_ctl.reset;
    return false;
  });
  std::printf("  bus free at %" PRIu64 "\n", free_cycle);
  r.expect(main_late == 0 && chk_late == 0, "no copy restarted at bus idle (main " + std::to_string(main_late) +
                                                ", checker " + std::to_string(chk_late) + ")");
  armed = (h.read_reg(reg::STATUS) >> 12) & 0xf;
  r.expect(armed == 0xf, "every channel Armed after bus idle, read " + std::to_string(armed));
  r.expect(h.err_edges.empty(), "no error from the entry");
  take_errors(r, h);
  return r;
}

// UNCORRECTABLE LOG ENTRY DURING REPLAY
// Two bits of every log word are flipped just before the mismatch, so the
// first replayed entry older than the flips is uncorrectable.
static Result test_log_ue() {
  Result r;
  Harness h(options_for("fill"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  RamView log;
  bool attached = attach_log_ram(log);
  r.expect(attached, "log RAM u_log.u_ram.mem reachable");
  if (!attached) return r;
  bring_up(r, h, MODE_ROLLBACK);
  r.expect(wait_running(h), "main half runs");
  SeedDraw draw(args.seed, 16);
  h.run(draw.pick(400, 2400));
  h.write_reg(reg::IRQ_STATUS, 0xffffffffu);
  for (int i = 0; i < 1024; i++) {
    log.flip(i, 5);
    log.flip(i, 40);
  }
  h.fault_window = true;
  h.plan_fault({h.cycle(), false, draw.choose(std::vector<Slice>{S_RETIRE, S_READY, S_TCM})});
  h.run(2500);
  r.expect(!h.faults.empty(), "mismatch injected");
  uint64_t d = h.faults.empty() ? 0 : h.faults[0].diverge_cycle;
  r.expect(h.rst_req(), "uncorrectable entry is fatal");
  uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
  r.expect(cause == 3, "FAULT_CAUSE is CAUSE_LOG_UE, read " + std::to_string(cause));
  bool released = false;
  for (uint64_t c : h.main_restart_cycles) released |= c > d;
  r.expect(!released, "main never released after the fatal fault");
  bool recoverable_edge = false;
  for (uint64_t e : h.err_edges) recoverable_edge |= e == d + 3;
  r.expect(recoverable_edge, "recoverable edge at D+3");
  uint32_t irq = h.read_reg(reg::IRQ_STATUS);
  r.expect((irq & 3) == 3, "IRQ_RECOVERABLE and IRQ_FATAL set");
  // fatal pattern at the end: an edge every 2 cycles
  size_t n = h.err_edges.size();
  r.expect(n >= 3 && h.err_edges[n - 1] - h.err_edges[n - 2] == 2 && h.err_edges[n - 2] - h.err_edges[n - 3] == 2,
           "fatal pattern on err_o");
  r.detail = "rst_req at D+" + std::to_string(int64_t(h.rst_req_rise - d));
  take_errors(r, h);
  return r;
}

// EACH RESET ALONE IN MID-TRAFFIC
// rst_ni alone, then the half resets of a rollback alone, each with a CAN frame
// on the bus and an access in the first cycle after the reset ends.
static Result test_reset_each() {
  Result r;
  Harness h(options_for("basic", "reset_each.vcd"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  bring_up(r, h, MODE_FAIL_SILENT);
  r.expect(wait_running(h), "main half runs");
  h.run_until(20000, [&] { return h.pins().axi.aw_valid; });

  // rst_ni alone, with a write on the bus
  h.check_reset_values = true;
  h.set_reset(true);
  h.run(3);
  h.set_reset(false);
  h.restart_program();
  bool err = false;
  uint32_t id = h.read_reg(reg::ID, &err);
  r.expect(id == reg::ID_VALUE && !err, "ID read in the first cycle after rst_ni");
  // the first TCM request and the first write after each start are accepted at once
  auto check_first = [&](size_t from, const std::string& when) {
    int seen = 0;
    for (size_t i = from; i < h.first_requests.size(); i++) {
      const Harness::FirstRequest& q = h.first_requests[i];
      std::printf("  first request (%c) after %s in cycle %" PRIu64 ", accepted at once %d\n", q.kind, when.c_str(),
                  q.cycle, q.accepted);
      if (q.kind == 'r') continue;
      seen++;
      r.expect(q.accepted, std::string("first request (") + q.kind + ") after " + when + " not accepted at once");
    }
    r.expect(seen == 2, "a TCM request and a write seen after " + when);
  };
  size_t first = h.first_requests.size();
  h.run(1500);
  check_first(first, "rst_ni");
  h.check_reset_values = false;

  // the half resets of a rollback alone, with a frame on channel 0
  h.configure_windows();
  r.expect(h.set_mode(MODE_ROLLBACK), "rollback mode entered");
  r.expect(wait_running(h), "main half runs");
  CanFrame frame{0x321, {0x11, 0x22, 0x33, 0x44, 0x55, 0x66}};
  h.main_can[0].queue(frame, h.cycle() + 50);
  h.chk_can[0].queue(frame, h.cycle() + 50 + STAGGER);
  h.run_until(2000, [&] { return h.main_can[0].sending(); });
  h.run(10 * 80);
  h.fault_window = true;
  h.plan_fault({h.cycle(), false, S_RETIRE});
  h.run_until(200, [&] { return h.main_in_reset(); });
  r.expect(h.main_in_reset(), "half resets asserted");
  uint32_t status = h.read_reg(reg::STATUS);
  r.expect((status >> 2) & 1, "APB works during the half resets, STATUS shows the rollback");
  h.run_until(3000, [&] { return !h.main_in_reset(); });
  status = h.read_reg(reg::STATUS, &err);
  r.expect(!err && ((status >> 3) & 1) == 0, "STATUS read in the first cycle after main_rst_no rises");
  first = h.first_requests.size();
  h.run_until(3000, [&] { return !h.pins().main_ctrl.halt; });
  h.run(1500);
  check_first(first, "the rollback release");
  h.fault_window = false;
  h.run(150 * 80);
  h.close_vcd();
  r.expect(h.can_node[0].received.size() == 1, "the frame on the bus finished undisturbed by the rollback");
  r.expect(h.txd_violations == 0, "no disagreeing bit on TXD");
  SigrokResult decoded = sigrok_pieces(args.out + "/reset_each.vcd", 0, 80);
  r.expect(decoded.ran && decoded.clean == 1, "sigrok read " + std::to_string(decoded.clean) + " clean frames");
  r.expect(!h.rst_req(), "no escalation");
  take_errors(r, h);
  return r;
}

// SIDE-EFFECTING READ AFTER HELD WRITES
// Every side-effecting read presented on axi_req_o must come after the bus B
// responses of all writes that the program issued before it.
static void check_se_order(Result& r, Harness& h) {
  size_t rank = 0;
  int reported = 0;
  for (const Harness::BusRead& read : h.bus_reads) {
    if (!in_fifo(read.addr)) continue;
    size_t index = h.model->fifo_read_index(rank);
    size_t due = h.model->writes_before(index).size();
    if (read.b_before < due && reported++ < 3)
      r.expect(false, "side-effecting read " + std::to_string(rank) + " presented on axi_req_o in cycle " +
                          std::to_string(read.cycle) + " after " + std::to_string(read.b_before) +
                          " B responses, the program issued " + std::to_string(due) + " writes before it");
    rank++;
  }
  size_t pops = h.device->pops.size();
  r.expect(rank == pops || rank == pops + 1,
           std::to_string(rank) + " side-effecting reads presented on axi_req_o, the device answered " +
               std::to_string(pops));
}

// Runs until the main is not in a side-effecting read, then compares the
// device's pops with the reads the program has reached.
static void check_pops(Result& r, Harness& h, const std::string& when) {
  h.run_until(20000, [&] {
    const Insn& insn = h.main_log.insns[std::min(h.main->index(), h.main_log.insns.size() - 1)];
    return !(insn.load && in_fifo(insn.addr));
  });
  size_t reached = h.model->fifo_reads_before(h.main_max_index);
  r.expect(h.device->pops.size() == reached, when + ": the device answered " + std::to_string(h.device->pops.size()) +
                                                 " side-effecting reads, the program reached " +
                                                 std::to_string(reached));
}

static Result test_se_read_after_writes(bool rollback) {
  Result r;
  HarnessOptions o = options_for("sewrites");
  o.axi_max_delay = 60;
  Harness h(o);
  if (!r.expect(h.ok(), h.load_error())) return r;
  if (rollback) h.device->set_read_latency(50, 200);
  bring_up(r, h, MODE_ROLLBACK);
  r.expect(wait_running(h), "main half runs");
  h.run(2000);

  // A mismatch while the read is held before its checkpoint, held after the
  // commit with the released writes still waiting for B, and outstanding.
  const char* const round_names[3] = {"held before the commit", "held with released writes in flight",
                                      "outstanding on the bus"};
  for (int round = 0; rollback && round < 3; round++) {
    std::string name = round_names[round];
    size_t pops = h.device->pops.size();
    auto presenting = [&] {
      const AxiReq& m = h.main->outputs().axi;
      return m.ar_valid && in_fifo(m.ar.addr);
    };
    bool reached = false;
    if (round == 0) {
      // the first cycle of a new presentation
      bool before = presenting();
      reached = h.run_until(40000, [&] {
        bool now = presenting();
        bool fresh = now && !before;
        before = now;
        return fresh;
      });
    } else if (round == 1) {
      reached = h.run_until(40000, [&] {
        size_t due = h.model->writes_before(h.main->index()).size();
        return presenting() && due >= 2 && h.device->writes.size() >= due && h.bus_b_cycles.size() < due;
      });
    } else {
      reached = h.run_until(40000, [&] {
        const Insn& insn = h.main_log.insns[h.main->index()];
        return h.device->pops.size() > pops && h.main->reads_outstanding() > 0 && in_fifo(insn.addr);
      });
    }
    r.expect(reached, name + ": stimulus not reached");
    if (!reached) break;
    size_t read_index = h.main->index();
    uint32_t rollbacks = h.read_reg(reg::CNT_ROLLBACK) & 0xffff;
    size_t edges = h.err_edges.size();
    h.plan_fault({h.cycle(), false, S_RETIRE});
    size_t restores = h.restore_cycles.size();
    bool restored = h.run_until(5000, [&] { return h.restore_cycles.size() > restores; });
    r.expect(restored, name + ": no restore after the mismatch");
    if (!restored || h.faults.empty()) break;
    uint64_t d = h.faults.back().diverge_cycle;
    r.expect(h.err_edges.size() > edges && h.err_edges[edges] == d + PIN_LATENCY,
             name + ": error pin edge at D+3");
    r.expect((h.read_reg(reg::CNT_ROLLBACK) & 0xffff) == rollbacks + 1, name + ": CNT_ROLLBACK counts the rollback");
    // Before its commit the read's checkpoint is abandoned, so the two writes
    // are dropped. Afterwards that checkpoint, taken just before the read, is
    // the one restored.
    size_t restored_index = h.commits.empty() ? 0 : h.commits.back().index;
    std::printf("  %s: D=%" PRIu64 ", read at index %zu, restored index %zu\n", name.c_str(), d, read_index,
                restored_index);
    if (round == 0)
      r.expect(restored_index + 2 <= read_index, name + ": restored a checkpoint after the two writes");
    else
      r.expect(restored_index == read_index, name + ": restored index " + std::to_string(restored_index) +
                                                 ", expected the read's " + std::to_string(read_index));
    h.run(3000);
    check_pops(r, h, name);
  }

  h.run(rollback ? 3000 : 20000);
  check_pops(r, h, "end of run");
  h.write_reg(reg::CKPT_REQ, 1);
  h.run(2000);
  check_se_order(r, h);
  r.expect(h.slots_attached() && h.commits.size() >= 10, std::to_string(h.commits.size()) + " commits seen");
  size_t committed = 0;
  for (const CommitRecord& c : h.commits)
    if (c.cycle + 500 <= h.cycle()) committed = c.index;
  size_t due = h.model->writes_before(committed).size();
  r.expect(h.device->writes.size() >= due, "device saw " + std::to_string(h.device->writes.size()) +
                                               " writes, committed intervals hold " + std::to_string(due));
  std::string order = h.model->check_device_writes(h.device->writes, h.commits.empty() ? 0 : h.commits.back().index,
                                                   true);
  r.expect(order.empty(), order);
  r.expect(!h.rst_req(), "no escalation");
  r.detail = std::to_string(h.device->pops.size()) + " side-effecting reads, " +
             std::to_string(h.device->writes.size()) + " writes, " + std::to_string(h.restore_cycles.size()) +
             " rollbacks";
  take_errors(r, h);
  return r;
}

// SPLIT MODE WITH TWO PROGRAMS, THEN LOCKSTEP ENTRY WITH A FRAME ON THE BUS
static Result test_split_programs_to_lockstep() {
  Result r;
  HarnessOptions o = options_for("basic", "split_programs.vcd");
  o.chk_log = args.progs + "/splitchk.log";
  o.chk_image = args.progs + "/splitchk.bin";
  Harness h(o);
  if (!r.expect(h.ok(), h.load_error())) return r;
  int busy_cycles = 0;
  auto chk_ports_idle = [&] {
    const BlockOut& p = h.pins();
    bool busy = p.chk_axi_out.aw_valid || p.chk_axi_out.w_valid || p.chk_axi_out.ar_valid || p.chk_tcm_mem.re ||
                p.chk_tcm_mem.we;
    busy_cycles += busy;
    return false;
  };
  bring_up(r, h, MODE_FAIL_SILENT);
  r.expect(wait_running(h), "main half runs");
  h.run_until(3000, chk_ports_idle);
  r.expect(busy_cycles == 0, "checker AXI4 and TCM ports busy in lockstep before split");

  // split: the checker starts its own program at the release
  h.chk->switch_program(&h.chk_log);
  r.expect(h.set_mode(MODE_SPLIT), "split mode entered");
  r.expect(h.run_until(5000, [&] { return h.chk_switch_cycle != 0; }), "checker started its own program");
  // the lockstep entry restores the checker from the main's slot
  h.chk->switch_program(&h.main_log);
  h.run(12000);
  r.expect(&h.chk->log() == &h.chk_log && h.chk->index() > 200,
           "checker runs its own program (index " + std::to_string(h.chk->index()) + ")");

  CanFrame frame{0x2a5, {1, 2, 3, 4, 5, 6, 7, 8}};
  h.main_can[1].queue(frame, h.cycle() + 100);
  h.chk_can[1].queue(frame, h.cycle() + 100 + STAGGER);
  r.expect(h.run_until(5000, [&] { return h.main_can[1].sending(); }), "frame started");
  h.run(20 * 80);
  uint64_t last_dominant = 0;
  uint32_t main_ctl_seen = 0, chk_ctl_seen = 0;
  auto watch = [&] {
    if (!((h.pins().can_txd >> 1) & 1) || !h.can_node[1].tx()) last_dominant = h.cycle() - 1;
    main_ctl_seen |= h.pins().main_can_ctl.reset;
    chk_ctl_seen |= h.pins().chk_can_ctl.reset;
  };

  // mode-change checkpoint while the frame is on the bus
  uint32_t commit_count = h.read_reg(reg::CNT_COMMIT) & 0xffff;
  size_t commits = h.commits.size();
  r.expect(h.main_can[1].sending(), "frame still on the bus at the MODE write");
  h.write_reg(reg::MODE, MODE_ROLLBACK);
  uint64_t mode_write = h.cycle();
  // The checker sees snap_req STAGGER cycles late and may be waiting for its
  // own response then, so it need not stream at all.
  bool halted = h.run_until(5000, [&] {
    watch();
    return h.main->halted() && h.chk->halted();
  });
  r.expect(halted, "both halves halted at the mode-change checkpoint");
  h.run(4);

  // each half's own ports carried its own program up to the boundary
  size_t main_index = h.main->index(), chk_index = h.chk->index();
  std::string t = h.model->check_tcm(h.tcm.mem, main_index);
  r.expect(t.empty(), "main TCM at the boundary: " + t);
  t = h.chk_model->check_tcm(h.chk_tcm.mem, chk_index);
  r.expect(t.empty(), "checker TCM at the boundary: " + t);
  size_t main_due = h.model->writes_before(main_index).size();
  r.expect(h.device->writes.size() == main_due, "axi_req_o carried " + std::to_string(h.device->writes.size()) +
                                                    " writes, the main issued " + std::to_string(main_due));
  t = h.model->check_device_writes(h.device->writes, 0, false);
  r.expect(t.empty(), "axi_req_o: " + t);
  std::vector<DeviceWrite> chk_writes(h.chk_device->writes.begin() + h.chk_writes_at_switch, h.chk_device->writes.end());
  size_t chk_due = h.chk_model->writes_before(chk_index).size();
  r.expect(chk_writes.size() == chk_due && chk_due > 0, "chk_axi_req_o carried " + std::to_string(chk_writes.size()) +
                                                            " writes of the checker's program, it issued " +
                                                            std::to_string(chk_due));
  t = h.chk_model->check_device_writes(chk_writes, 0, false);
  r.expect(t.empty(), "chk_axi_req_o: " + t);
  r.expect(h.chk->state() != h.main->state(), "the checker holds a state of its own at the mode-change checkpoint");

  // entry once the frame has left the bus
  h.run_until(40000, [&] {
    watch();
    return h.main_in_reset();
  });
  r.expect(h.main_in_reset(), "half resets asserted for the entry");
  uint64_t entry = h.cycle() - 1;
  r.expect(!h.pins().chk_rst_n, "both half resets asserted together");
  h.mode = MODE_ROLLBACK;
  uint64_t commit = h.commits.size() > commits ? h.commits[commits].cycle : 0;
  r.expect(h.commits.size() == commits + 1 && commit > mode_write && commit < entry,
           "one mode-change checkpoint committed before the entry");
  int64_t idle = int64_t(entry) - int64_t(last_dominant);
  std::printf("  MODE write %" PRIu64 ", commit %" PRIu64 ", last dominant bit on the bus %" PRIu64
              ", half resets %" PRIu64 " (%" PRId64 " cycles after it)\n",
              mode_write, commit, last_dominant, entry, idle);
  r.expect(last_dominant > commit, "the frame was still on the bus after the commit (stimulus)");
  r.expect(idle >= 10 * 80, "entry " + std::to_string(idle) + " cycles after the last dominant bit, before bus idle");
  uint64_t chk_tcm_accesses = h.chk_tcm.reads + h.chk_tcm.writes;
  size_t chk_bus = h.chk_device->reads.size() + h.chk_device->writes.size();
  busy_cycles = 0;
  h.run_until(3000, [&] {
    watch();
    chk_ports_idle();
    return !h.main_in_reset() && !h.pins().main_ctrl.halt;
  });
  r.expect(main_ctl_seen == 0xf && chk_ctl_seen == 0xf, "both copies of every channel reset at the entry (main " +
                                                            std::to_string(main_ctl_seen) + ", checker " +
                                                            std::to_string(chk_ctl_seen) + ")");

  // both halves restored from the main's slot
  size_t restored_index = h.commits.empty() ? 0 : h.commits.back().index;
  r.expect(!h.main_restored.empty() && !h.chk_restored.empty() && h.main_restored.back() == h.chk_restored.back(),
           "checker restored with the main's state");
  r.expect(!h.chk_restored.empty() && h.model->check_restore(h.chk_restored.back(), restored_index).empty(),
           "checker restore matches the reference model");
  r.expect(restored_index == main_index, "restored index " + std::to_string(restored_index) +
                                             ", the main halted at " + std::to_string(main_index));
  r.expect(&h.chk->log() == &h.main_log, "checker continues the main's program after the restore");
  h.run(20);
  r.expect((h.read_reg(reg::MODE) & 0x13) == MODE_ROLLBACK, "lockstep with rollback in effect");
  uint32_t irq = h.read_reg(reg::IRQ_STATUS);
  r.expect((irq >> 8) & 1, "IRQ_MODE_DONE raised");
  r.expect((irq >> 2) & 1, "IRQ_RB_DONE raised by the release of the entry (IRQ_STATUS " + std::to_string(irq) + ")");
  r.expect((h.read_reg(reg::CNT_COMMIT) & 0xffff) == commit_count + 1, "CNT_COMMIT counts the mode-change checkpoint");

  // lockstep with rollback on the main's program
  size_t retired = h.main_retired;
  h.run_until(20000, chk_ports_idle);
  h.write_reg(reg::CKPT_REQ, 1);
  h.run(2000);
  h.close_vcd();
  r.expect(busy_cycles == 0, "checker AXI4 and TCM ports busy after the entry");
  r.expect(h.chk_tcm.reads + h.chk_tcm.writes == chk_tcm_accesses, "checker TCM macro used after the entry");
  r.expect(h.chk_device->reads.size() + h.chk_device->writes.size() == chk_bus, "chk_axi_req_o used after the entry");
  r.expect(h.main_retired > retired + 1000, "main retired " + std::to_string(h.main_retired - retired) +
                                                " instructions after the entry");
  r.expect(h.commits.size() > commits + 2, "checkpoints commit in lockstep after the entry");
  size_t committed = h.commits.empty() ? 0 : h.commits[h.commits.size() - 2].index;
  r.expect(h.device->writes.size() >= h.model->writes_before(committed).size(), "committed writes released");
  std::vector<uint64_t> edges = h.err_edges_from(h.release_cycle + 1);
  r.expect(edges.empty(), "error pin edges " + edge_text(edges) + " across the split run and the entry");
  r.expect(!h.rst_req(), "no reset request");
  r.expect((h.read_reg(reg::FAULT_CAUSE) & 0xf) == 0, "FAULT_CAUSE stays CAUSE_NONE");
  r.expect((h.read_reg(reg::CNT_MISMATCH) & 0xffff) == 0, "no mismatch counted");
  r.expect(h.can_node[1].received.size() == 1 && h.can_node[1].received[0].id == frame.id &&
               h.can_node[1].received[0].data == frame.data,
           "the frame on the bus finished undisturbed");
  r.expect(h.txd_violations == 0, "no disagreeing bit on TXD");
  SigrokResult decoded = sigrok_pieces(args.out + "/split_programs.vcd", 1, 80);
  r.expect(decoded.ran && decoded.clean == 1, "sigrok read " + std::to_string(decoded.clean) + " clean frames");
  r.expect(h.flag_starts[1].empty(), "guardian error flag on channel 1");
  r.detail = "entry " + std::to_string(idle) + " cycles after the last dominant bit, " +
             std::to_string(h.main_retired - retired) + " retired in lockstep";
  take_errors(r, h);
  return r;
}

// CHECKER-ONLY READ WITH SLOW READS OUTSTANDING
// The checker presents a read that the main never issued, so it never gets a
// response and never acknowledges a halt. The main has several reads on the
// bus, whose responses come 50 to 200 cycles after acceptance.
static Result test_quiesce_slow_reads() {
  Result r;
  Harness h(options_for("slowreads"));
  if (!r.expect(h.ok(), h.load_error())) return r;
  const uint64_t stray_addr = PERIPH_BASE + 0x3ff8;
  h.device->set_read_latency(50, 200);
  h.main->set_read_ahead(4);
  h.chk->set_read_ahead(4);
  bring_up(r, h, MODE_ROLLBACK, 2000);
  r.expect(wait_running(h), "main half runs");
  h.run(3000);

  // The checker's extra AR is presented where the main's AR channel was idle.
  bool several = h.run_until(20000, [&] {
    int reads = h.main->reads_outstanding();
    return reads >= 3 && !h.main->outputs().axi.ar_valid && h.chk->reads_outstanding() == reads &&
           !h.chk->outputs().axi.ar_valid;
  });
  r.expect(several, "three reads outstanding on the main's side (stimulus)");
  if (!several) {
    take_errors(r, h);
    return r;
  }
  h.chk->inject_read(stray_addr);
  r.expect(h.run_until(50, [&] { return h.chk->stray_presented(); }), "checker-only read presented");
  uint64_t d = h.cycle();
  int main_reads = h.main->reads_outstanding();
  uint64_t on_bus = h.device->reads.size() - h.bus_r_count;
  std::printf("  checker-only read at D=%" PRIu64 ", %d reads outstanding at the main, %" PRIu64 " on the bus\n", d,
              main_reads, on_bus);

  // rollback with the quiesce forced
  uint64_t reset_cycle = 0, halt_fall = 0, bus_r_at_start = 0;
  bool chk_acked = false;
  uint64_t main_r = 0, chk_r = 0;
  bool released = h.run_until(3000, [&] {
    // Counts from S on. The checker still gets the main's earlier responses
    // STAGGER cycles late.
    if (h.cycle() == d + 2) {
      bus_r_at_start = h.bus_r_count;
      main_r = h.main_r_count;
    }
    if (h.cycle() == d + 2 + STAGGER) chk_r = h.chk_r_count;
    // pins and resets as sampled in the last cycle
    if (!reset_cycle && h.main_in_reset()) reset_cycle = h.cycle() - 1;
    if (!reset_cycle) chk_acked |= h.chk->outputs().stat.halt_ack;
    if (reset_cycle && !h.main_in_reset() && !h.pins().main_ctrl.halt) halt_fall = h.cycle() - 1;
    return halt_fall != 0;
  });
  r.expect(released, "main released after the rollback");
  uint64_t edge = 0;
  for (uint64_t e : h.err_edges)
    if (e > d && !edge) edge = e;
  r.expect(edge == d + PIN_LATENCY, "error pin edge at D+" + std::to_string(int64_t(edge - d)) + " (expected D+3)");
  r.expect(reset_cycle == d + 2 + 8, "half resets at S+" + std::to_string(int64_t(reset_cycle - d - 2)) +
                                         " (expected S+8)");
  r.expect(!chk_acked, "the checker acknowledged a halt (stimulus: it waits for its read)");
  r.expect(h.main_r_count == main_r && h.chk_r_count == chk_r,
           "responses reached the halves between the rollback start and the release (main " +
               std::to_string(h.main_r_count - main_r) + ", checker " + std::to_string(h.chk_r_count - chk_r) + ")");
  if (released && edge) {
    uint64_t cycles = halt_fall - edge;
    std::printf("quiesce with slow reads: %" PRIu64 " cycles from the first pin edge to the main's halt fall (limit 1300)\n",
                cycles);
    r.expect(cycles <= 1300, "rollback took " + std::to_string(cycles) + " cycles");
    r.detail = std::to_string(cycles) + " cycles";
  }
  size_t restored_index = h.commits.empty() ? 0 : h.commits.back().index;
  r.expect(!h.main_restored.empty() && h.model->check_restore(h.main_restored.back(), restored_index).empty(),
           "main restore matches the reference model");
  r.expect(!h.chk_restored.empty() && h.main_restored.back() == h.chk_restored.back(),
           "checker restored with the main's state");

  // Late responses of the rolled-back reads. Every read on the bus before the
  // release was accepted from the main before the rollback start.
  uint64_t rolled_back = 0;
  for (const Harness::BusRead& read : h.bus_reads) rolled_back += read.cycle < halt_fall;
  uint64_t bus_r_at_release = h.bus_r_count;
  uint64_t ar0 = h.main_ar_count, r0 = h.main_r_count, chk_r0 = h.chk_r_count;
  bool extra = false;
  for (int i = 0; i < 5000; i++) {
    h.step();
    extra |= h.main_r_count - r0 > h.main_ar_count - ar0;
    extra |= h.chk_r_count - chk_r0 > h.main_r_count - r0;
  }
  uint64_t late_after_start = rolled_back - std::min(rolled_back, bus_r_at_start);
  uint64_t late_after_release = rolled_back - std::min(rolled_back, bus_r_at_release);
  std::printf("  %" PRIu64 " responses of rolled-back reads after the rollback start, %" PRIu64
              " of them after the release\n",
              late_after_start, late_after_release);
  r.expect(late_after_start > 0, "no response of a rolled-back read came after the rollback start (stimulus)");
  r.expect(!extra, "a response of a rolled-back read reached a half");
  bool stray_on_bus = false;
  for (uint64_t a : h.device->reads) stray_on_bus |= a == stray_addr;
  r.expect(!stray_on_bus && h.chk_device->reads.empty(), "the checker-only read reached a bus");
  r.expect(!h.rst_req(), "no escalation");
  r.expect((h.read_reg(reg::CNT_ROLLBACK) & 0xffff) == 1, "CNT_ROLLBACK is 1");
  r.expect(h.main_retired > 100, "main runs after the release");
  r.detail += ", " + std::to_string(main_reads) + " reads outstanding, " + std::to_string(late_after_release) +
              " late responses after the release";
  take_errors(r, h);
  return r;
}

// HARNESS SELF-CHECK
// The wire stand-in runs both halves in split mode, so the core replay, the
// models, the scoreboards and the sigrok path are checked without the block.
static Result test_selftest() {
  Result r;
  HarnessOptions o = options_for("basic", "selftest.vcd");
  o.loopback = true;
  Harness h(o);
  if (!r.expect(h.ok(), h.load_error())) return r;
  h.mode = MODE_SPLIT;
  reset_block(h);
  h.run(2);
  for (int c = 0; c < CAN_CHANNELS; c++) {
    CanFrame frame{uint32_t(0x100 + c), {uint8_t(c), 0x55, 0xaa, 0x0f, 0xf0}};
    h.main_can[c].queue(frame, 1000 + 300 * c);
    h.chk_can[c].queue(frame, 1000 + 300 * c + STAGGER);
    h.main_can[c].queue(frame, 1000 + 300 * c);
    h.chk_can[c].queue(frame, 1000 + 300 * c + STAGGER);
  }
  // one checkpoint and a rollback to it through the core port protocol
  h.loopback().plan(20000, 26000, &h.tcm.mem);
  h.run(60000);
  h.close_vcd();
  r.expect(h.restore_cycles.size() == 1, "restore taken by the main half");
  r.expect(h.main_restart_cycles.size() == 2, "main restarted after the restore");
  r.expect(h.main_rst_rise != 0, "main reset released");
  r.expect(h.main_retired > 20000, "main retired " + std::to_string(h.main_retired));
  std::string t = h.model->check_tcm(h.tcm.mem, h.main->index());
  r.expect(t.empty(), t);
  // the stand-in has no commit buffer, so the rolled-back interval's writes and pops repeat
  size_t expected_writes = h.model->writes_before(h.main->index()).size();
  r.expect(h.device->writes.size() > expected_writes, "device writes " + std::to_string(h.device->writes.size()));
  for (int c = 0; c < CAN_CHANNELS; c++) {
    r.expect(h.can_node[c].received.size() == 2, "channel " + std::to_string(c) + " frames on the bus " +
                                                    std::to_string(h.can_node[c].received.size()));
    SigrokResult decoded = sigrok_pieces(args.out + "/selftest.vcd", c, 80);
    int frames = decoded.clean;
    r.expect(decoded.ran && decoded.flagged == 0, "sigrok warnings on a clean bus: " + std::to_string(decoded.flagged));
    r.expect(frames == 2, "sigrok read " + std::to_string(frames) + " frames on channel " + std::to_string(c));
  }
  r.detail = std::to_string(h.main_retired) + " retired, " + std::to_string(h.device->writes.size()) +
             " device writes, " + std::to_string(h.device->pops.size()) + " pops";
  // The stand-in has no read record and passes late B responses through, so the
  // scoreboard must flag the re-executed reads, and only those and the late responses.
  int repeats = 0;
  for (const std::string& e : h.errors) {
    if (e.find("re-executed side-effecting read") != std::string::npos) repeats++;
    else if (e.find("side-effecting read") != std::string::npos) continue;
    else if (e.find("B without a write") == std::string::npos && e.find("R without a read") == std::string::npos)
      r.expect(false, e);
  }
  r.expect(repeats > 0, "a side-effecting read repeated by the stand-in is flagged");
  return r;
}

// A short run that prints the fault registers, for reading a failure
static Result test_probe() {
  Result r;
  Harness h(options_for(args.program.empty() ? "basic" : args.program));
  reset_block(h);
  h.run(args.probe_cycles);
  if (args.probe_mode >= 0) {
    h.write_reg(reg::KEY, reg::KEY_OPEN_VALUE);
    h.write_reg(reg::MODE, uint32_t(args.probe_mode));
    for (int i = 0; i < 12; i++) {
      uint64_t c = h.cycle();
      uint32_t mode = h.read_reg(reg::MODE);
      uint32_t status = h.read_reg(reg::STATUS);
      std::printf("  cycle %" PRIu64 " MODE %02x STATUS %04x main halt %d in reset %d\n", c, mode, status,
                  h.pins().main_ctrl.halt, h.main_in_reset());
      h.run(i < 6 ? 20 : 400);
    }
  }
  std::printf("  STATUS %08x FAULT_CAUSE %x CNT_MISMATCH %u CNT_ROLLBACK %u CNT_COMMIT %u IRQ_STATUS %03x\n",
              h.read_reg(reg::STATUS), h.read_reg(reg::FAULT_CAUSE), h.read_reg(reg::CNT_MISMATCH),
              h.read_reg(reg::CNT_ROLLBACK), h.read_reg(reg::CNT_COMMIT), h.read_reg(reg::IRQ_STATUS));
  std::printf("  err edges:");
  for (size_t i = 0; i < h.err_edges.size() && i < 10; i++) std::printf(" %" PRIu64, h.err_edges[i]);
  std::printf("\n  main retired %" PRIu64 "\n", h.main_retired);
  for (const RamInfo& ram : find_rams()) std::printf("  RAM %s %d x %d\n", ram.path.c_str(), ram.depth, ram.width);
  take_errors(r, h);
  return r;
}

// MAIN
int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    auto value = [&](const char* key) -> const char* {
      size_t n = std::strlen(key);
      return a.compare(0, n, key) == 0 ? a.c_str() + n : nullptr;
    };
    if (const char* v = value("+test=")) args.test = v;
    if (const char* v = value("+progs=")) args.progs = v;
    if (const char* v = value("+out=")) args.out = v;
    if (const char* v = value("+seed=")) args.seed = std::strtoull(v, nullptr, 0);
    if (const char* v = value("+rounds=")) args.rounds = std::atoi(v);
    if (const char* v = value("+program=")) args.program = v;
    if (const char* v = value("+cycles=")) args.probe_cycles = std::strtoull(v, nullptr, 0);
    if (const char* v = value("+mode=")) args.probe_mode = std::atoi(v);
    if (const char* v = value("+slot0=")) args.slot[0] = v;
    if (const char* v = value("+slot1=")) args.slot[1] = v;
    if (const char* v = value("+cmd=")) args.command_store = v;
    if (const char* v = value("+parity=")) args.page_parity = v;
    if (const char* v = value("+error_burst=")) args.page_flags.error_burst = v;
    if (const char* v = value("+split_flag=")) args.page_flags.split = v;
    if (const char* v = value("+split_n=")) args.page_flags.split_n = v;
    if (const char* v = value("+done=")) args.page_flags.done = v;
    if (const char* v = value("+done_n=")) args.page_flags.done_n = v;
    if (const char* v = value("+release_bad=")) args.page_flags.release_bad = v;
  }
  if (args.out.empty()) args.out = args.progs;

  std::map<std::string, std::function<Result()>> tests = {
      {"apb", test_apb},
      {"lockstep", test_lockstep_clean},
      {"lockstep_failsilent", test_lockstep_failsilent},
      {"faults_rollback", [] { return test_faults(MODE_ROLLBACK); }},
      {"faults_failsilent", [] { return test_faults(MODE_FAIL_SILENT); }},
      {"rollback_full", test_rollback_full},
      {"stall", test_stall},
      {"reset_mid_ckpt", test_reset_mid_checkpoint},
      {"mismatch_in_rollback", test_mismatch_in_rollback},
      {"can_1m", [] { return test_can_flag(MODE_ROLLBACK, 80, false, "can_1m.vcd"); }},
      {"can_500k", [] { return test_can_flag(MODE_ROLLBACK, 160, false, "can_500k.vcd"); }},
      {"can_125k", [] { return test_can_flag(MODE_ROLLBACK, 640, false, "can_125k.vcd"); }},
      {"can_eof_last_bit", [] { return test_can_flag(MODE_ROLLBACK, 80, true, "can_eof.vcd"); }},
      {"can_failsilent", [] { return test_can_flag(MODE_FAIL_SILENT, 80, false, "can_fs.vcd"); }},
      {"can_checker_only", test_can_checker_only},
      {"split_to_lockstep", test_split_to_lockstep_frame},
      {"reset_traffic", test_reset_traffic},
      {"selftest", test_selftest},
      {"probe", test_probe},
      {"buffer_full", test_buffer_full},
      {"high_water", test_high_water},
      {"ckpt_req_cycle", test_ckpt_req_cycle},
      {"can_after_entry", test_can_after_entry},
      {"se_read_rollback", test_se_read_rollback},
      {"slot_upset_single", [] { return test_slot_upset(1); }},
      {"slot_upset_double", [] { return test_slot_upset(2); }},
      {"irq_rollback", test_irq_rollback},
      {"can_window", test_can_window},
      {"ar_held_rollback", test_ar_held_rollback},
      {"rb_repeat", test_rb_repeat},
      {"entry_timeout", [] { return test_entry_timeout(true); }},
      {"log_ue", test_log_ue},
      {"reset_each", test_reset_each},
      {"se_read_after_writes", [] { return test_se_read_after_writes(false); }},
      {"se_read_after_writes_rollback", [] { return test_se_read_after_writes(true); }},
      {"split_programs_to_lockstep", test_split_programs_to_lockstep},
      {"quiesce_slow_reads", test_quiesce_slow_reads},
      {"selftest_checkpoints", [] { auto s = selftest_checkpoints(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"selftest_miss_rollback", [] { auto s = selftest_miss_rollback(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"selftest_stuck_bit", [] { auto s = selftest_stuck_bit(options_for("basic"), args.progs, args.out); return Result{s.failures, s.detail}; }},
      {"selftest_stuck_copy", [] { auto s = selftest_stuck_copy(options_for("basic"), args.out); return Result{s.failures, s.detail}; }},
      {"selftest_failsilent_write", [] { auto s = selftest_failsilent_write(options_for("canwin")); return Result{s.failures, s.detail}; }},
      {"held_beat_upset", [] { auto s = held_beat_upset(options_for("beats")); return Result{s.failures, s.detail}; }},
      {"split_long_burst", [] { auto s = split_long_burst(options_for("longburst")); return Result{s.failures, s.detail}; }},
      {"ports_backpressure_rollback", [] { auto s = ports_backpressure(options_for("ports"), MODE_ROLLBACK); return Result{s.failures, s.detail}; }},
      {"ports_backpressure_failsilent", [] { auto s = ports_backpressure(options_for("ports"), MODE_FAIL_SILENT); return Result{s.failures, s.detail}; }},
      {"ports_backpressure_split", [] { auto s = ports_backpressure(options_for("ports"), MODE_SPLIT); return Result{s.failures, s.detail}; }},
      {"ports_rollback_sweep", [] { auto s = ports_rollback_sweep(options_for("ports")); return Result{s.failures, s.detail}; }},
      {"ports_same_doubleword", [] { auto s = ports_same_doubleword(options_for("samedw")); return Result{s.failures, s.detail}; }},
      {"ports_tcm_rollback", [] { auto s = ports_tcm_rollback(options_for("samedw")); return Result{s.failures, s.detail}; }},
      {"ports_stall", [] { auto s = ports_stall(options_for("stall30")); return Result{s.failures, s.detail}; }},
      {"ports_registers", [] { auto s = ports_registers(options_for("ports")); return Result{s.failures, s.detail}; }},
      {"ports_registers_seed3", [] { args.seed = 3; auto s = ports_registers(options_for("ports")); return Result{s.failures, s.detail}; }},
      {"ports_registers_seed5", [] { args.seed = 5; auto s = ports_registers(options_for("ports")); return Result{s.failures, s.detail}; }},
      {"ports_snap_ack_write", [] { auto s = ports_snap_ack_write(options_for("writes33")); return Result{s.failures, s.detail}; }},
      {"ports_mode_change_write", [] { auto s = ports_mode_change_write(options_for("writes33")); return Result{s.failures, s.detail}; }},
      {"ports_held_reads", [] { auto s = ports_held_reads(options_for("basic"), options_for("sewrites")); return Result{s.failures, s.detail}; }},
      {"ports_reset", [] { auto s = ports_reset(options_for("ports")); return Result{s.failures, s.detail}; }},
      // seeds at which a test once failed
      {"entry_timeout_seed2", [] { args.seed = 2; return test_entry_timeout(false); }},
      {"selftest_checkpoints_seed2", [] { args.seed = 2; auto s = selftest_checkpoints(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"cnt_corrected_clear_seed6", [] { args.seed = 6; auto s = cnt_corrected_clear(options_for("writes33"), args.command_store); return Result{s.failures, s.detail}; }},
      {"cmd_ue_in_rollback_seed7", [] { args.seed = 7; auto s = cmd_ue_in_rollback(options_for("idle"), args.command_store); return Result{s.failures, s.detail}; }},
      {"release_bound", [] { auto s = release_bound(options_for("beats"), options_for("canwin")); return Result{s.failures, s.detail}; }},
      {"held_cmd_upset", [] { auto s = held_cmd_upset(options_for("beats"), options_for("canwin"), args.command_store); return Result{s.failures, s.detail}; }},
      {"b_out_of_order", [] { auto s = b_out_of_order(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"release_bound_errors", [] { auto s = release_bound_errors(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"window_write_behind_read", [] { auto s = window_write_behind_read(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"cmd_ue_with_mismatch", [] { auto s = cmd_ue_with_mismatch(options_for("idle"), args.command_store); return Result{s.failures, s.detail}; }},
      {"cmd_ue_in_rollback", [] { auto s = cmd_ue_in_rollback(options_for("idle"), args.command_store); return Result{s.failures, s.detail}; }},
      {"cmd_ue_after_fatal", [] { auto s = cmd_ue_after_fatal(options_for("idle"), args.command_store); return Result{s.failures, s.detail}; }},
      {"page_finished_upset", [] { auto s = page_finished_upset(options_for("idle"), args.page_flags.done, args.page_flags.done_n); return Result{s.failures, s.detail}; }},
      {"window_beat_ue", [] { auto s = window_beat_ue(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"corrected_together", [] { auto s = corrected_together(options_for("idle"), false); return Result{s.failures, s.detail}; }},
      {"corrected_log_and_beats", [] { auto s = corrected_together(options_for("stores30"), true); return Result{s.failures, s.detail}; }},
      {"cmd_take_cycle", [] { auto s = cmd_take_cycle(options_for("idle"), args.command_store); return Result{s.failures, s.detail}; }},
      {"beat_ue_take_stop", [] { auto s = beat_ue_take_stop(options_for("idle"), args.command_store); return Result{s.failures, s.detail}; }},
      {"se_read_upset", [] { auto s = se_read_upset(options_for("sewrites")); return Result{s.failures, s.detail}; }},
      {"se_record_after_snapshot_same", [] { auto s = se_record_after_snapshot(options_for("serecord"), true); return Result{s.failures, s.detail}; }},
      {"se_record_after_snapshot_other", [] { auto s = se_record_after_snapshot(options_for("serecordother"), false); return Result{s.failures, s.detail}; }},
      {"se_second_read", [] { auto s = se_second_read(options_for("sesecond")); return Result{s.failures, s.detail}; }},
      {"se_record_mode_change", [] { auto s = se_record_mode_change(options_for("semode"), MODE_FAIL_SILENT); return Result{s.failures, s.detail}; }},
      {"se_record_mode_change_split", [] { auto s = se_record_mode_change(options_for("semode"), MODE_SPLIT); return Result{s.failures, s.detail}; }},
      {"ports_response_hold", [] { auto s = ports_response_hold(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"page_upset", [] { auto s = page_upset(options_for("page"), args.command_store, args.page_parity); return Result{s.failures, s.detail}; }},
      {"page_flag_upset", [] { auto s = page_flag_upset(options_for("page"), args.page_flags); return Result{s.failures, s.detail}; }},
      {"page_hold_bus", [] { auto s = page_hold_bus(options_for("page")); return Result{s.failures, s.detail}; }},
      {"can_window_bursts", [] { auto s = can_window_bursts(options_for("canburst")); return Result{s.failures, s.detail}; }},
      {"ckpt_after_reset_check", [] { auto s = ckpt_after_reset_check(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"slot_ue_header", [] { auto s = slot_ue(options_for("sparse"), true); return Result{s.failures, s.detail}; }},
      {"slot_ue_word", [] { auto s = slot_ue(options_for("sparse"), false); return Result{s.failures, s.detail}; }},
      {"rollback_ckpt_phases", [] { auto s = rollback_ckpt_phases(options_for("basic"), options_for("sparse")); return Result{s.failures, s.detail}; }},
      {"reset_ckpt_phases", [] { auto s = reset_ckpt_phases(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"rollback_one_entry", [] { auto s = rollback_one_entry(options_for("sparse")); return Result{s.failures, s.detail}; }},
      {"ckpt_stream_gaps", [] { auto s = ckpt_stream_gaps(options_for("fill")); return Result{s.failures, s.detail}; }},
      {"detect_every_bit", [] { auto s = detect_every_bit(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"detect_fields_failsilent", [] { auto s = detect_fields_failsilent(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"detect_cycles", [] {
         // An AW waits at the main's port only on a full buffer, so program writes33 runs on a slow bus.
         auto s = detect_cycles([](const std::string& program) {
           HarnessOptions o = options_for(program);
           if (program == "writes33") {
             o.axi_ready_percent = 10;
             o.axi_max_delay = 30;
           }
           return o;
         });
         return Result{s.failures, s.detail};
       }},
      {"can_fields", [] { auto s = can_fields(options_for("idle", "can_fields.vcd")); return Result{s.failures, s.detail}; }},
      {"can_failsilent_others", [] { auto s = can_failsilent_others(options_for("idle", "can_failsilent_others.vcd")); return Result{s.failures, s.detail}; }},
      {"can_other_flags", [] { auto s = can_other_flags(options_for("idle", "can_other_flags.vcd")); return Result{s.failures, s.detail}; }},
      {"can_in_rollback", [] { auto s = can_in_rollback(options_for("idle", "can_in_rollback.vcd")); return Result{s.failures, s.detail}; }},
      {"can_repeat_window", [] { auto s = can_repeat_window(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"can_split", [] { auto s = can_split(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"can_masked", [] { auto s = can_masked(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"can_entry_timings", [] { auto s = can_entry_timings(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"can_after_reset", [] { auto s = can_after_reset(options_for("idle", "can_after_reset.vcd")); return Result{s.failures, s.detail}; }},
      {"can_selftest_meet", [] { auto s = can_selftest_meet(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"can_injection_cycle", [] { auto s = can_injection_meet(options_for("idle"), 0); return Result{s.failures, s.detail}; }},
      {"can_after_injection", [] { auto s = can_injection_meet(options_for("idle"), 1); return Result{s.failures, s.detail}; }},
      {"canfd_fields", [] { auto s = canfd_fields(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"canfd_other_flag", [] { auto s = canfd_other_flag(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"canfd_arbitration_loss", [] { auto s = canfd_arbitration_loss(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"canfd_third_intermission", [] { auto s = canfd_third_intermission(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"canfd_split", [] { auto s = canfd_split(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"canfd_selftest_inject", [] { auto s = canfd_selftest_inject(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"canfd_reset_data_phase", [] { auto s = canfd_reset_data_phase(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"canfd_dbt_write", [] { auto s = canfd_dbt_write(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"canfd_rollback", [] { auto s = canfd_rollback(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"canfd_failsilent", [] { auto s = canfd_failsilent(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"canfd_models", [] { auto s = canfd_models(args.out); return Result{s.failures, s.detail}; }},
      {"canfd_500k_2m", [] { auto s = canfd_rate_pair(options_for("idle"), rates_500k_2m(), args.out + "/canfd_500k_2m.vcd"); return Result{s.failures, s.detail}; }},
      {"canfd_1m_5m", [] { auto s = canfd_rate_pair(options_for("idle"), rates_1m_5m(), args.out + "/canfd_1m_5m.vcd"); return Result{s.failures, s.detail}; }},
      {"canfd_1m_8m", [] { auto s = canfd_rate_pair(options_for("idle"), rates_1m_8m(), args.out + "/canfd_1m_8m.vcd"); return Result{s.failures, s.detail}; }},
      {"canfd_1m_8m_arbitration_loss", [] { auto s = canfd_cases(options_for("idle"), "lost", args.out + "/canfd_1m_8m_arbitration_loss.vcd"); return Result{s.failures, s.detail}; }},
      {"canfd_1m_8m_other_flag", [] { auto s = canfd_cases(options_for("idle"), "other_flag", args.out + "/canfd_1m_8m_other_flag.vcd"); return Result{s.failures, s.detail}; }},
      {"canfd_1m_8m_third_intermission", [] { auto s = canfd_cases(options_for("idle"), "third_bit", args.out + "/canfd_1m_8m_third_intermission.vcd"); return Result{s.failures, s.detail}; }},
      {"cnt_corrected_clear", [] { auto s = cnt_corrected_clear(options_for("writes33"), args.command_store); return Result{s.failures, s.detail}; }},
      {"replay_corrected", [] { auto s = replay_corrected(options_for("fill")); return Result{s.failures, s.detail}; }},
      {"mode_write_in_rollback", [] { auto s = mode_write_in_rollback(options_for("sparse")); return Result{s.failures, s.detail}; }},
      {"clear_meets_event", [] { auto s = clear_meets_event(options_for("sparse")); return Result{s.failures, s.detail}; }},
      {"trigger_meets_checkpoint", [] { auto s = trigger_meets_checkpoint(options_for("idle"), options_for("slowreads")); return Result{s.failures, s.detail}; }},
      {"fatal_causes_together", [] { auto s = fatal_causes_together(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"selftest_meets_fault", [] { auto s = selftest_meets_fault(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"mismatch_before_rearm", [] { auto s = mismatch_before_rearm(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"reset_in_rollback", [] { auto s = reset_in_rollback(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"window_read_meets_write", [] { auto s = window_read_meets_write(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"mode_write_in_mode_change", [] { auto s = mode_write_in_mode_change(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"can_ack_125k", [] { auto s = can_ack_resync(options_for("idle"), 125); return Result{s.failures, s.detail}; }},
      {"can_ack_500k", [] { auto s = can_ack_resync(options_for("idle"), 500); return Result{s.failures, s.detail}; }},
      {"can_ack_1m", [] { auto s = can_ack_resync(options_for("idle"), 1000); return Result{s.failures, s.detail}; }},
      {"canfd_ack_1m_8m", [] { auto s = canfd_ack_resync(options_for("idle")); return Result{s.failures, s.detail}; }},
      {"vote_can_upsets_125k", [] { auto s = vote_can_upsets(options_for("idle"), 125, 0, args.out + "/vote_can_upsets_125k.vcd"); return Result{s.failures, s.detail}; }},
      {"vote_can_upsets_500k", [] { auto s = vote_can_upsets(options_for("idle"), 500, 0, args.out + "/vote_can_upsets_500k.vcd"); return Result{s.failures, s.detail}; }},
      {"vote_can_upsets_1m", [] { auto s = vote_can_upsets(options_for("idle"), 1000, 0, args.out + "/vote_can_upsets_1m.vcd"); return Result{s.failures, s.detail}; }},
      {"vote_can_upsets_1m_8m", [] { auto s = vote_can_upsets(options_for("idle"), 1000, 8000, args.out + "/vote_can_upsets_1m_8m.vcd"); return Result{s.failures, s.detail}; }},
      {"vote_entry_exit_frames", [] { auto s = vote_entry_exit_frames(options_for("idle"), args.out + "/vote_entry_exit_frames.vcd"); return Result{s.failures, s.detail}; }},
      {"vote_faults_each_half", [] { auto s = vote_faults_each_half(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"vote_faults_random", [] { auto s = vote_faults_random(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"vote_resync_bound_full", [] { auto s = vote_resync_bound_full(options_for("fill")); return Result{s.failures, s.detail}; }},
      {"vote_resync_in_ckpt", [] { auto s = vote_resync_in_ckpt(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"vote_main_fault_rollback", [] { auto s = vote_main_fault_rollback(options_for("fill")); return Result{s.failures, s.detail}; }},
      {"vote_remaining_mismatch", [] { auto s = vote_remaining_mismatch(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"vote_mismatch_in_rollback", [] { auto s = vote_mismatch_in_rollback(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"vote_two_slices_one_cycle", [] { auto s = vote_two_slices_one_cycle(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"vote_se_read_outvote", [] { auto s = vote_se_read_outvote(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"vote_selftest", [] { auto s = vote_selftest(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"vote_selftest_miss", [] { auto s = vote_selftest_miss(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"vote_mode_changes", [] { auto s = vote_mode_changes(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"vote_reset_in_resync", [] { auto s = vote_reset_in_resync(options_for("basic")); return Result{s.failures, s.detail}; }},
      {"vote_ftti_resync", [] { auto s = vote_ftti_resync(options_for("slowreads")); return Result{s.failures, s.detail}; }},
      {"vote_stall", [] { auto s = vote_stall(options_for("stores30")); return Result{s.failures, s.detail}; }},
      {"se_record_vote_entry", [] { auto s = se_record_vote_entry(options_for("seonce")); return Result{s.failures, s.detail}; }},
      {"se_record_vote_exit", [] { auto s = se_record_vote_exit(options_for("seonce")); return Result{s.failures, s.detail}; }},
      {"se_record_outvote_wait", [] { auto s = se_record_outvote_wait(options_for("seonce")); return Result{s.failures, s.detail}; }},
      {"se_record_change_abandoned", [] { auto s = se_record_change_abandoned(options_for("seonce")); return Result{s.failures, s.detail}; }},
      {"se_record_commit_in_start", [] { auto s = se_record_commit_in_start(options_for("seonce")); return Result{s.failures, s.detail}; }},
  };
  auto it = tests.find(args.test);
  if (it == tests.end()) {
    std::printf("top/%s: FAIL unknown test\n", args.test.c_str());
    return 1;
  }
  Result r = it->second();
  if (args.test.compare(0, 6, "faults") == 0 && latency_stats.count)
    std::printf("mismatch-to-pin latency: min %d max %d cycles over %d faults\n", latency_stats.min,
                latency_stats.max, latency_stats.count);
  else if (args.test.compare(0, 6, "faults") == 0)
    std::printf("mismatch-to-pin latency: no fault reached the pin\n");
  bool pass = r.failures.empty();
  std::printf("top/%s: %s%s%s\n", args.test.c_str(), pass ? "PASS" : "FAIL",
              r.detail.empty() ? "" : " ", r.detail.c_str());
  return pass ? 0 : 1;
}
