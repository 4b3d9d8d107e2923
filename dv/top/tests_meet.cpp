#include "tests_meet.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>

#include "check.h"
#include "flm_regs.h"

namespace {

using Check = ResultCheck<MeetResult>;

constexpr uint64_t COMMIT_AFTER_LAST = 8;        // the commit is in L+8
constexpr uint64_t FAULT_SEEN = 2;               // S = D+2
constexpr uint64_t COUNT_SHOWS = 2;              // an event of cycle t reads from t+2
constexpr uint64_t ROLLBACK_LIMIT = 1300;
constexpr uint64_t RECOVERABLE_HALF_PERIOD = 8;  // between err_o inversions of a recoverable event
constexpr int LOG_WORDS = 1024;
constexpr int LOG_WORD_BITS = 103;
constexpr uint64_t PENDING_SHOWS = 2;  // a MODE write in A shows as pending from A+2
constexpr size_t REPLAYED = 600;       // live entries at the mismatch, below the 768 trigger

// PORT WATCH
// Checkpoints, TCM stores and releases of the main as its ports show them
class PortWatch {
 public:
  struct Checkpoint {
    uint64_t request = 0;  // snap_req rises
    uint64_t ack = 0;      // the main's snap_ack
    uint64_t last = 0;     // L, the main's ckpt_last word accepted
    bool halt = false;     // halt raised with snap_req
    uint64_t commit() const { return last ? last + COMMIT_AFTER_LAST : 0; }
  };

  explicit PortWatch(Harness& h) : h_(h), previous_(h.cycle_hook) {
    h_.cycle_hook = [this](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
      if (previous_) previous_(cycle, in, out);
      sample(cycle, in, out);
    };
  }
  ~PortWatch() { h_.cycle_hook = previous_; }
  PortWatch(const PortWatch&) = delete;
  PortWatch& operator=(const PortWatch&) = delete;

  // stores accepted after cycle first and before cycle last
  size_t stores_between(uint64_t first, uint64_t last) const {
    size_t count = 0;
    for (uint64_t cycle : stores) count += cycle > first && cycle < last;
    return count;
  }

  // the first checkpoint requested in or after a cycle, nullptr before it starts
  const Checkpoint* requested_from(uint64_t cycle) const {
    for (const Checkpoint& t : checkpoints)
      if (t.request >= cycle) return &t;
    return nullptr;
  }

  // the first fall of the main's halt after a cycle, 0 before it
  uint64_t release_after(uint64_t cycle) const {
    for (uint64_t release : releases)
      if (release > cycle) return release;
    return 0;
  }

  std::vector<Checkpoint> checkpoints;
  std::vector<uint64_t> stores;
  std::vector<uint64_t> releases;
  std::function<void(uint64_t cycle, const BlockOut& out)> on_cycle;

 private:
  void sample(uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    if (on_cycle) on_cycle(cycle, out);
    if (!in.rst_n) {
      snap_req_ = false;
      halt_ = false;
      return;
    }
    if (in.main_tcm.valid && in.main_tcm.write && out.main_tcm.ready) stores.push_back(cycle);

    if (out.main_ctrl.snap_req && !snap_req_) {
      checkpoints.push_back(Checkpoint{});
      checkpoints.back().request = cycle;
      checkpoints.back().halt = out.main_ctrl.halt;
    }
    snap_req_ = out.main_ctrl.snap_req;
    if (!checkpoints.empty()) {
      Checkpoint& t = checkpoints.back();
      if (!t.ack && in.main_stat.snap_ack && out.main_ctrl.snap_req) t.ack = cycle;
      if (t.ack && !t.last && in.main_stat.ckpt_valid && in.main_stat.ckpt_last && out.main_ctrl.ckpt_ready)
        t.last = cycle;
    }

    if (halt_ && !out.main_ctrl.halt) releases.push_back(cycle);
    halt_ = out.main_ctrl.halt;
  }

