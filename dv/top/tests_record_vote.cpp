#include "tests_record_vote.h"

#include <cinttypes>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "draw.h"
#include "record_watch.h"

namespace {

using namespace se_record;
using Check = ResultCheck<RecordVoteResult>;

constexpr int SHORT_LATENCY = 20;       // R of read A, answered before the fault
constexpr int LONG_LATENCY = 400;       // R of read A, still on the bus through the rollback
constexpr uint64_t RESYNC_BOUND = 400;  // outvote E to the main's release, 96 words

// ROLLBACK WITH A MODE WRITE
// Bit 5 of retire.pc flipped in the checker, or in the main, whose fault rolls back
// in voting too. The MODE write comes while the halves are in reset.
struct Rollback {
  uint64_t d = 0, s = 0, write = 0, release = 0;
};

bool rollback_with_write(Check& c, Harness& h, RecordWatch& w, bool main, Mode from, Mode target, Rollback& r,
                         const std::function<void()>& in_reset = nullptr) {
  h.fault_window = true;
  const bool injected = flip_retire_pc(h, main ? HALF_MAIN : HALF_CHECKER, h.cycle(), 10);
  if (!c.expect(injected, "the planned fault was not injected")) return false;
  r.d = h.faults.back().diverge_cycle;
  r.s = r.d + SEEN;
  if (!wait_reset(c, h, r.d)) return false;

  r.write = h.cycle() + 1;
  c.expect(!h.write_reg(reg::MODE, target), "MODE write refused");
  if (in_reset) in_reset();
  h.run_until(4, [&] { return h.cycle() >= r.write + PENDING_SHOWS; });
  const uint32_t mode = h.read_reg(reg::MODE);
  c.expect((mode & FLM_MODE_MASK) == from && (mode & FLM_MODE_PENDING),
           "MODE reads 0x" + hex(mode) + " in the rollback, expected mode " + num(from) + " with the change pending");

  r.release = wait_release(c, h, w, r.d, r.s);
  return r.release != 0;
}

// EXIT FROM VOTING
// The change's snap_req rises in h+3, and thd_rst_no must fall in C+1 with the new mode
void follow_exit(Check& c, Harness& h, RecordWatch& w, Mode target, uint64_t from, uint64_t answer, Change& e) {
  Checkpoint k;
  if (!stream_change(c, h, w, from, k, e)) return;
  c.expect(k.halt, "halt did not rise with the snap_req of " + num(k.request) + ", not a mode-change checkpoint");
  c.expect(k.request == answer + 3, "snap_req of the change rose in " + num(k.request) + ", expected h+3 = " +
                                        num(answer + 3) + " after the main took the re-run answer");
  if (!read_mode_through(c, h, MODE_VOTING, target, e)) return;
  for (uint64_t f : h.thd_rst_falls)
    if (f > k.ack && !e.fall) e.fall = f;
  c.expect(e.fall == e.commit + 1, "thd_rst_no fell in " + num(e.fall) + ", the first cycle of " + mode_name(target) +
                                       " is C+1 = " + num(e.commit + 1));

  // the exit completes, and the halves run in the new mode
  const uint32_t irq = h.read_reg(reg::IRQ_STATUS);
  c.expect(irq & FLM_IRQ_MODE_DONE, "IRQ_MODE_DONE not set by the change");
  c.expect(h.read_reg(reg::MODE) == uint32_t(target), "MODE does not read " + num(target) + " after the change");
  const uint64_t retired = h.main_retired, third = h.thd_run_cycles;
  h.run(1000);
  c.expect(h.main_retired > retired + 100, "the main does not run after the change");
  c.expect(h.thd_run_cycles == third, "thd_rst_no high after the exit");
}

}  // namespace

