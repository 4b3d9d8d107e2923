#include "tests_record_review.h"

#include <algorithm>
#include <string>
#include <vector>

#include "draw.h"
#include "record_watch.h"

namespace {

using namespace se_record;
using Check = ResultCheck<RecordReviewResult>;

constexpr int READ_LATENCY = 20;
constexpr uint64_t LAST_ABANDONING = 5;     // a mismatch with D up to L+5 abandons the checkpoint
constexpr uint64_t WRITE_TO_REQUEST = 3;    // snap_req in A+3 for a MODE write, P+3 for CKPT_REQ
constexpr uint64_t RELEASE_TO_REQUEST = 2;  // snap_req in H+2 with no record pending
constexpr uint64_t ANSWER_TO_REQUEST = 3;   // snap_req in h+3 after the wait

// CHECKER FLIP
// Bit 5 of the checker's retire.pc, driven in cycle d
bool flip_checker(Check& c, Harness& h, uint64_t d, uint64_t& seen) {
  const bool injected = flip_retire_pc(h, HALF_CHECKER, d, d + 4 - std::min(d, h.cycle()));
  if (!c.expect(injected, "the planned flip was not injected")) return false;
  seen = h.faults.back().diverge_cycle;
  return c.expect(seen == d, "stimulus: the flip diverged in " + num(seen) + ", planned for " + num(d));
}

// THE MODE CHANGE
// The change's snap_req and halt must rise in want
void follow_change(Check& c, Harness& h, RecordWatch& w, Mode target, uint64_t from, uint64_t want,
                   const std::string& want_name, Change& change) {
  Checkpoint k;
  if (!stream_change(c, h, w, from, k, change)) return;
  const uint64_t halt_rise = RecordWatch::first_from(w.halt_rises, from);
  c.expect(k.request == want && k.halt && halt_rise == want,
           "the change's snap_req rose in " + num(k.request) + " and halt in " + num(halt_rise) + ", expected " +
               want_name + " = " + num(want) + " for both");
  if (!read_mode_through(c, h, MODE_ROLLBACK, target, change)) return;

  c.expect(h.read_reg(reg::IRQ_STATUS) & FLM_IRQ_MODE_DONE, "IRQ_MODE_DONE not set by the change");
  const uint32_t mode = h.read_reg(reg::MODE);
  c.expect(mode == uint32_t(target), "MODE reads 0x" + hex(mode) + " after the change, expected " + num(target));
  const uint64_t retired = h.main_retired;
  h.run(1000);
  c.expect(h.main_retired > retired + 100, "the main does not run after the change");
}

}  // namespace