  Harness& h_;
  std::function<void(uint64_t, const BlockIn&, const BlockOut&)> previous_;
  bool snap_req_ = false;
  bool halt_ = false;
};

// Out of reset with configuration open and the timer off, then in rollback
// mode with the main running when rollback is set, and with RB_LIMIT off when
// unlimited is set
bool start(Check& c, Harness& h, bool rollback, const std::string& label = "", bool unlimited = false) {
  if (!c.expect(h.ok(), label + h.load_error())) return false;
  reset_block(h);
  h.restart_program();
  h.mode = MODE_FAIL_SILENT;
  h.fault_window = false;
  h.rst_req_seen = false;
  h.write_reg(reg::KEY, reg::KEY_OPEN_VALUE);
  h.write_reg(reg::CKPT_TIMER, 0);
  if (unlimited) h.write_reg(reg::RB_LIMIT, 0);
  if (!rollback) return true;
  if (!c.expect(h.set_mode(MODE_ROLLBACK), label + "rollback mode entered")) return false;
  return c.expect(wait_running(h), label + "main half runs");
}

// A checker retire flip in cycle d, so the mismatch is seen in d+2
void mismatch_at(Harness& h, uint64_t d) {
  h.fault_window = true;
  h.plan_fault({d, false, S_RETIRE});
}

// The rollback started by a mismatch in d has released the main and restored it
bool rollback_done(Harness& h, uint64_t d, uint64_t limit = 5000) {
  return h.run_until(limit, [&] {
    return !h.main_restart_cycles.empty() && h.main_restart_cycles.back() > d && !h.restore_cycles.empty() &&
           h.restore_cycles.back() > d;
  });
}

// A software checkpoint committed since the call, and its cycles
bool software_checkpoint(Harness& h, PortWatch& watch, PortWatch::Checkpoint* served = nullptr) {
  const uint64_t from = h.cycle();
  h.write_reg(reg::CKPT_REQ, FLM_CKPT_REQ_SW);
  const bool done = h.run_until(5000, [&] {
    const PortWatch::Checkpoint* t = watch.requested_from(from);
    return t && t->commit() && t->commit() < h.cycle();
  });
  if (done && served) *served = *watch.requested_from(from);
  return done;
}

// SECOND SOFTWARE REQUEST
// Two software requests, the second one gap cycles after the first write, for
// every gap up to gaps. The outcome is decided by where the second trigger
// arrives against the snap_ack and the commit of the first one's checkpoint.
struct SweepCounts {
  int before_ack = 0, inside = 0, at_ack = 0, after_ack = 0, after_commit = 0;
};

void second_request_sweep(Check& c, Harness& h, PortWatch& watch, const std::string& label, uint64_t gaps,
                          SweepCounts& counts) {
  const uint64_t settle = 600;  // several checkpoint lengths
  for (uint64_t gap = 0; gap <= gaps; gap++) {
    const uint64_t first_access = h.cycle() + 1;
    h.write_reg(reg::CKPT_REQ, FLM_CKPT_REQ_SW);
    h.run(gap);
    const uint64_t second_access = h.cycle() + 1;
    h.write_reg(reg::CKPT_REQ, FLM_CKPT_REQ_SW);
    h.run_until(5000, [&] {
      const PortWatch::Checkpoint* t = watch.requested_from(first_access);
      return t && t->commit() && t->commit() < h.cycle();
    });
    h.run(settle);
    const PortWatch::Checkpoint* first = watch.requested_from(first_access);
    if (!c.expect(first && first->commit(), label + "gap " + num(gap) + ": first request never committed")) break;
    const PortWatch::Checkpoint served = *first;
    size_t more = 0;
    for (const PortWatch::Checkpoint& t : watch.checkpoints) more += t.request > served.request;
    const PortWatch::Checkpoint* next = watch.requested_from(served.request + 1);
    // A write takes effect at the end of its access phase, so its trigger arrives in the next cycle.
    const uint64_t arrival = second_access + 1;
    const std::string when = label + "second request arriving in " +
                             (arrival >= served.ack ? "snap_ack+" + num(arrival - served.ack)
                                                    : "snap_ack-" + num(served.ack - arrival)) +
                             " (snap_req in snap_ack-" + num(served.ack - served.request) + ")";
    if (arrival < served.ack) {
      counts.before_ack++;
      counts.inside += arrival > served.request;
      c.expect(more == 0, when + ": " + num(more) + " further checkpoints, expected none (served by the first)");
    } else if (arrival == served.ack) {
      // The snap_ack cycle itself is neither before nor after it, so either outcome is accepted.
      counts.at_ack++;
      c.expect(more <= 1 && (!next || next->request > served.commit()),
               when + ": " + num(more) + " further checkpoints, expected none or one after the commit");
    } else {
      arrival > served.commit() ? counts.after_commit++ : counts.after_ack++;
      c.expect(more == 1, when + ": " + num(more) + " further checkpoints, expected exactly one");
      if (next && arrival <= served.commit())
        c.expect(next->request > served.commit(), when + ": the next checkpoint was requested in commit-" +
                                                      num(served.commit() - next->request) + ", before the commit");
    }
  }
}

}  // namespace

// CORRECTED LOG ENTRIES IN THE REPLAY
MeetResult replay_corrected(const HarnessOptions& options) {
  Check c;
  Harness h(options);
  PortWatch watch(h);
  RamView log;
  const bool attached = attach_log_ram(log);
  if (!c.expect(attached, "log RAM u_log.u_ram.mem reachable") || !start(c, h, true)) return c.result;

  // a commit, then REPLAYED stores of its interval
  PortWatch::Checkpoint committed;
  if (!c.expect(software_checkpoint(h, watch, &committed), "software checkpoint committed")) {
    c.take(h.errors);
    return c.result;
  }
  h.write_reg(reg::CNT_CORRECTED, 0);
  h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);
  h.run_until(5000, [&] { return watch.stores_between(committed.ack, h.cycle()) >= REPLAYED; });
  const uint64_t d = h.cycle();
  const uint64_t s = d + FAULT_SEEN;
  c.expect(watch.checkpoints.size() > 0 && watch.checkpoints.back().request == committed.request,
           "a checkpoint started before the mismatch (stimulus)");

  // one flipped bit in every log word once the halves are in reset, after the
  // last append and before the first replay read
  uint64_t flipped = 0;
  watch.on_cycle = [&](uint64_t cycle, const BlockOut& out) {
    if (flipped || cycle <= s || out.main_rst_n) return;
    for (int i = 0; i < LOG_WORDS; i++) log.flip(i, (i * 37) % LOG_WORD_BITS);
    flipped = cycle;
  };
  mismatch_at(h, d);
  const bool restarted = rollback_done(h, d);
  h.fault_window = false;
  watch.on_cycle = nullptr;
  const size_t live = watch.stores_between(committed.ack, s);
  c.expect(flipped == s + 8, "log words flipped in " + num(flipped) + ", the half resets were expected in S+8 (" +
                                 num(s + 8) + ")");
  c.expect(restarted, "main never restarted after the rollback");

  // TCM and state against the model at the restart, by the harness
  c.expect(h.commits.size() > 0 && h.main_restart_cycles.size() > 0, "restored checkpoint known to the harness");
  uint64_t first_edge = 0;
  for (uint64_t e : h.err_edges)
    if (e > d && !first_edge) first_edge = e;
  c.expect(first_edge == d + PIN_LATENCY, "first err_o edge at D+" + num(first_edge - d));
  if (restarted && first_edge)
    c.expect(h.main_restart_cycles.back() - first_edge <= ROLLBACK_LIMIT,
             "rollback took " + num(h.main_restart_cycles.back() - first_edge) + " cycles");

  h.run(200);
  const uint32_t corrected = h.read_reg(reg::CNT_CORRECTED) & FLM_COUNT_MASK;
  c.expect(corrected == live, "CNT_CORRECTED reads " + num(corrected) + " after replaying " + num(live) +
                                  " corrected entries");
  const uint32_t irq = h.read_reg(reg::IRQ_STATUS);
  c.expect(irq & FLM_IRQ_CORRECTED, "IRQ_CORRECTED not set by the corrected entries");
  c.expect(irq & FLM_IRQ_RB_DONE, "IRQ_RB_DONE not set");
  c.expect(!(irq & FLM_IRQ_FATAL) && !h.rst_req(), "corrected entries made the rollback fatal");
  std::printf("  %zu live entries at S (%" PRIu64 "), log flipped in %" PRIu64 ", CNT_CORRECTED %u\n", live, s,
              flipped, corrected);

  // the log is used again after the flips
  h.run(3000);
  c.expect(!h.rst_req(), "fatal fault after the rollback");
  c.take(h.errors);
  c.result.detail = num(live) + " corrected entries replayed, CNT_CORRECTED " + num(corrected);
  return c.result;
}