// ENTRY INTO VOTING
RecordVoteResult se_record_vote_entry(const HarnessOptions& options) {
  Check c;
  Harness h(options);
  if (!c.expect(h.ok(), h.load_error())) return c.result;
  ReadA a;
  if (!find_read(c, h, a)) return c.result;
  RecordWatch w(h);
  if (!bring_up(c, h, MODE_ROLLBACK, SHORT_LATENCY)) return c.result;
  if (!run_read(c, h, w, a, true)) {
    c.take(h.errors);
    return c.result;
  }

  Rollback r;
  if (!rollback_with_write(c, h, w, false, MODE_ROLLBACK, MODE_VOTING, r)) {
    c.take(h.errors);
    return c.result;
  }

  // The entry does not wait for the record. Its snapshot comes before the re-run read,
  // so the record answers that read after the entry's release.
  const bool answered = h.run_until(CHANGE_LIMIT, [&] { return h.rst_req() || !w.answers(r.release).empty(); });
  if (!c.expect(answered && !w.answers(r.release).empty(), "the re-run read was never answered")) {
    c.take(h.errors);
    return c.result;
  }
  const uint64_t answer = w.answers(r.release).front().cycle;
  const Checkpoint entry = w.requested_from(r.release) ? *w.requested_from(r.release) : Checkpoint{};
  uint64_t entry_release = 0;
  if (c.expect(entry.commit() != 0, "no checkpoint committed after the release in " + num(r.release))) {
    c.expect(entry.halt, "halt did not rise with the snap_req of " + num(entry.request));
    c.expect(entry.request == r.release + 2 && entry.request < answer,
             "the entry's snap_req rose in " + num(entry.request) + ", expected H+2 = " + num(r.release + 2) +
                 ", before the re-run answer in h = " + num(answer));
    entry_release = w.release_after(entry.commit());
    const TimedAr* rerun = w.taken(a.addr, r.release);
    c.expect(rerun && entry_release && rerun->cycle > entry_release,
             "the re-run read was accepted in " + num(rerun ? rerun->cycle : 0) + ", the entry released the main in " +
                 num(entry_release));
    c.expect(!h.main_restored.empty() && h.main_restored.back()[STATE_INDEX] == a.index,
             "the entry restored index " + num(h.main_restored.empty() ? 0 : h.main_restored.back()[STATE_INDEX]) +
                 ", expected read A's " + num(a.index));
  }

  // the entry completes
  uint32_t mode = 0;
  h.run_until(CHANGE_LIMIT, [&] {
    mode = h.read_reg(reg::MODE);
    return h.rst_req() || mode == MODE_VOTING;
  });
  if (c.expect(mode == MODE_VOTING, "MODE reads 0x" + hex(mode) + ", voting never became effective"))
    h.mode = MODE_VOTING;
  c.expect(h.read_reg(reg::IRQ_STATUS) & FLM_IRQ_MODE_DONE, "IRQ_MODE_DONE not set by the entry");
  const uint64_t third = h.thd_retired;
  h.run(2000);
  c.expect(h.thd_retired > third + 100, "the third half does not run after the entry");

  expect_once(c, h, w, a, r.release, "after the rollback");
  expect_mask(c, h, r.s + 1, answer);
  expect_no_fault(c, h);
  c.expect(counter(h, reg::CNT_ROLLBACK) == 1, "CNT_ROLLBACK is not 1");
  c.take(h.errors);
  c.result.detail = "A taken " + num(a.taken) + ", D " + num(r.d) + ", MODE write " + num(r.write) + ", release " +
                    num(r.release) + ", entry snap_req " + num(entry.request) + ", entry release " +
                    num(entry_release) + ", re-run answer " + num(answer);
  return c.result;
}