// CHANGE ABANDONED BY A ROLLBACK
// The MODE write finds no mask, so the change's checkpoint starts at once and its
// snap_ack follows read A. The checker's flip lands offset cycles after that snap_ack,
// well before L+5, and the main then holds r_ready low for the re-run answer so that
// the wait for h can be read at the registers.
RecordReviewResult se_record_change_abandoned(const HarnessOptions& options) {
  Check c;
  SeedDraw draw(options.seed, 71);
  const uint64_t offset = draw.value(12, 1, 60);
  const uint64_t hold = draw.value(40, 20, 120);
  std::string detail = "flip " + num(offset) + " cycles after snap_ack, r_ready held " + num(hold) + " cycles";
  for (Mode target : {MODE_FAIL_SILENT, MODE_SPLIT}) {
    c.prefix = std::string(mode_name(target)) + ": ";
    Harness h(options);
    if (!c.expect(h.ok(), h.load_error())) return c.result;
    ReadA a;
    if (!find_read(c, h, a)) return c.result;
    RecordWatch w(h);
    if (!bring_up(c, h, MODE_ROLLBACK, READ_LATENCY) || !run_read(c, h, w, a, true)) {
      c.take(h.errors);
      continue;
    }
    h.run(20);

    // MODE WRITE WITH NOTHING TO WAIT FOR
    const uint32_t commits = counter(h, reg::CNT_COMMIT);
    const uint32_t torn = counter(h, reg::CNT_TORN);
    const uint64_t write = h.cycle() + 1;
    c.expect(!h.write_reg(reg::MODE, target), "MODE write refused");
    const bool acked = h.run_until(2000, [&] {
      const Checkpoint* k = w.requested_from(write);
      return h.rst_req() || (k && k->ack);
    });
    const Checkpoint* found = w.requested_from(write);
    if (!c.expect(acked && found && found->ack, "the change's checkpoint got no snap_ack")) {
      c.take(h.errors);
      continue;
    }
    const Checkpoint first = *found;
    const uint64_t first_halt = RecordWatch::first_from(w.halt_rises, write);
    c.expect(first.request == write + WRITE_TO_REQUEST && first.halt && first_halt == first.request,
             "the change's snap_req rose in " + num(first.request) + " and halt in " + num(first_halt) +
                 ", expected A+3 = " + num(write + WRITE_TO_REQUEST) + " for both");
    c.expect(first.ack > a.taken, "the change's snap_ack in " + num(first.ack) + " does not follow read A");

    // ROLLBACK BEFORE THE CHANGE'S COMMIT
    h.fault_window = true;
    uint64_t d = 0;
    if (!flip_checker(c, h, first.ack + offset, d)) {
      c.take(h.errors);
      continue;
    }
    const uint64_t s = d + SEEN;
    if (!wait_reset(c, h, d)) {
      c.take(h.errors);
      continue;
    }
    const Checkpoint abandoned = *w.requested_from(write);
    c.expect(!abandoned.last || d <= abandoned.last + LAST_ABANDONING,
             "stimulus: D = " + num(d) + " is after L+5 of the change's checkpoint (L = " + num(abandoned.last) + ")");
    w.hold_r_ready(h.cycle(), true);
    expect_pending(c, h, MODE_ROLLBACK, "in the rollback");

    const uint64_t release = wait_release(c, h, w, d, s);
    if (!release) {
      c.take(h.errors);
      continue;
    }
    c.expect(counter(h, reg::CNT_COMMIT) == commits, "the change's checkpoint committed before S = " + num(s));
    c.expect(counter(h, reg::CNT_TORN) == torn + 1,
             "CNT_TORN moved by " + num(counter(h, reg::CNT_TORN) - torn) + ", expected 1 for the abandoned slot");

    // THE WAIT FOR h
    if (!show_held_answer(c, h, w, release, hold, MODE_ROLLBACK)) {
      c.take(h.errors);
      continue;
    }
    c.expect(!(h.read_reg(reg::IRQ_STATUS) & FLM_IRQ_MODE_DONE), "IRQ_MODE_DONE set while the change waits");
    const uint64_t answer = take_held_answer(c, h, w, release, hold);
    if (!answer) {
      c.take(h.errors);
      continue;
    }

    // THE CHANGE AND THE RECORD
    Change change;
    follow_change(c, h, w, target, release, answer + ANSWER_TO_REQUEST, "h+3", change);
    const TimedAr* rerun = w.taken(a.addr, release);
    c.expect(rerun && rerun->cycle < answer, "the re-run read was not accepted before its answer in h = " +
                                                 num(answer));
    expect_once(c, h, w, a, release, "after the release");
    expect_mask(c, h, s + 1, answer);
    expect_no_fault(c, h);
    c.expect(counter(h, reg::CNT_ROLLBACK) == 1, "CNT_ROLLBACK is not 1");
    c.take(h.errors);
    detail += std::string("; ") + mode_name(target) + ": A taken " + num(a.taken) + ", MODE write " + num(write) +
              ", snap_ack " + num(first.ack) + ", D " + num(d) + ", release " + num(release) + ", h " + num(answer) +
              ", snap_req " + against(change.request, answer, "h") + ", commit " + num(change.commit);
  }
  c.prefix.clear();
  c.result.detail = detail;
  return c.result;
}