// MODE WRITE DURING A ROLLBACK
// Two rounds, each a mismatch in rollback mode and a MODE write of fail-silent
// while the rollback runs. The change is served by a checkpoint after the
// release. The first round samples MODE in even cycles from the commit and the
// second in odd ones, because a read takes two cycles.
MeetResult mode_write_in_rollback(const HarnessOptions& options) {
  Check c;
  Harness h(options);
  PortWatch watch(h);
  if (!start(c, h, false)) return c.result;

  std::string detail;
  for (int round = 0; round < 2; round++) {
    const std::string name = "round " + num(uint64_t(round)) + ": ";
    c.expect(h.set_mode(MODE_ROLLBACK), name + "rollback mode entered");
    c.expect(wait_running(h), name + "main half runs");
    if (!c.expect(software_checkpoint(h, watch), name + "software checkpoint committed")) break;
    h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);
    h.run(100);

    // the write in the replay, or with its access phase in S
    const uint64_t d = h.cycle() + 4;
    const uint64_t s = d + FAULT_SEEN;
    mismatch_at(h, d);
    if (round == 0) h.run_until(200, [&] { return h.main_in_reset(); });
    h.run(round == 0 ? 20 : s - 1 - h.cycle());
    const uint64_t access = h.cycle() + 1;
    c.expect(!h.write_reg(reg::MODE, MODE_FAIL_SILENT), name + "MODE write refused");

    // pending from A+2: read set up in A+1 in the first round and in A+2 in the second
    h.run(uint64_t(round));
    const uint64_t setup = h.cycle();
    const uint32_t mode = h.read_reg(reg::MODE);
    const uint32_t status = h.read_reg(reg::STATUS);
    const bool pending = setup >= access + PENDING_SHOWS;
    c.expect((mode & FLM_MODE_MASK) == MODE_ROLLBACK && bool(mode & FLM_MODE_PENDING) == pending,
             name + "MODE read set up in A+" + num(setup - access) + " returns 0x" + hex(mode) +
                 " in the rollback, expected rollback mode" + (pending ? " with the change pending" : ""));
    c.expect((status & FLM_STATUS_RB_ACTIVE) && (status & FLM_STATUS_MODE_PENDING),
             name + "STATUS reads 0x" + hex(status) + " in the rollback");
    c.expect(!(h.read_reg(reg::IRQ_STATUS) & FLM_IRQ_MODE_DONE), name + "IRQ_MODE_DONE set in the rollback");

    // release first, then the mode-change checkpoint with halt
    c.expect(rollback_done(h, d), name + "main never restarted after the rollback");
    h.fault_window = false;
    const uint64_t release = watch.release_after(s);
    const PortWatch::Checkpoint* early = watch.requested_from(s);
    c.expect(!early || early->request >= release,
             name + "snap_req rose in " + num(early ? early->request : 0) + ", before the release in " + num(release));
    // Other checkpoints may come first, and the change must not take effect at them.
    auto mode_change = [&]() -> const PortWatch::Checkpoint* {
      for (const PortWatch::Checkpoint& t : watch.checkpoints)
        if (t.request >= release && t.halt) return &t;
      return nullptr;
    };
    const bool taken = h.run_until(20000, [&] { return mode_change() && mode_change()->last; });
    if (!c.expect(taken, name + "no mode-change checkpoint after the release")) break;
    const PortWatch::Checkpoint change = *mode_change();
    size_t before_change = 0;
    for (const PortWatch::Checkpoint& t : watch.checkpoints) before_change += t.request >= release && t.request < change.request;

    // MODE around the commit, effective from the cycle after it
    const uint64_t commit = change.commit();
    const uint64_t first_setup = commit - 4 + uint64_t(round);
    if (!c.expect(h.cycle() <= first_setup, name + "L seen too late to sample MODE before the commit")) break;
    h.run(first_setup - h.cycle());
    while (h.cycle() <= commit + 5) {
      const uint64_t setup = h.cycle();
      const uint32_t value = h.read_reg(reg::MODE) & FLM_MODE_MASK;
      const uint32_t want = setup > commit ? MODE_FAIL_SILENT : MODE_ROLLBACK;
      c.expect(value == want, name + "MODE read with its setup phase in commit" +
                                  (setup >= commit ? "+" + num(setup - commit) : "-" + num(commit - setup)) +
                                  " shows mode " + num(value) + ", expected " + num(want));
    }
    h.mode = MODE_FAIL_SILENT;
    h.run_until(2000, [&] { return watch.release_after(commit) != 0; });
    c.expect(watch.release_after(commit) > commit, name + "halt never fell after the mode change");
    const uint32_t irq = h.read_reg(reg::IRQ_STATUS);
    c.expect(irq & FLM_IRQ_MODE_DONE, name + "IRQ_MODE_DONE not set by the change");
    const uint32_t after = h.read_reg(reg::MODE);
    c.expect(after == MODE_FAIL_SILENT, name + "MODE reads 0x" + hex(after) + " after the change");
    detail += name + "write in S+" + num(access - s) + ", release S+" + num(release - s) + ", snap_req R+" +
              num(change.request - release) + ", commit R+" + num(commit - release) +
              (before_change ? " after " + num(before_change) + " other checkpoints" : "") + "; ";
    if (!c.result.failures.empty()) break;
  }

  // the new mode is in effect: a mismatch is fatal and starts no rollback
  if (c.result.failures.empty()) {
    h.write_reg(reg::CNT_ROLLBACK, 0);
    c.expect(wait_running(h), "main half runs in fail-silent mode");
    const uint64_t d = h.cycle() + 4;
    mismatch_at(h, d);
    h.run(300);
    const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
    c.expect(h.rst_req() && cause == FLM_CAUSE_MISMATCH,
             "mismatch after the change gave FAULT_CAUSE " + num(cause) + ", expected CAUSE_MISMATCH");
    c.expect((h.read_reg(reg::CNT_ROLLBACK) & FLM_COUNT_MASK) == 0, "a rollback started in fail-silent mode");
    c.expect(watch.release_after(d) == 0, "main released after the fatal mismatch");
  }
  c.take(h.errors);
  c.result.detail = detail;
  return c.result;
}