// EXIT FROM VOTING
// The main holds r_ready low for the re-run answer, so the change waits long enough
// to read MODE and to tell h from a fixed delay after the release.
RecordVoteResult se_record_vote_exit(const HarnessOptions& options) {
  Check c;
  SeedDraw draw(options.seed, 61);
  const uint64_t hold = draw.value(40, 20, 120);
  std::string detail = "r_ready held " + num(hold) + " cycles";
  for (Mode target : {MODE_FAIL_SILENT, MODE_SPLIT}) {
    c.prefix = std::string(mode_name(target)) + ": ";
    Harness h(options);
    if (!c.expect(h.ok(), h.load_error())) return c.result;
    ReadA a;
    if (!find_read(c, h, a)) return c.result;
    RecordWatch w(h);
    if (!bring_up(c, h, MODE_VOTING, SHORT_LATENCY) || !run_read(c, h, w, a, true)) {
      c.take(h.errors);
      continue;
    }

    Rollback r;
    if (!rollback_with_write(c, h, w, true, MODE_VOTING, target, r, [&] { w.hold_r_ready(h.cycle(), true); })) {
      c.take(h.errors);
      continue;
    }

    // the re-run answer shown, MODE read while it waits, then taken
    const uint64_t answer = show_held_answer(c, h, w, r.release, hold, MODE_VOTING)
                                ? take_held_answer(c, h, w, r.release, hold)
                                : 0;
    if (!answer) {
      c.take(h.errors);
      continue;
    }

    Change e;
    follow_exit(c, h, w, target, r.release, answer, e);
    expect_once(c, h, w, a, r.release, "after the rollback");
    expect_mask(c, h, r.s + 1, answer);
    expect_no_fault(c, h);
    c.take(h.errors);
    detail += std::string("; ") + mode_name(target) + ": release " + num(r.release) + ", h " + num(answer) +
              ", snap_req " + against(e.request, answer, "h") + ", commit " + num(e.commit) +
              ", thd_rst_no fell " + num(e.fall);
  }
  c.prefix.clear();
  c.result.detail = detail;
  return c.result;
}