// COMMIT IN THE ROLLBACK START
// CKPT_REQ is written gap cycles after read A's answer. The checker's flip is placed
// in D = L+6, so S = D+2 is the commit cycle L+8, and the commit stands.
RecordReviewResult se_record_commit_in_start(const HarnessOptions& options) {
  Check c;
  SeedDraw draw(options.seed, 72);
  const uint64_t gap = draw.value(20, 1, 200);
  Harness h(options);
  if (!c.expect(h.ok(), h.load_error())) return c.result;
  ReadA a;
  if (!find_read(c, h, a)) return c.result;
  RecordWatch w(h);
  if (!bring_up(c, h, MODE_ROLLBACK, READ_LATENCY) || !run_read(c, h, w, a, true)) {
    c.take(h.errors);
    return c.result;
  }
  h.run(gap);

  // CHECKPOINT AFTER READ A
  const uint32_t commits = counter(h, reg::CNT_COMMIT);
  const uint32_t torn = counter(h, reg::CNT_TORN);
  const uint64_t request = h.cycle() + 1;
  c.expect(!h.write_reg(reg::CKPT_REQ, 1), "CKPT_REQ write refused");
  const bool streamed = h.run_until(2000, [&] {
    const Checkpoint* k = w.requested_from(request);
    return h.rst_req() || (k && k->last);
  });
  const Checkpoint* found = w.requested_from(request);
  if (!c.expect(streamed && found && found->last, "the checkpoint of CKPT_REQ did not stream")) {
    c.take(h.errors);
    return c.result;
  }
  const Checkpoint k = *found;
  c.expect(k.request == request + WRITE_TO_REQUEST && !k.halt,
           "snap_req of CKPT_REQ rose in " + num(k.request) + ", expected P+3 = " + num(request + WRITE_TO_REQUEST));
  c.expect(k.ack > a.taken, "the snap_ack in " + num(k.ack) + " does not follow read A's acceptance");
  const uint64_t commit = k.commit();

  // ROLLBACK STARTING IN THE COMMIT CYCLE
  h.fault_window = true;
  uint64_t d = 0;
  if (!flip_checker(c, h, commit - SEEN, d)) {
    c.take(h.errors);
    return c.result;
  }
  const uint64_t s = d + SEEN;
  if (!wait_reset(c, h, d)) {
    c.take(h.errors);
    return c.result;
  }
  const uint64_t write = h.cycle() + 1;
  c.expect(!h.write_reg(reg::MODE, MODE_FAIL_SILENT), "MODE write refused");
  h.run_until(4, [&] { return h.cycle() >= write + PENDING_SHOWS; });
  expect_pending(c, h, MODE_ROLLBACK, "in the rollback");

  const uint64_t release = wait_release(c, h, w, d, s);
  if (!release) {
    c.take(h.errors);
    return c.result;
  }

  // the commit in S stands, and the restore follows read A
  c.expect(counter(h, reg::CNT_COMMIT) == commits + 1,
           "CNT_COMMIT moved by " + num(counter(h, reg::CNT_COMMIT) - commits) + ", expected the commit in S");
  c.expect(counter(h, reg::CNT_TORN) == torn, "CNT_TORN moved by " + num(counter(h, reg::CNT_TORN) - torn) +
                                                  ", expected none for the committed slot");
  const size_t restored = h.main_restored.empty() ? 0 : h.main_restored.back()[STATE_INDEX];
  c.expect(restored > a.index, "the rollback restored index " + num(restored) + ", read A is at " + num(a.index));

  // THE CHANGE DOES NOT WAIT
  Change change;
  follow_change(c, h, w, MODE_FAIL_SILENT, release, release + RELEASE_TO_REQUEST, "H+2", change);
  const TimedAr* again = w.presented(a.addr, s);
  c.expect(!again, "the main presented read A again in " + num(again ? again->cycle : 0));
  c.expect(w.answers(release).empty(), "the main took an R beat after the release");
  expect_device_once(c, h, w, a);
  const uint64_t masked = RecordWatch::first_from(h.irq_masked_cycles, s + 1);
  c.expect(!masked, "main_irq_o forced to 0 in " + num(masked) + ", after S = " + num(s) + " found no record");
  expect_no_fault(c, h);
  c.expect(counter(h, reg::CNT_ROLLBACK) == 1, "CNT_ROLLBACK is not 1");
  c.take(h.errors);
  c.result.detail = "CKPT_REQ " + num(gap) + " cycles after A's answer, A taken " + num(a.taken) + ", snap_ack " +
                    num(k.ack) + ", L " + num(k.last) + ", C = S = " + num(s) + ", MODE write " + num(write) +
                    ", release " + num(release) + ", snap_req " + against(change.request, release, "H");
  return c.result;
}