// REGISTER WRITE AND ITS EVENT
// The access phase of a counter clear or an IRQ_STATUS W1C write is placed from
// three cycles before to two cycles after the event that sets the register (the
// commit cycle, or S of a rollback). The register then holds the events of the
// access cycle and later.
MeetResult clear_meets_event(const HarnessOptions& options) {
  Check c;
  Harness h(options);
  PortWatch watch(h);
  if (!start(c, h, true, "", true)) return c.result;
  c.expect(software_checkpoint(h, watch), "software checkpoint committed");

  struct Target {
    const char* name;
    uint32_t addr, value, mask;
    uint64_t shows;  // an event of cycle t reads from t+shows
    bool rollback;   // set in S of a rollback, else in the commit cycle
  };
  const Target targets[] = {
      {"CNT_COMMIT", reg::CNT_COMMIT, 0, FLM_COUNT_MASK, COUNT_SHOWS, false},
      {"IRQ_COMMIT", reg::IRQ_STATUS, FLM_IRQ_COMMIT, FLM_IRQ_COMMIT, 1, false},
      {"CNT_ROLLBACK", reg::CNT_ROLLBACK, 0, FLM_COUNT_MASK, COUNT_SHOWS, true},
      {"IRQ_RECOVERABLE", reg::IRQ_STATUS, FLM_IRQ_RECOVERABLE, FLM_IRQ_RECOVERABLE, 1, true},
  };
  std::vector<uint64_t> starts;
  auto commits = [&] {
    std::vector<uint64_t> cycles;
    for (const PortWatch::Checkpoint& t : watch.checkpoints)
      if (t.commit()) cycles.push_back(t.commit());
    return cycles;
  };

  // the register read with its setup phase in cycle setup, after a write in access
  auto expected = [](const Target& target, const std::vector<uint64_t>& events, uint64_t access, uint64_t setup) {
    uint32_t count = 0;
    for (uint64_t e : events) count += e >= access && e + target.shows <= setup;
    if (target.mask != FLM_COUNT_MASK) return count ? target.mask : 0u;
    return count;
  };

  int cases = 0;
  for (const Target& target : targets) {
    for (int offset = -3; offset <= 2 && c.result.failures.empty(); offset++) {
      const std::string when = std::string(target.name) + " written with its access phase at event" +
                               (offset < 0 ? "-" : "+") + num(uint64_t(offset < 0 ? -offset : offset));
      uint64_t event = 0;
      uint64_t d = 0;
      if (target.rollback) {
        c.expect(wait_running(h), when + ": main half runs");
        d = h.cycle() + 6;
        event = d + FAULT_SEEN;
        mismatch_at(h, d);
        starts.push_back(event);
      } else {
        const uint64_t from = h.cycle();
        h.write_reg(reg::CKPT_REQ, FLM_CKPT_REQ_SW);
        const bool streamed = h.run_until(5000, [&] {
          const PortWatch::Checkpoint* t = watch.requested_from(from);
          return t && t->last;
        });
        if (!c.expect(streamed, when + ": software checkpoint streamed")) break;
        event = watch.requested_from(from)->commit();
      }
      const uint64_t access = uint64_t(int64_t(event) + offset);
      if (!c.expect(h.cycle() + 1 < access, when + ": event seen too late to place the write (stimulus)")) break;

      h.run(access - 1 - h.cycle());
      h.write_reg(target.addr, target.value);
      const uint32_t first = h.read_reg(target.addr) & target.mask;
      h.run(40);
      const uint64_t setup = h.cycle();
      const uint32_t settled = h.read_reg(target.addr) & target.mask;

      const std::vector<uint64_t> events = target.rollback ? starts : commits();
      const uint32_t want_first = expected(target, events, access, access + 1);
      const uint32_t want_settled = expected(target, events, access, setup);
      c.expect(first == want_first, when + ": the next read returns 0x" + hex(first) + ", expected 0x" + hex(want_first));
      c.expect(settled == want_settled,
               when + ": reads 0x" + hex(settled) + " later, expected 0x" + hex(want_settled));
      std::printf("  %s: 0x%x, then 0x%x\n", when.c_str(), first, settled);
      cases++;
      if (target.rollback) {
        c.expect(rollback_done(h, d), when + ": main never restarted after the rollback");
        h.fault_window = false;
      }
    }
  }
  c.expect(!h.rst_req(), "fatal fault");
  c.take(h.errors);
  c.result.detail = num(uint64_t(cases)) + " writes met by their event";
  return c.result;
}