// OUTVOTE WHILE THE CHANGE WAITS
// Read A is still on the bus through the rollback, so the re-run read waits at the
// port for the record to fill. The outvote comes gap cycles before the bus answer is
// due, so the answer arrives before the resynchronization commits and its half
// resets have no read to wait for.
RecordVoteResult se_record_outvote_wait(const HarnessOptions& options) {
  Check c;
  SeedDraw draw(options.seed, 62);
  const bool third = draw.flip();
  const uint64_t gap = draw.value(40, 20, 80);
  const Half odd = third ? HALF_THIRD : HALF_CHECKER;
  Harness h(options);
  if (!c.expect(h.ok(), h.load_error())) return c.result;
  ReadA a;
  if (!find_read(c, h, a)) return c.result;
  RecordWatch w(h);
  if (!bring_up(c, h, MODE_VOTING, LONG_LATENCY) || !run_read(c, h, w, a, false)) {
    c.take(h.errors);
    return c.result;
  }
  const uint64_t bus_taken = w.bus_taken.back().cycle;
  const uint64_t due = bus_taken + LONG_LATENCY;

  Rollback r;
  if (!rollback_with_write(c, h, w, true, MODE_VOTING, MODE_FAIL_SILENT, r)) {
    c.take(h.errors);
    return c.result;
  }
  expect_pending(c, h, MODE_VOTING, "after the release, with the re-run read at the port");

  // OUTVOTE
  const uint64_t at = due - gap;
  if (!c.expect(at > h.cycle() && RecordWatch::first_from(w.bus_r, r.s) == 0,
                "stimulus: the outvote in " + num(at) + " comes after the bus answer or before " + num(h.cycle()))) {
    c.take(h.errors);
    return c.result;
  }
  h.run(at - h.cycle());

  // Without the wait the change commits before the re-run read, and the outvote would
  // then fall in fail-silent mode, so the case ends here with the device's count.
  const uint64_t early = w.requested_from(r.release) ? w.requested_from(r.release)->request : 0;
  const bool waits = c.expect(!early, "snap_req rose in " + num(early) + " after the release in " + num(r.release) +
                                          ", while the re-run read waited for its record");
  if (!waits || !c.expect(w.taken(a.addr, r.release) == nullptr, "the re-run read was accepted before the outvote")) {
    h.run_until(CHANGE_LIMIT, [&] { return h.rst_req() || !w.answers(r.release).empty(); });
    h.run(500);
    expect_once(c, h, w, a, r.release, "after the rollback");
    c.take(h.errors);
    c.result.detail = "release " + num(r.release) + ", change snap_req " + num(early) + ", no outvote";
    return c.result;
  }
  if (!c.expect(flip_retire_pc(h, odd, h.cycle(), 10), "the outvote's flip was not injected")) {
    c.take(h.errors);
    return c.result;
  }
  const uint64_t d = h.faults.back().diverge_cycle;
  const uint64_t e = d + SEEN;
  h.run_until(10, [&] { return h.cycle() > d + PIN_LATENCY; });
  c.expect(err_edge_in(h, d + PIN_LATENCY), "no err_o edge in D+3 = " + num(d + PIN_LATENCY) + " for the outvote");
  const size_t restores = h.restore_cycles.size(), chk_restores = h.chk_restore_cycles.size();
  const size_t thd_restores = h.thd_restore_cycles.size();
  expect_pending(c, h, MODE_VOTING, "in the resynchronization");

  // RESYNCHRONIZATION
  const bool resynced = h.run_until(3000, [&] {
    const Checkpoint* k = w.requested_from(e);
    return h.rst_req() || (k && k->commit() && w.release_after(k->commit()));
  });
  const Checkpoint resync = w.requested_from(e) ? *w.requested_from(e) : Checkpoint{};
  if (!c.expect(resynced && resync.commit(), "no resynchronization after the outvote in " + num(e))) {
    c.take(h.errors);
    return c.result;
  }
  const uint64_t resync_release = w.release_after(resync.commit());
  const uint64_t halt_rise = RecordWatch::first_from(w.halt_rises, e);
  c.expect(resync.request == e + 4 && halt_rise == e + 4,
           "snap_req rose in " + num(resync.request) + " and halt in " + num(halt_rise) +
               " after the outvote, expected E+4 = " + num(e + 4) + " with the change waiting");
  c.expect(resync_release - e <= RESYNC_BOUND, "the resynchronization released the main " +
                                                   num(resync_release - e) + " cycles after the outvote in " +
                                                   num(e) + ", bound " + num(RESYNC_BOUND));
  c.expect(h.restore_cycles.size() > restores && h.chk_restore_cycles.size() > chk_restores &&
               h.thd_restore_cycles.size() > thd_restores,
           "the resynchronization did not restore all three halves");
  const uint64_t filled = RecordWatch::first_from(w.bus_r, r.s);
  c.expect(filled && filled < resync.commit(), "stimulus: the bus answered read A in " + num(filled) +
                                                    ", not before the resynchronization committed in " +
                                                    num(resync.commit()));
  std::printf("  outvote of the %s half in %" PRIu64 ", resynchronization released the main %" PRIu64
              " cycles later (bound %" PRIu64 ")\n",
              HALF_NAMES[odd], e, resync_release - e, RESYNC_BOUND);

  // THE RE-RUN READ AND THE CHANGE
  const bool answered = h.run_until(2000, [&] { return h.rst_req() || !w.answers(r.release).empty(); });
  if (!c.expect(answered && !w.answers(r.release).empty(), "the re-run read was never answered")) {
    c.take(h.errors);
    return c.result;
  }
  const uint64_t answer = w.answers(r.release).front().cycle;
  c.expect(answer > resync_release, "the re-run read was answered in " + num(answer) +
                                        ", before the resynchronization released the main in " +
                                        num(resync_release));
  Change exit;
  follow_exit(c, h, w, MODE_FAIL_SILENT, resync.request + 1, answer, exit);
  expect_once(c, h, w, a, r.release, "after the rollback");
  expect_mask(c, h, r.s + 1, answer);
  expect_no_fault(c, h);
  c.expect(counter(h, FLM_REG_CNT_VOTED) == 1, "CNT_VOTED is not 1");
  c.expect(counter(h, reg::CNT_ROLLBACK) == 1, "CNT_ROLLBACK is not 1");
  c.take(h.errors);
  c.result.detail = std::string(HALF_NAMES[odd]) + " outvoted " + num(gap) + " cycles before the bus answer, E " +
                    num(e) + ", resynchronization " + num(resync_release - e) + " cycles, h " + num(answer) +
                    ", change snap_req " + against(exit.request, answer, "h") +
                    ", thd_rst_no fell " + num(exit.fall);
  return c.result;
}