// TRIGGERS AGAINST A CHECKPOINT
// A second software request at every cycle from before the snap_req of the
// first one's checkpoint to after its commit, software requests during a
// rollback, and a software request in the cycle of a timer trigger. Program
// idle has no stores and no bus traffic, so no other trigger starts a checkpoint.
MeetResult trigger_meets_checkpoint(const HarnessOptions& options, const HarnessOptions& reads) {
  Check c;
  Harness h(options);
  PortWatch watch(h);
  if (!start(c, h, true)) return c.result;

  // checkpoints requested in or after a cycle and before now
  auto requested = [&](uint64_t from) {
    size_t count = 0;
    for (const PortWatch::Checkpoint& t : watch.checkpoints) count += t.request >= from;
    return count;
  };
  // a software request, and the checkpoint that serves it once committed
  auto request = [&](uint64_t& access) -> const PortWatch::Checkpoint* {
    access = h.cycle() + 1;
    h.write_reg(reg::CKPT_REQ, FLM_CKPT_REQ_SW);
    h.run_until(5000, [&] {
      const PortWatch::Checkpoint* t = watch.requested_from(access);
      return t && t->commit() && t->commit() < h.cycle();
    });
    const PortWatch::Checkpoint* t = watch.requested_from(access);
    return t && t->commit() ? t : nullptr;
  };
  const uint64_t settle = 600;  // several checkpoint lengths

  // SECOND REQUEST DURING A CHECKPOINT
  uint64_t access = 0;
  const PortWatch::Checkpoint* measured = request(access);
  if (!c.expect(measured, "software checkpoint committed")) {
    c.take(h.errors);
    return c.result;
  }
  const uint64_t request_delay = measured->request - access;
  SweepCounts counts;
  second_request_sweep(c, h, watch, "", measured->commit() - access + 2, counts);
  {
    // the same with bus reads of 50 to 200 cycles, which put the snap_ack later
    Harness slow(reads);
    PortWatch slow_watch(slow);
    if (slow.ok()) slow.device->set_read_latency(50, 200);
    if (!start(c, slow, true, "slow reads: ")) return c.result;
    slow.run(2000);
    second_request_sweep(c, slow, slow_watch, "slow reads: ", measured->commit() - access + 2, counts);
    c.take(slow.errors, "slow reads: ");
  }
  c.expect(counts.before_ack > 0 && counts.inside > 0 && counts.after_ack > 0 && counts.after_commit > 0,
           "requests arriving before the snap_ack " + num(uint64_t(counts.before_ack)) + " (" + num(uint64_t(counts.inside)) +
               " after snap_req), after it " + num(uint64_t(counts.after_ack)) + ", after the commit " +
               num(uint64_t(counts.after_commit)) + " (stimulus)");

  // REQUEST DURING A ROLLBACK
  // with its access phase in S, and in the half resets
  for (int round = 0; round < 2; round++) {
    const std::string name = round ? "request in S+10: " : "request in S: ";
    c.expect(wait_running(h), name + "main half runs");
    const uint64_t d = h.cycle() + 4;
    const uint64_t s = d + FAULT_SEEN;
    mismatch_at(h, d);
    h.run(s + (round ? 10 : 0) - 1 - h.cycle());
    h.write_reg(reg::CKPT_REQ, FLM_CKPT_REQ_SW);
    c.expect(rollback_done(h, d), name + "main never restarted after the rollback");
    h.fault_window = false;
    const uint64_t release = watch.release_after(s);
    h.run(settle);
    const PortWatch::Checkpoint* early = watch.requested_from(s);
    c.expect(early && early->request >= release,
             name + "checkpoint requested in " + num(early ? early->request : 0) + ", before the release in " +
                 num(release));
    c.expect(requested(s) == 1, name + num(requested(s)) + " checkpoints after the request, expected one after the release");
  }

  // REQUEST AROUND THE TIMER TRIGGER
  // The timer's snap_req comes a fixed time after each commit, and a software
  // request's comes request_delay after its access phase. The ports do not show
  // the cycle in which either trigger reaches the controller, so the software
  // request is swept from two cycles before to two after the timer's. Where the
  // two meet in one cycle, or the later one comes before the snap_ack, one
  // checkpoint serves both. A trigger after that snap_ack starts one more
  // checkpoint after the commit. Either way the timer then counts from the
  // last commit.
  const uint64_t timer = 300;
  h.write_reg(reg::CKPT_TIMER, uint32_t(timer));
  auto next_commit_after = [&](uint64_t cycle) -> uint64_t {
    h.run_until(5000, [&] {
      const PortWatch::Checkpoint* t = watch.requested_from(cycle);
      return t && t->commit() && t->commit() < h.cycle();
    });
    const PortWatch::Checkpoint* t = watch.requested_from(cycle);
    return t ? t->commit() : 0;
  };
  uint64_t commit = next_commit_after(h.cycle());
  const uint64_t second = commit ? next_commit_after(commit + 1) : 0;
  if (!c.expect(commit && second, "timer checkpoints committed")) {
    c.take(h.errors);
    return c.result;
  }
  const uint64_t period = watch.requested_from(commit + 1)->request - commit;
  commit = second;
  int single = 0;
  std::string outcomes;
  for (int offset = -2; offset <= 2; offset++) {
    const std::string name = "software trigger at timer" + std::string(offset < 0 ? "-" : "+") +
                             num(uint64_t(offset < 0 ? -offset : offset)) + ": ";
    const uint64_t software_access = uint64_t(int64_t(commit + period - request_delay) + offset);
    if (!c.expect(h.cycle() + 1 < software_access, name + "too late to place the request (stimulus)")) break;
    h.run(software_access - 1 - h.cycle());
    h.write_reg(reg::CKPT_REQ, FLM_CKPT_REQ_SW);
    const uint64_t served = next_commit_after(commit + 1);
    if (!c.expect(served != 0, name + "no checkpoint")) break;
    uint64_t last = served;
    const uint64_t extra = next_commit_after(served + 1);
    if (!c.expect(extra != 0, name + "no checkpoint after the served one")) break;
    const uint64_t extra_request = watch.requested_from(served + 1)->request;
    if (extra_request - served != period) {
      c.expect(extra_request - served < period, name + "the timer checkpoint came " +
                                                    num(extra_request - served) + " cycles after the commit, expected " +
                                                    num(period));
      const uint64_t timed = next_commit_after(extra + 1);
      c.expect(timed && watch.requested_from(extra + 1)->request - extra == period,
               name + "no timer checkpoint a period after the second commit");
      last = timed ? timed : extra;
    } else {
      single++;
      last = extra;
    }
    outcomes += (outcomes.empty() ? "" : ", ") + num(uint64_t(extra_request - served == period ? 1 : 2));
    commit = last;
  }
  c.expect(single > 0, "no software request in the sweep shared the timer's checkpoint (" + outcomes + ")");
  h.write_reg(reg::CKPT_TIMER, 0);
  c.expect(!h.rst_req(), "fatal fault");
  c.take(h.errors);
  c.result.detail = num(uint64_t(counts.before_ack)) + " requests before the snap_ack (" +
                    num(uint64_t(counts.inside)) + " after snap_req), " + num(uint64_t(counts.at_ack)) + " in it, " +
                    num(uint64_t(counts.after_ack)) + " after it, " + num(uint64_t(counts.after_commit)) +
                    " after the commit, checkpoints per timer trigger " + outcomes;
  return c.result;
}

// MODE WRITE DURING A MODE CHANGE
// A change from rollback to fail-silent mode with a MODE write of split after
// its snap_ack, then a change from split to rollback mode with a MODE write of
// fail-silent after its snap_ack. Each change must reach its own target before
// the later request starts another one.
MeetResult mode_write_in_mode_change(const HarnessOptions& options) {
  Check c;
  Harness h(options);
  PortWatch watch(h);
  if (!start(c, h, false)) return c.result;

  struct Round {
    Mode from, first, second;
  };
  const Round rounds[] = {{MODE_ROLLBACK, MODE_FAIL_SILENT, MODE_SPLIT}, {MODE_SPLIT, MODE_ROLLBACK, MODE_FAIL_SILENT}};
  std::string detail;
  for (const Round& round : rounds) {
    const std::string name = num(uint64_t(round.from)) + " to " + num(uint64_t(round.first)) + ", then " +
                             num(uint64_t(round.second)) + ": ";
    if (!c.expect(h.set_mode(round.from), name + "first mode entered")) break;
    c.expect(wait_running(h), name + "main half runs");
    h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);
    const uint64_t from = h.cycle();
    h.write_reg(reg::MODE, round.first);
    const bool acked = h.run_until(5000, [&] {
      const PortWatch::Checkpoint* t = watch.requested_from(from);
      return t && t->ack;
    });
    if (!c.expect(acked, name + "no mode-change checkpoint")) break;
    c.expect(watch.requested_from(from)->halt, name + "the checkpoint of the change did not raise halt");
    h.run(10);
    const uint64_t second_access = h.cycle() + 1;
    c.expect(!h.write_reg(reg::MODE, round.second), name + "second MODE write refused");

    // effective mode, read back to back until the second change is done
    std::vector<std::pair<uint64_t, uint32_t>> seen;  // setup cycle and effective mode at each change
    uint32_t value = 0;
    const uint64_t limit = h.cycle() + 20000;
    while (h.cycle() < limit) {
      const uint64_t setup = h.cycle();
      value = h.read_reg(reg::MODE);
      const uint32_t effective = value & FLM_MODE_MASK;
      if (seen.empty() || seen.back().second != effective) {
        seen.push_back({setup, effective});
        h.mode = Mode(effective);
      }
      if (effective == uint32_t(round.second) && !(value & FLM_MODE_PENDING)) break;
    }
    const PortWatch::Checkpoint change = *watch.requested_from(from);
    std::string path;
    for (const auto& step : seen) path += (path.empty() ? "" : " ") + num(step.second) + "@" + num(step.first);
    if (change.last) path += ", first change committed in " + num(change.commit());
    const bool order = seen.size() == 3 && seen[0].second == uint32_t(round.from) &&
                       seen[1].second == uint32_t(round.first) && seen[2].second == uint32_t(round.second);
    c.expect(order, name + "effective modes " + path + ", expected the first target before the second");
    c.expect((value & FLM_MODE_MASK) == uint32_t(round.second) && !(value & FLM_MODE_PENDING),
             name + "MODE reads 0x" + hex(value) + " at the end");

    // one mode-change checkpoint for each change, the second after the first is done
    std::vector<PortWatch::Checkpoint> changes;
    for (const PortWatch::Checkpoint& t : watch.checkpoints)
      if (t.request >= from && t.halt) changes.push_back(t);
    c.expect(changes.size() == 2, name + num(changes.size()) + " mode-change checkpoints, expected two");
    if (changes.size() == 2 && order) {
      c.expect(changes[1].request > seen[1].first - 2,
               name + "the second change's snap_req in " + num(changes[1].request) +
                   " came before the first target was effective in " + num(seen[1].first));
    }
    h.run_until(5000, [&] { return !h.pins().main_ctrl.halt; });
    c.expect(wait_running(h), name + "main half runs after the changes");
    detail += name + "second write in snap_ack+" + num(second_access - change.ack) + ", modes " + path + "; ";
  }
  c.expect(!h.rst_req(), "fatal fault");
  c.take(h.errors);
  c.result.detail = detail;
  return c.result;
}

// SEVERAL FATAL CAUSES IN ONE CYCLE
// In fail-silent mode a checker retire flip is placed from one cycle before to
// one after a checker CAN TX flip, whose guardian disagreement and CAN slice
// mismatch are CAUSE_CAN_FAILSILENT. In rollback mode a mismatch after the
// re-arm is placed from one cycle before to one after the FTTI expiry in S+FTTI.
// FAULT_CAUSE takes the first of the order in Fault classes when both come in
// one cycle, and the earlier fault otherwise.
MeetResult fatal_causes_together(const HarnessOptions& options) {
  Check c;
  Harness h(options);
  PortWatch watch(h);
  std::string detail;

  // CAN DISAGREEMENT AND MISMATCH, FAIL-SILENT MODE
  for (int offset = -1; offset <= 1; offset++) {
    const std::string name = "retire flip at CAN flip" + std::string(offset < 0 ? "-1" : offset ? "+1" : "+0") + ": ";
    if (!start(c, h, false, name)) return c.result;
    c.expect(wait_running(h), name + "main half runs");
    const bool armed = h.run_until(20000, [&] {
      return ((h.read_reg(reg::STATUS) & FLM_STATUS_CAN_ARMED_MASK) >> FLM_STATUS_CAN_ARMED_SHIFT) == 0xf;
    });
    if (!c.expect(armed, name + "CAN channels never Armed")) break;
    h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);
    const uint64_t d = h.cycle() + 6;
    const uint64_t retire = uint64_t(int64_t(d) + offset);
    h.fault_window = true;
    h.plan_fault({d, false, S_CAN});
    h.plan_fault({retire, false, S_RETIRE});
    h.run(200);
    const uint64_t first = std::min(d, retire) + FAULT_SEEN;
    const uint32_t want = retire < d ? FLM_CAUSE_MISMATCH : FLM_CAUSE_CAN_FAILSILENT;
    const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
    const uint32_t mismatches = h.read_reg(reg::CNT_MISMATCH) & FLM_COUNT_MASK;
    const uint32_t irq = h.read_reg(reg::IRQ_STATUS);
    c.expect(h.faults.size() == 2, name + num(h.faults.size()) + " flips applied, expected 2");
    c.expect(cause == want, name + "FAULT_CAUSE " + num(cause) + ", expected " + num(want));
    c.expect(h.rst_req() && h.rst_req_rise == first + 1,
             name + "rst_req_o rose in D+" + num(h.rst_req_rise - d) + ", expected D+" + num(first + 1 - d));
    c.expect(mismatches == 1, name + "CNT_MISMATCH " + num(mismatches) + ", expected one event");
    c.expect((irq & FLM_IRQ_FATAL) && (irq & FLM_IRQ_CAN), name + "IRQ_STATUS 0x" + hex(irq));
    detail += name + "cause " + num(cause) + "; ";
    h.faults.clear();
  }

  // MISMATCH AFTER THE RE-ARM AND FTTI EXPIRY
  const uint64_t ftti = 60;
  for (int offset = -1; offset <= 1; offset++) {
    const std::string name = "mismatch at FTTI expiry" + std::string(offset < 0 ? "-1" : offset ? "+1" : "+0") + ": ";
    if (!start(c, h, false, name)) return c.result;
    h.write_reg(reg::FTTI, uint32_t(ftti));
    if (!c.expect(h.set_mode(MODE_ROLLBACK), name + "rollback mode entered") ||
        !c.expect(wait_running(h), name + "main half runs"))
      break;
    const uint64_t d = h.cycle() + 4;
    const uint64_t s = d + FAULT_SEEN;
    const uint64_t expiry = s + ftti;
    const uint64_t second = uint64_t(int64_t(expiry - FAULT_SEEN) + offset);
    mismatch_at(h, d);
    h.plan_fault({second, false, S_RETIRE});
    h.run(second + 200 - h.cycle());
    const uint64_t first = std::min(expiry, second + FAULT_SEEN);
    const uint32_t want = second + FAULT_SEEN <= expiry ? FLM_CAUSE_RB_MISMATCH : FLM_CAUSE_FTTI;
    const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
    c.expect(h.main_rst_rise > s && h.main_rst_rise < second,
             name + "main_rst_no rose in S+" + num(h.main_rst_rise - s) + ", not before the second mismatch in S+" +
                 num(second - s) + " (stimulus)");
    c.expect(watch.release_after(s) == 0, name + "the rollback released the main before the FTTI expiry (stimulus)");
    c.expect(cause == want, name + "FAULT_CAUSE " + num(cause) + ", expected " + num(want));
    c.expect(h.rst_req() && h.rst_req_rise == first + 1,
             name + "rst_req_o rose in S+" + num(h.rst_req_rise - s) + ", expected S+" + num(first + 1 - s));
    detail += name + "cause " + num(cause) + "; ";
    h.faults.clear();
  }
  c.take(h.errors);
  c.result.detail = detail;
  return c.result;
}

// SECOND MISMATCH BEFORE THE RE-ARM
// A second checker flip 1, 5 and 9 cycles after the first, so its D is at most
// S+7 and before the earliest re-arm in S+10. It belongs to the first event:
// no edge of its own, no fatal fault and one count in each counter.
MeetResult mismatch_before_rearm(const HarnessOptions& options) {
  Check c;
  Harness h(options);
  if (!start(c, h, true, "", true)) return c.result;

  std::string detail;
  for (uint64_t gap : {1, 5, 9}) {
    const std::string name = "second flip at D+" + num(gap) + ": ";
    c.expect(wait_running(h), name + "main half runs");
    const uint32_t mismatches = h.read_reg(reg::CNT_MISMATCH) & FLM_COUNT_MASK;
    const uint32_t rollbacks = h.read_reg(reg::CNT_ROLLBACK) & FLM_COUNT_MASK;
    const uint64_t d = h.cycle() + 4;
    mismatch_at(h, d);
    h.plan_fault({d + gap, false, S_RETIRE});
    const bool done = rollback_done(h, d);
    h.fault_window = false;
    c.expect(done && !h.rst_req(), name + "no release, or a reset request");
    // the recoverable pattern of the first event inverts in D+3 and D+11 up to there
    std::string edges;
    bool own = false;
    for (uint64_t e : h.err_edges) {
      if (e <= d || e > d + gap + PIN_LATENCY) continue;
      own |= e != d + PIN_LATENCY && e != d + PIN_LATENCY + RECOVERABLE_HALF_PERIOD;
      edges += " D+" + num(e - d);
    }
    c.expect(!own && !edges.empty(), name + "err_o edges" + edges + ", expected those of the first event alone");
    const uint32_t mismatches_after = h.read_reg(reg::CNT_MISMATCH) & FLM_COUNT_MASK;
    const uint32_t rollbacks_after = h.read_reg(reg::CNT_ROLLBACK) & FLM_COUNT_MASK;
    c.expect(mismatches_after == mismatches + 1 && rollbacks_after == rollbacks + 1,
             name + "CNT_MISMATCH +" + num(mismatches_after - mismatches) + " and CNT_ROLLBACK +" +
                 num(rollbacks_after - rollbacks) + ", expected one event");
    c.expect(h.faults.size() == 2, name + num(h.faults.size()) + " flips applied, expected 2");
    h.faults.clear();
    detail += (detail.empty() ? "" : ", ") + num(gap);
  }
  c.take(h.errors);
  c.result.detail = "second flips at D+" + detail + " joined the first event";
  return c.result;
}

// RESET DURING A ROLLBACK
// rst_ni in the restore of a rollback, with the committed slot from before the
// reset still valid. The block comes back in fail-silent mode, and the next
// rollback restores the checkpoint committed since the reset.
MeetResult reset_in_rollback(const HarnessOptions& options) {
  Check c;
  Harness h(options);
  PortWatch watch(h);
  if (!start(c, h, true)) return c.result;
  if (!c.expect(software_checkpoint(h, watch), "software checkpoint committed")) {
    c.take(h.errors);
    return c.result;
  }

  // rst_ni 20 cycles into the half resets
  h.run(100);
  const uint64_t d = h.cycle() + 4;
  mismatch_at(h, d);
  h.run_until(200, [&] { return h.main_in_reset(); });
  h.run(20);
  c.expect(h.read_reg(reg::STATUS) & FLM_STATUS_RB_ACTIVE, "rollback not under way at the reset (stimulus)");
  if (!start(c, h, false)) return c.result;
  const uint32_t mode = h.read_reg(reg::MODE);
  c.expect(mode == MODE_FAIL_SILENT, "MODE reads 0x" + hex(mode) + " after the reset, expected fail-silent");
  h.run(300);
  const uint32_t status = h.read_reg(reg::STATUS);
  c.expect(!(status & (FLM_STATUS_RB_ACTIVE | FLM_STATUS_FATAL)) &&
               (status & (FLM_STATUS_SLOT0_VALID | FLM_STATUS_SLOT1_VALID)),
           "STATUS reads 0x" + hex(status) + " after the slot check, expected a valid slot and no rollback");

  // the first rollback after the reset restores the mode-change checkpoint
  c.expect(h.set_mode(MODE_ROLLBACK), "rollback mode entered after the reset");
  c.expect(wait_running(h), "main half runs after the reset");
  const size_t commits = h.commits.size();
  h.run(200);
  const uint64_t second = h.cycle() + 4;
  mismatch_at(h, second);
  c.expect(rollback_done(h, second), "main never restarted after the rollback");
  h.fault_window = false;
  c.expect(commits > 0 && h.commits.size() == commits, "no commit recorded since the reset, or one during the rollback");
  h.run(1000);
  c.expect(!h.rst_req(), "fatal fault");
  c.take(h.errors);
  c.result.detail = "restored the checkpoint committed after the reset";
  return c.result;
}
