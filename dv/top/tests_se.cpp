#include "tests_se.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>

#include "check.h"

namespace {

constexpr int SEEN = 2;        // D to the cycle fault collection sees a mismatch
constexpr int CLEARED = 4;     // a side-effecting read accepted in a is issued only with no mismatch seen up to a+4
constexpr int QUIESCE = 8;     // S to the half resets
constexpr int FATAL_RESET = 2;  // S of a fatal fault to the half resets
constexpr int NEAR = 8;        // cycles before the acceptance in which every field group is upset
constexpr int TARGET_READ = 3;  // side-effecting reads presented after the mode change before the target
constexpr uint32_t CAUSE_NONE = 0;
constexpr uint32_t CAUSE_MISMATCH = 1;
constexpr uint32_t CAUSE_SE_REPLAY = 11;

using Check = ResultCheck<SeResult>;

bool start_mode(Harness& h, Check& c, Mode mode) {
  reset_block(h);
  h.configure_windows();
  bool entered = mode == MODE_FAIL_SILENT || c.expect(h.set_mode(mode), "rollback mode entered");
  uint64_t retired = h.main_retired;
  return c.expect(entered && h.run_until(5000, [&] { return h.main_retired > retired + 10; }), "main half runs");
}

// AR FIELD GROUPS
enum Group { G_ADDRESS, G_ID, G_SHAPE, G_OTHER, NUM_GROUPS };
const char* const GROUP_NAMES[NUM_GROUPS] = {"address", "ID", "size/burst", "lock/cache/prot/qos"};

// One bit of the group, chosen by variant. The address keeps its window and page
// and the read stays single-beat, so the block still treats it as side-effecting.
AxiAx upset_ax(AxiAx a, Group group, uint64_t variant) {
  switch (group) {
    case G_ADDRESS: a.addr ^= 1ull << (3 + variant % 9); break;
    case G_ID: a.id ^= 1ull << (variant % 4); break;
    case G_SHAPE:
      if (variant % 2) a.size ^= 1;
      else a.burst ^= 2;
      break;
    default: {
      int bit = int(variant % 12);
      if (bit == 0) a.lock ^= 1;
      else if (bit < 5) a.cache ^= 1ull << (bit - 1);
      else if (bit < 8) a.prot ^= 1ull << (bit - 5);
      else a.qos ^= 1ull << (bit - 8);
    }
  }
  return a;
}

// PORT TRACE
struct TimedAr {
  uint64_t cycle;
  AxiAx ar;
};

struct Trace {
  std::vector<TimedAr> bus_presented;  // each AR once, in its first cycle on axi_req_o
  std::vector<TimedAr> bus_taken;
  std::vector<TimedAr> main_taken;  // fields as the block saw them
  std::vector<uint64_t> main_r_taken, main_b_taken, ar_ready_cycles;
  std::vector<uint64_t> half_reset_falls, halt_falls;
  bool bus_waiting = false, main_rst_n = false, halt = false;

  void attach(Harness& h) {
    h.cycle_hook = [this](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
      if (out.axi.ar_valid && !bus_waiting) bus_presented.push_back({cycle, out.axi.ar});
      bus_waiting = out.axi.ar_valid && !in.axi_rsp.ar_ready;
      if (out.axi.ar_valid && in.axi_rsp.ar_ready) bus_taken.push_back({cycle, out.axi.ar});
      if (in.main_axi.ar_valid && out.main_axi.ar_ready) main_taken.push_back({cycle, in.main_axi.ar});
      if (out.main_axi.ar_ready) ar_ready_cycles.push_back(cycle);
      if (in.main_axi.r_ready && out.main_axi.r_valid) main_r_taken.push_back(cycle);
      if (in.main_axi.b_ready && out.main_axi.b_valid) main_b_taken.push_back(cycle);
      if (main_rst_n && !out.main_rst_n) half_reset_falls.push_back(cycle);
      main_rst_n = out.main_rst_n;
      if (halt && !out.main_ctrl.halt) halt_falls.push_back(cycle);
      halt = out.main_ctrl.halt;
    };
  }
};

bool presenting_fifo(Harness& h) {
  const AxiReq& m = h.main->outputs().axi;
  return m.ar_valid && in_fifo(m.ar.addr);
}

// The target read of an undisturbed run: presented in P, accepted in A, issued in I
struct Reference {
  bool found = false;
  uint64_t presented = 0, accepted = 0, issued = 0, answered = 0;
  AxiAx ar;
  size_t rank = 0;   // device pops before it
  size_t index = 0;  // its instruction
};

// Runs up to the first cycle in which the main presents the target read
bool run_to_target(Harness& h, Reference& ref, bool record) {
  int seen = 0;
  bool before = false;
  return h.run_until(60000, [&] {
    bool now = presenting_fifo(h);
    bool fresh = now && !before;
    before = now;
    if (!fresh || ++seen <= TARGET_READ) return false;
    if (record) {
      ref.presented = h.cycle();
      ref.index = h.main->index();
      ref.rank = h.device->pops.size();
    }
    return true;
  });
}

Reference reference_run(const HarnessOptions& options, Mode mode, Check& c) {
  Reference ref;
  Harness h(options);
  if (!c.expect(h.ok(), h.load_error())) return ref;
  Trace trace;
  trace.attach(h);
  if (!start_mode(h, c, mode)) return ref;
  if (!c.expect(run_to_target(h, ref, true), "reference: target read not reached")) return ref;
  bool accepted = h.run_until(5000, [&] { return !trace.main_taken.empty() && trace.main_taken.back().cycle >= ref.presented; });
  if (!c.expect(accepted, "reference: target read not accepted")) return ref;
  ref.accepted = trace.main_taken.back().cycle;
  ref.ar = trace.main_taken.back().ar;
  bool issued = h.run_until(500, [&] {
    return !trace.bus_presented.empty() && trace.bus_presented.back().cycle > ref.accepted &&
           in_fifo(trace.bus_presented.back().ar.addr);
  });
  if (!c.expect(issued, "reference: target read not issued")) return ref;
  ref.issued = trace.bus_presented.back().cycle;
  c.expect(ref.issued >= ref.accepted + CLEARED + 2,
           "reference: read accepted in " + num(ref.accepted) + " presented on axi_req_o in " + num(ref.issued) +
               ", before t+6");
  for (uint64_t r : trace.ar_ready_cycles)
    if (r > ref.accepted && r <= ref.accepted + CLEARED)
      c.expect(false, "reference: ar_ready is 1 in t+" + num(r - ref.accepted) + " of a side-effecting read");
  size_t answers = h.fifo_answer_cycles.size();
  h.run_until(2000, [&] { return h.fifo_answer_cycles.size() > answers; });
  ref.answered = h.fifo_answer_cycles.size() > answers ? h.fifo_answer_cycles[answers] : 0;
  c.expect(ref.answered != 0, "reference: target read not answered");
  c.take(h.errors);
  ref.found = ref.answered != 0;
  std::printf("  reference (%s): target read %zu (pop %zu) presented %" PRIu64 ", accepted %" PRIu64
              ", issued %" PRIu64 ", answered %" PRIu64 "\n",
              mode == MODE_ROLLBACK ? "rollback" : "fail-silent", ref.index, ref.rank, ref.presented, ref.accepted,
              ref.issued, ref.answered);
  return ref;
}

// Main AR upset from cycle k. While the main keeps presenting the read it was
// presenting in k, the upset stays, as a flipped register in the core would.
struct ArUpset {
  uint64_t cycle = 0;
  bool at_presentation = false;  // start at the first side-effecting read presented from cycle on
  Group group = G_ADDRESS;
  uint64_t variant = 0;
  bool started = false, holding = false;
  uint64_t handshakes = 0, first = 0;
  std::vector<AxiAx> shown;

  void attach(Harness& h) {
    h.port_hook = [this, &h](bool is_main, BitVec& axi, BitVec&, BitVec&, BitVec&, BitVec&) {
      if (!is_main || h.cycle() < cycle) return;
      AxiReq a = unpack_axi_req(axi);
      if (!started && (!at_presentation || (a.ar_valid && in_fifo(a.ar.addr)))) {
        started = true;
        first = h.cycle();
        holding = a.ar_valid;
        handshakes = h.main_ar_count;
      } else if (!started || !(holding && a.ar_valid && h.main_ar_count == handshakes)) {
        holding = false;
        return;
      }
      a.ar = upset_ax(a.ar, group, variant);
      axi = pack(a);
      shown.push_back(a.ar);
    };
  }
};

uint32_t counter(Harness& h, uint32_t addr) { return h.read_reg(addr) & 0xffff; }

// Checks common to every case: the bus never carries an upset AR, and every
// side-effecting read on it carries the program's fields
void check_bus(Check& c, const Trace& trace, const Reference& ref, const std::vector<AxiAx>& upsets) {
  int reported = 0;
  for (const TimedAr& b : trace.bus_presented) {
    bool bad = in_fifo(b.ar.addr) && !same_ax(b.ar, ref.ar);
    for (const AxiAx& u : upsets) bad |= same_ax(b.ar, u);
    if (bad && reported++ < 2)
      c.expect(false, "axi_req_o presented an upset read in cycle " + num(b.cycle) + ": " + ax_text(b.ar));
  }
}

// Side-effecting reads presented on axi_req_o in [from, to)
size_t fifo_presented(const Trace& trace, uint64_t from, uint64_t to) {
  size_t n = 0;
  for (const TimedAr& b : trace.bus_presented)
    if (in_fifo(b.ar.addr) && b.cycle >= from && b.cycle < to) n++;
  return n;
}

// Runs until the main is not inside a side-effecting read, then compares the pops
void check_pops(Check& c, Harness& h) {
  h.run_until(20000, [&] {
    const Insn& insn = h.main_log.insns[std::min(h.main->index(), h.main_log.insns.size() - 1)];
    return !(insn.load && in_fifo(insn.addr)) && h.main->reads_outstanding() == 0;
  });
  size_t reached = h.model->fifo_reads_before(h.main_max_index);
  c.expect(h.device->pops.size() == reached, "the device answered " + num(h.device->pops.size()) +
                                                 " side-effecting reads, the program reached " + num(reached));
}

struct CaseOutcome {
  bool ran = false, issued = false;
};

// First err_o edge from cycle from
uint64_t first_edge(Harness& h, uint64_t from) {
  for (uint64_t e : h.err_edges)
    if (e >= from) return e;
  return 0;
}

// One upset case in a run of its own
CaseOutcome upset_case(const HarnessOptions& options, Mode mode, const Reference& ref, uint64_t k, Group group,
                       Check& c) {
  CaseOutcome outcome;
  Harness h(options);
  if (!c.expect(h.ok(), h.load_error())) return outcome;
  Trace trace;
  trace.attach(h);
  ArUpset upset;
  upset.cycle = k;
  upset.group = group;
  upset.variant = k;
  if (!start_mode(h, c, mode)) return outcome;
  Reference again;
  if (!c.expect(run_to_target(h, again, true) && again.presented == ref.presented && again.index == ref.index,
                "run departs from the reference before the upset"))
    return outcome;
  h.run(k - h.cycle());
  upset.attach(h);

  uint64_t d = k + STAGGER;
  uint64_t s = d + SEEN;
  bool expect_issued = s > ref.accepted + CLEARED;
  outcome.ran = true;
  if (mode == MODE_FAIL_SILENT) {
    // fatal at once, and the read leaves only if its compare had cleared
    h.run_until(200, [&] { return h.rst_req(); });
    h.run(300);
    c.expect(h.rst_req(), "the mismatch is fatal");
    uint64_t e = first_edge(h, k);
    c.expect(e == d + PIN_LATENCY, "first err_o edge in " + num(e) + ", D+3 is " + num(d + PIN_LATENCY));
    c.expect((h.read_reg(reg::FAULT_CAUSE) & 0xf) == CAUSE_MISMATCH, "FAULT_CAUSE is CAUSE_MISMATCH");
    outcome.issued = fifo_presented(trace, ref.presented, h.cycle()) > 0;
    c.expect(outcome.issued == expect_issued,
             std::string("target read ") + (outcome.issued ? "issued" : "dropped") + ", expected " +
                 (expect_issued ? "issued" : "dropped"));
    c.expect(h.device->pops.size() == ref.rank + (expect_issued ? 1 : 0),
             "the device answered " + num(h.device->pops.size()) + " side-effecting reads, expected " +
                 num(ref.rank + (expect_issued ? 1 : 0)));
    check_bus(c, trace, ref, upset.shown);
    c.take(h.errors);
    return outcome;
  }

  bool released = h.run_until(8000, [&] {
    return h.rst_req() || (!h.main_restart_cycles.empty() && h.main_restart_cycles.back() > s);
  });
  c.expect(released && !h.rst_req(), "rollback released without escalation");
  if (!released || h.rst_req()) {
    check_bus(c, trace, ref, upset.shown);
    c.take(h.errors);
    return outcome;
  }
  uint64_t release = h.main_restart_cycles.back();
  uint64_t e = first_edge(h, k);
  c.expect(e == d + PIN_LATENCY, "first err_o edge in " + num(e) + ", D+3 is " + num(d + PIN_LATENCY));

  // the read counts as issued when the bus saw it before the release
  outcome.issued = fifo_presented(trace, ref.presented, release) > 0;
  c.expect(outcome.issued == expect_issued,
           std::string("target read ") + (outcome.issued ? "issued" : "dropped") + ", expected " +
               (expect_issued ? "issued (the compare cleared its acceptance cycle " + num(ref.accepted) + ")"
                              : "dropped (mismatch seen in " + num(s) + ", accepted in " + num(ref.accepted) + ")"));

  // the re-run read: from the record, or issued anew
  uint64_t answered = 0;
  h.run_until(4000, [&] {
    for (size_t i = 0; i < h.fifo_answer_index.size(); i++)
      if (h.fifo_answer_cycles[i] > release && h.fifo_answer_index[i] == ref.index) {
        answered = h.fifo_answer_cycles[i];
        return true;
      }
    return false;
  });
  if (c.expect(answered != 0, "re-run read not answered after the release")) {
    size_t anew = fifo_presented(trace, release, answered);
    if (outcome.issued)
      c.expect(anew == 0, "re-run read sent to the device again, its record should answer it");
    else
      c.expect(anew == 1, "re-run read presented " + num(anew) + " times on axi_req_o before its answer, expected once");
  }
  check_pops(c, h);
  check_bus(c, trace, ref, upset.shown);
  size_t target_taken = 0;
  for (const TimedAr& b : trace.bus_taken)
    if (in_fifo(b.ar.addr) && b.cycle >= ref.presented && (answered == 0 || b.cycle < answered)) target_taken++;
  c.expect(target_taken == 1, "the device took the target read " + num(target_taken) + " times");
  c.expect(counter(h, reg::CNT_MISMATCH) == 1, "CNT_MISMATCH is 1");
  c.expect(counter(h, reg::CNT_ROLLBACK) == 1, "CNT_ROLLBACK is 1");
  c.expect((h.read_reg(reg::FAULT_CAUSE) & 0xf) == CAUSE_NONE, "FAULT_CAUSE is CAUSE_NONE");
  c.expect(!h.rst_req(), "no escalation");
  c.take(h.errors);
  return outcome;
}

// A rollback after the target read was issued leaves its record pending. The
// re-run read is then presented with one AR field group upset.
void replay_case(const HarnessOptions& options, const Reference& ref, Group group, Check& c) {
  Harness h(options);
  if (!c.expect(h.ok(), h.load_error())) return;
  Trace trace;
  trace.attach(h);
  if (!start_mode(h, c, MODE_ROLLBACK)) return;
  Reference again;
  if (!c.expect(run_to_target(h, again, true) && again.presented == ref.presented, "run departs from the reference"))
    return;
  h.run(ref.issued + 1 - h.cycle());
  h.plan_fault({h.cycle(), false, S_RETIRE});
  uint64_t s = h.cycle() + SEEN;
  h.run(SEEN + QUIESCE + 1);
  ArUpset upset;
  upset.cycle = h.cycle();
  upset.at_presentation = true;
  upset.group = group;
  upset.variant = ref.accepted;
  upset.attach(h);
  h.run_until(8000, [&] { return h.rst_req(); });
  h.run(200);
  bool released = !trace.halt_falls.empty() && trace.halt_falls.back() > s;
  c.expect(released, "the rollback released the main");
  c.expect(upset.started, "re-run read presented");
  uint64_t halt_fall = trace.halt_falls.empty() ? 0 : trace.halt_falls.back();
  uint64_t presented = std::max(upset.first, halt_fall + 1);
  c.expect(h.rst_req(), "the re-run read with an upset AR is fatal");
  // the fatal pattern from c+2, whatever the recoverable pattern of the first event still does
  bool pattern = true;
  for (uint64_t e = presented + 2; e <= presented + 6; e += 2)
    pattern &= std::find(h.err_edges.begin(), h.err_edges.end(), e) != h.err_edges.end();
  c.expect(pattern, "no fatal err_o pattern from c+2 = " + num(presented + 2) + ", first edge from c in " +
                        num(first_edge(h, presented)));
  c.expect(h.rst_req_rise == presented + 2, "rst_req_o rises in " + num(h.rst_req_rise) + ", expected c+2");
  c.expect((h.read_reg(reg::FAULT_CAUSE) & 0xf) == CAUSE_SE_REPLAY,
           "FAULT_CAUSE is " + num(h.read_reg(reg::FAULT_CAUSE) & 0xf) + ", expected CAUSE_SE_REPLAY");
  bool accepted = false;
  for (const TimedAr& m : trace.main_taken) accepted |= m.cycle >= upset.first;
  c.expect(!accepted, "the re-run read was accepted");
  check_bus(c, trace, ref, upset.shown);
  c.expect(h.device->pops.size() == ref.rank + 1,
           "the device answered " + num(h.device->pops.size()) + " side-effecting reads, expected " + num(ref.rank + 1));
  c.expect(counter(h, reg::CNT_ROLLBACK) == 1, "CNT_ROLLBACK is 1");
  c.take(h.errors);
}

}  // namespace

// SIDE-EFFECTING READ UNDER AR UPSETS
SeResult se_read_upset(const HarnessOptions& options) {
  Check c;
  int cases = 0, failed = 0, issued = 0, assertion_only = 0;
  // cases whose only failure is an assertion of the block
  auto count = [&](size_t before) {
    if (c.result.failures.size() == before) return;
    failed++;
    bool only = true;
    for (size_t i = before; i < c.result.failures.size(); i++)
      only &= c.result.failures[i].find("an assertion of the block failed") != std::string::npos;
    assertion_only += only;
  };
  for (Mode mode : {MODE_ROLLBACK, MODE_FAIL_SILENT}) {
    c.prefix = mode == MODE_ROLLBACK ? "rollback: " : "fail-silent: ";
    Reference ref = reference_run(options, mode, c);
    if (!ref.found) continue;
    for (uint64_t k = ref.presented; k <= ref.issued; k++) {
      // While the read waits for its checkpoint every cycle is alike, so there one
      // group per cycle is upset, in turn. Near the acceptance every group is.
      bool near = k + NEAR >= ref.accepted;
      for (int g = 0; g < NUM_GROUPS; g++) {
        if (!near && g != int(k % NUM_GROUPS)) continue;
        char label[96];
        std::snprintf(label, sizeof label, "%s A%+d %s: ", mode == MODE_ROLLBACK ? "rollback" : "fail-silent",
                      int(int64_t(k) - int64_t(ref.accepted)), GROUP_NAMES[g]);
        c.prefix = label;
        size_t before = c.result.failures.size();
        CaseOutcome o = upset_case(options, mode, ref, k, Group(g), c);
        cases++;
        issued += o.issued;
        count(before);
      }
    }
    if (mode != MODE_ROLLBACK) continue;
    for (int g = 0; g < NUM_GROUPS; g++) {
      c.prefix = std::string("re-run ") + GROUP_NAMES[g] + ": ";
      size_t before = c.result.failures.size();
      replay_case(options, ref, Group(g), c);
      cases++;
      count(before);
    }
  }
  c.prefix.clear();
  c.result.detail = num(cases) + " cases, " + num(failed) + " failed (" + num(assertion_only) +
                    " by a block assertion alone), " + num(issued) + " reads issued before the fault";
  return c.result;
}

// RESPONSES HELD ACROSS THE ROLLBACK START
namespace {

enum Held { HELD_R, HELD_B };

// The main holds its ready low from before the response appears, and takes the
// response in cycle S+offset. The checker does the same STAGGER cycles later, so
// the ready itself never differs. A flipped checker retire bit starts the rollback,
// or in fail-silent mode the fatal hold.
void hold_case(const HarnessOptions& options, Mode mode, Held kind, int offset, Check& c, bool& taken) {
  taken = false;
  Harness h(options);
  if (!c.expect(h.ok(), h.load_error())) return;
  Trace trace;
  trace.attach(h);
  if (!start_mode(h, c, mode)) return;
  bool fatal = mode == MODE_FAIL_SILENT;
  // a rollback needs a committed checkpoint
  bool committed = fatal || h.run_until(20000, [&] { return h.commits.size() >= 2; });
  if (!c.expect(committed, "two commits")) return;
  uint32_t mismatches = counter(h, reg::CNT_MISMATCH), rollbacks = counter(h, reg::CNT_ROLLBACK);

  // the main's request, then its ready held low from the next cycle
  bool requested = h.run_until(20000, [&] {
    const AxiReq& m = h.main->outputs().axi;
    return kind == HELD_R ? m.ar_valid && in_periph(m.ar.addr) && !in_fifo(m.ar.addr)
                          : m.aw_valid && in_periph(m.aw.addr);
  });
  if (!c.expect(requested, "request presented")) return;
  auto hold = [&](CoreHalf& half, bool on) { half.hold_ready(kind == HELD_B && on, kind == HELD_R && on); };
  uint64_t from = h.cycle();
  hold(*h.main, true);
  auto shown = [&] { return kind == HELD_R ? h.pins().main_axi.r_valid : h.pins().main_axi.b_valid; };
  uint64_t v = 0;
  bool appeared = false;
  for (int i = 0; i < 3000 && !appeared; i++) {
    if (h.cycle() == from + STAGGER) hold(*h.chk, true);
    h.step();
    if (shown()) {
      appeared = true;
      v = h.cycle() - 1;
    }
  }
  if (!c.expect(appeared, "response shown to the main")) return;
  h.plan_fault({h.cycle(), false, S_RETIRE});
  uint64_t d = h.cycle();
  uint64_t s = d + SEEN;
  uint64_t take = s + offset;

  // ready back to 1 in cycle take, main and then checker
  while (h.cycle() < take + STAGGER + 1) {
    if (h.cycle() + 1 == take) hold(*h.main, false);
    if (h.cycle() + 1 == take + STAGGER) hold(*h.chk, false);
    if (h.cycle() == from + STAGGER) hold(*h.chk, true);
    h.step();
  }
  hold(*h.main, false);
  hold(*h.chk, false);

  bool released = h.run_until(fatal ? 300 : 8000, [&] {
    return !fatal && (h.rst_req() || (!h.main_restart_cycles.empty() && h.main_restart_cycles.back() > s));
  });
  uint64_t reset = 0;
  for (uint64_t f : trace.half_reset_falls)
    if (f > v && reset == 0) reset = f;
  uint64_t hold_end = fatal ? FATAL_RESET : QUIESCE;
  c.expect(reset == s + hold_end,
           "main_rst_no falls in " + num(reset) + ", expected S+" + num(hold_end) + " = " + num(s + hold_end));
  if (fatal)
    c.expect(h.rst_req() && h.rst_req_rise == d + PIN_LATENCY, "rst_req_o rises in D+3");
  else
    c.expect(released && !h.rst_req(), "rollback released without escalation");
  taken = take < reset;
  const std::vector<uint64_t>& handshakes = kind == HELD_R ? trace.main_r_taken : trace.main_b_taken;
  std::vector<uint64_t> after;
  for (uint64_t t : handshakes)
    if (t >= v && t <= reset) after.push_back(t);
  if (taken)
    c.expect(after.size() == 1 && after[0] == take, "the main takes the response in S+" + num(offset) + " (" +
                                                       num(take) + "), handshakes seen " + num(after.size()) +
                                                       (after.empty() ? "" : ", first in " + num(after[0])));
  else
    c.expect(after.empty(), "no handshake before the half resets, first seen in " + num(after.empty() ? 0 : after[0]));
  for (uint64_t e : h.err_edges)
    if (e > v) {
      c.expect(e == d + PIN_LATENCY, "first err_o edge in " + num(e) + ", D+3 is " + num(d + PIN_LATENCY));
      break;
    }
  c.expect(h.response_hold_cycles.empty(), "response withdrawn or changed before its handshake in cycle " +
                                               num(h.response_hold_cycles.empty() ? 0 : h.response_hold_cycles[0]));
  h.run(2000);
  c.expect(counter(h, reg::CNT_MISMATCH) == mismatches + 1, "CNT_MISMATCH counts one mismatch");
  c.expect(counter(h, reg::CNT_ROLLBACK) == rollbacks + (fatal ? 0 : 1),
           fatal ? "CNT_ROLLBACK unchanged" : "CNT_ROLLBACK counts one rollback");
  uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
  c.expect(cause == (fatal ? CAUSE_MISMATCH : CAUSE_NONE), "FAULT_CAUSE is " + num(cause));
  c.expect(h.rst_req() == fatal, fatal ? "fatal fault" : "no escalation");
  c.take(h.errors);
}

}  // namespace

SeResult ports_response_hold(const HarnessOptions& options) {
  Check c;
  int cases = 0, failed = 0;
  for (Mode mode : {MODE_ROLLBACK, MODE_FAIL_SILENT})
    for (Held kind : {HELD_R, HELD_B}) {
      int last = mode == MODE_ROLLBACK ? QUIESCE : FATAL_RESET;
      for (int offset = 0; offset <= last; offset++) {
        char label[64];
        std::snprintf(label, sizeof label, "%s, %s taken in S+%d: ", mode == MODE_ROLLBACK ? "rollback" : "fatal",
                      kind == HELD_R ? "R" : "B", offset);
        c.prefix = label;
        size_t before = c.result.failures.size();
        bool taken = false;
        hold_case(options, mode, kind, offset, c, taken);
        cases++;
        if (c.result.failures.size() != before) failed++;
      }
    }
  c.prefix.clear();
  c.result.detail = num(cases) + " cases, " + num(failed) + " failed";
  return c.result;
}

// READ RECORD AFTER A SNAPSHOT THAT FOLLOWS ITS READ
namespace {

constexpr uint64_t DATA_BASE = 0x50000000;  // side-effecting window 1, a FIFO data register
constexpr uint32_t DATA_MASK = 0xffff0000u;
constexpr uint64_t DATA_BYTES = 0x10000;
constexpr int DATA_WINDOW = 1;
constexpr int ISSUE_DELAY = 6;  // acceptance to the earliest cycle on axi_req_o
constexpr uint64_t COMMIT_AFTER_LAST = 8;  // the commit is in L+8

// The harness sees header word 1 in the slot RAM one cycle after its write
uint64_t commit_cycle(const CommitRecord& commit) { return commit.cycle - 1; }

struct PortR {
  uint64_t cycle, id, data, resp;
  bool last;
};

struct RecordTrace {
  std::vector<TimedAr> main_presented;  // each AR once, in its first cycle at the main's port
  std::vector<TimedAr> main_taken;
  std::vector<PortR> main_r;
  std::vector<TimedAr> bus_presented;
  std::vector<uint64_t> snap_acks;
  bool main_waiting = false, bus_waiting = false;

  // snap_req rises, with halt raised alongside for a mode-change checkpoint
  struct Request {
    uint64_t rise = 0, ack = 0;
    bool halt = false;
    uint64_t last = 0;  // L, the main's ckpt_last word accepted
    uint64_t commit() const { return last ? last + COMMIT_AFTER_LAST : 0; }
  };
  std::vector<Request> requests;
  std::vector<uint64_t> halt_falls;
  bool snap_req = false, halt = false;

  void attach(Harness& h) {
    h.cycle_hook = [this](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
      const bool live = in.rst_n && out.main_rst_n;
      const bool ar = live && in.main_axi.ar_valid;
      if (ar && !main_waiting) main_presented.push_back({cycle, in.main_axi.ar});
      main_waiting = ar && !out.main_axi.ar_ready;
      if (ar && out.main_axi.ar_ready) main_taken.push_back({cycle, in.main_axi.ar});
      if (live && in.main_axi.r_ready && out.main_axi.r_valid)
        main_r.push_back({cycle, out.main_axi.r_id, out.main_axi.r_data, out.main_axi.r_resp, out.main_axi.r_last});
      if (live && in.main_stat.snap_ack) snap_acks.push_back(cycle);
      if (out.axi.ar_valid && !bus_waiting) bus_presented.push_back({cycle, out.axi.ar});
      bus_waiting = out.axi.ar_valid && !in.axi_rsp.ar_ready;

      const bool request = in.rst_n && out.main_ctrl.snap_req;
      if (request && !snap_req) requests.push_back({cycle, 0, out.main_ctrl.halt});
      if (request && in.main_stat.snap_ack && !requests.back().ack) requests.back().ack = cycle;
      if (in.rst_n && !requests.empty() && requests.back().ack && !requests.back().last && in.main_stat.ckpt_valid &&
          in.main_stat.ckpt_last && out.main_ctrl.ckpt_ready)
        requests.back().last = cycle;
      snap_req = request;
      if (halt && !out.main_ctrl.halt) halt_falls.push_back(cycle);
      halt = in.rst_n && out.main_ctrl.halt;
    };
  }

  const Request* request_from(uint64_t from) const {
    for (const Request& r : requests)
      if (r.rise >= from) return &r;
    return nullptr;
  }
  uint64_t release_after(uint64_t from) const {
    for (uint64_t f : halt_falls)
      if (f > from) return f;
    return 0;
  }

  const TimedAr* presented(uint64_t addr, uint64_t from) const {
    for (const TimedAr& a : main_presented)
      if (a.cycle >= from && a.ar.addr == addr) return &a;
    return nullptr;
  }
  const TimedAr* taken(uint64_t addr, uint64_t from) const {
    for (const TimedAr& a : main_taken)
      if (a.cycle >= from && a.ar.addr == addr) return &a;
    return nullptr;
  }
  size_t taken_count(uint64_t addr, uint64_t from, uint64_t to) const {
    size_t n = 0;
    for (const TimedAr& a : main_taken) n += a.cycle >= from && a.cycle < to && a.ar.addr == addr;
    return n;
  }
  std::vector<PortR> answers(uint64_t id, uint64_t from) const {
    std::vector<PortR> list;
    for (const PortR& r : main_r)
      if (r.cycle >= from && r.id == id) list.push_back(r);
    return list;
  }
  std::vector<TimedAr> on_bus(uint64_t addr, uint64_t from) const {
    std::vector<TimedAr> list;
    for (const TimedAr& a : bus_presented)
      if (a.cycle >= from && a.ar.addr == addr) list.push_back(a);
    return list;
  }
  uint64_t snap_ack_after(uint64_t from) const {
    for (uint64_t s : snap_acks)
      if (s >= from) return s;
    return 0;
  }
};

AxiAx single_read(uint64_t addr, uint64_t id) {
  AxiAx ar;
  ar.id = id;
  ar.addr = addr;
  ar.size = 3;
  ar.burst = 1;
  return ar;
}

// Log indices of the program's loads from the data register
std::vector<size_t> data_loads(const SpikeLog& log) {
  std::vector<size_t> list;
  for (size_t i = 0; i < log.insns.size(); i++)
    if (log.insns[i].load && log.insns[i].addr - DATA_BASE < DATA_BYTES) list.push_back(i);
  return list;
}

// Posted or blocking loads, the data register behind window 1 (for the checker's own
// master too), irq_i driven, then rollback mode
bool record_bring_up(Harness& h, Check& c, const std::map<size_t, BurstOverride>& table, int read_latency,
                     bool posted = true) {
  for (CoreHalf* half : {h.main.get(), h.chk.get()}) {
    half->set_bursts(&table);
    half->set_posted_reads(posted);
  }
  h.device->add_data_register(DATA_BASE, DATA_BYTES);
  h.chk_device->add_data_register(DATA_BASE, DATA_BYTES);
  h.device->set_read_latency(read_latency, read_latency);
  h.irq_lines = 0x5;
  reset_block(h);
  bool refused = h.write_reg(reg::KEY, reg::KEY_OPEN_VALUE);
  refused |= h.write_reg(reg::SE_BASE0 + 8 * DATA_WINDOW, uint32_t(DATA_BASE));
  refused |= h.write_reg(reg::SE_MASK0 + 8 * DATA_WINDOW, DATA_MASK);
  refused |= h.write_reg(reg::SE_EN, 1u << DATA_WINDOW);
  c.expect(!refused, "a window register write was refused");
  return enter_mode(c, h, MODE_ROLLBACK, "");
}

void expect_answer(Check& c, const std::vector<PortR>& answers, uint64_t value, const std::string& what) {
  c.expect(answers.size() == 1, what + " answered " + num(answers.size()) + " times to the main, expected once");
  if (answers.empty()) return;
  const PortR& r = answers.front();
  c.expect(r.data == value && r.resp == 0 && r.last,
           what + " answered in " + num(r.cycle) + " with data " + hex(r.data) + " resp " + num(r.resp) + " last " +
               num(r.last) + ", expected the device's " + hex(value) + " OKAY last");
}

void expect_no_fault(Check& c, Harness& h, const std::string& when) {
  c.expect(!h.rst_req_seen, "rst_req_o rose in " + num(h.rst_req_rise) + " " + when);
  uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
  c.expect(cause == CAUSE_NONE, "FAULT_CAUSE is " + num(cause) + " " + when + ", expected CAUSE_NONE");
}

// main_irq_o forced to 0 exactly in [first, last], or never when first is 0
void expect_mask(Check& c, Harness& h, uint64_t first, uint64_t last, const std::string& when) {
  const std::vector<uint64_t>& masked = h.irq_masked_cycles;
  bool exact = first == 0 ? masked.empty() : masked.size() == last - first + 1 && masked.front() == first;
  std::string seen = masked.empty() ? "in no cycle" : "from " + num(masked.front()) + " to " + num(masked.back()) +
                                                          " (" + num(masked.size()) + " cycles)";
  c.expect(exact, "main_irq_o forced to 0 with irq_i set " + seen + " " + when + ", expected " +
                      (first == 0 ? std::string("never") : "from " + num(first) + " to " + num(last)));
}

// The mismatch of one flipped checker retire bit, up to the main's restart
bool rollback(Check& c, Harness& h, uint64_t& d) {
  size_t faults = h.faults.size();
  h.plan_fault({h.cycle(), false, S_RETIRE});
  bool seen = h.run_until(10, [&] { return h.faults.size() > faults; });
  if (!c.expect(seen, "the planned mismatch was not injected")) return false;
  d = h.faults.back().diverge_cycle;
  uint64_t s = d + SEEN;
  bool released = h.run_until(8000, [&] {
    return h.rst_req() || (!h.main_restart_cycles.empty() && h.main_restart_cycles.back() > s);
  });
  c.expect(released && !h.rst_req(), "the rollback of D = " + num(d) + " did not release the main without escalation");
  uint64_t e = first_edge(h, d);
  c.expect(e == d + PIN_LATENCY, "first err_o edge in " + num(e) + ", D+3 is " + num(d + PIN_LATENCY));
  return released && !h.rst_req();
}

}  // namespace

SeResult se_record_after_snapshot(const HarnessOptions& options, bool same) {
  Check c;
  Harness h(options);
  if (!c.expect(h.ok(), h.load_error())) return c.result;
  std::vector<size_t> loads = data_loads(h.main_log);
  if (!c.expect(loads.size() == 2, "the program has " + num(loads.size()) + " data register loads, expected 2"))
    return c.result;
  const size_t a_index = loads[0], c_index = loads[1];
  const uint64_t a_addr = h.main_log.insns[a_index].addr, c_addr = h.main_log.insns[c_index].addr;
  c.expect(same == (c_addr == a_addr), "read C at " + hex(c_addr) + ", read A at " + hex(a_addr));
  std::map<size_t, BurstOverride> table;
  table[a_index].ax = single_read(a_addr, 1);
  table[c_index].ax = single_read(c_addr, 1);
  // each read reaches the device once, so A gets its first value and C its second
  const uint64_t a_value = AxiPeripheral::data_value(0), c_value = AxiPeripheral::data_value(1);
  h.model->expect_load(a_index, a_value);
  h.model->expect_load(c_index, c_value);
  RecordTrace trace;
  trace.attach(h);
  if (!record_bring_up(h, c, table, 300)) return c.result;
  if (!c.expect(h.main->index() < a_index, "read A reached before rollback mode")) return c.result;

  // READ A, THEN A SNAPSHOT WHILE IT IS ON THE BUS
  bool reached = h.run_until(20000, [&] { return trace.taken(a_addr, 0) != nullptr; });
  if (!c.expect(reached, "read A not accepted")) return c.result;
  const uint64_t a_taken = trace.taken(a_addr, 0)->cycle;
  h.write_reg(reg::CKPT_REQ, 1);
  reached = h.run_until(500, [&] { return trace.snap_ack_after(a_taken + 1) != 0; });
  if (!c.expect(reached, "no snap_ack after read A's acceptance in " + num(a_taken))) return c.result;
  const uint64_t snap = trace.snap_ack_after(a_taken + 1);
  std::vector<PortR> a_answers = trace.answers(1, a_taken);
  c.expect(a_answers.empty() || a_answers.front().cycle > snap,
           "stimulus: read A answered in " + num(a_answers.empty() ? 0 : a_answers.front().cycle) +
               ", before the snap_ack in " + num(snap));
  reached = h.run_until(4000, [&] { return !h.commits.empty() && commit_cycle(h.commits.back()) > snap; });
  if (!c.expect(reached, "the checkpoint of the snap_ack in " + num(snap) + " did not commit")) return c.result;
  const CommitRecord commit = h.commits.back();
  c.expect(commit.index > a_index, "the checkpoint committed in " + num(commit_cycle(commit)) + " restarts at index " +
                                       num(commit.index) + ", not after read A (" + num(a_index) + ")");
  h.run(20);
  if (!c.expect(h.main->index() < c_index, "stimulus: read C reached before the mismatch")) return c.result;
  expect_answer(c, trace.answers(1, a_taken), a_value, "read A");
  c.expect(h.device->data_reads.size() == 1, "the device saw " + num(h.device->data_reads.size()) +
                                                 " data register reads before the mismatch, expected 1");

  // ROLLBACK TO THAT CHECKPOINT
  uint64_t d = 0;
  if (!rollback(c, h, d)) {
    c.take(h.errors);
    return c.result;
  }
  const uint64_t s = d + SEEN;
  c.expect(!h.main_restored.empty() && h.main_restored.back()[STATE_INDEX] == commit.index,
           "the rollback did not restore the checkpoint committed in " + num(commit_cycle(commit)));
  const uint64_t release = h.main_restart_cycles.back();

  // READ C, AN ORDINARY SIDE-EFFECTING READ
  reached = h.run_until(4000, [&] { return h.rst_req() || trace.presented(c_addr, release) != nullptr; });
  if (!c.expect(reached && trace.presented(c_addr, release), "read C not presented after the release in " +
                                                                 num(release))) {
    c.take(h.errors);
    return c.result;
  }
  const uint64_t c_first = trace.presented(c_addr, release)->cycle;
  h.run_until(4000, [&] { return h.rst_req() || !trace.answers(1, c_first).empty(); });
  h.run(200);
  expect_no_fault(c, h, "after read C");
  const TimedAr* c_taken = trace.taken(c_addr, c_first);
  if (c.expect(c_taken != nullptr, "read C presented in " + num(c_first) + " never accepted")) {
    const uint64_t accepted = c_taken->cycle;
    c.expect(trace.taken_count(c_addr, c_first, h.cycle()) == 1, "read C accepted more than once");
    const uint64_t own_snap = trace.snap_ack_after(c_first);
    bool own_commit = false;
    for (const CommitRecord& k : h.commits)
      own_commit |= own_snap && commit_cycle(k) > own_snap && commit_cycle(k) < accepted;
    c.expect(own_snap && own_snap < accepted && own_commit,
             "read C presented in " + num(c_first) + " accepted in " + num(accepted) +
                 " without the commit of a checkpoint whose snap_ack came while it waited");
    std::vector<TimedAr> issued = trace.on_bus(c_addr, accepted);
    c.expect(issued.size() == 1 && issued.front().cycle >= accepted + ISSUE_DELAY,
             "read C on axi_req_o " + num(issued.size()) + " times after its acceptance in " + num(accepted) +
                 ", expected once from t+6");
    expect_answer(c, trace.answers(1, accepted), c_value, "read C");
  }
  const std::vector<AxiPeripheral::DataRead>& reads = h.device->data_reads;
  c.expect(reads.size() == 2 && reads.back().addr == c_addr,
           "the device saw " + num(reads.size()) + " data register reads, expected A and then C (" + hex(c_addr) + ")");
  c.expect(counter(h, reg::CNT_MISMATCH) == 1 && counter(h, reg::CNT_ROLLBACK) == 1,
           "CNT_MISMATCH and CNT_ROLLBACK are not 1");
  // no record lives at S, so main_irq_o follows irq_i
  expect_mask(c, h, 0, 0, "(rollback start " + num(s) + ")");
  c.take(h.errors);
  c.result.detail = "A taken " + num(a_taken) + ", snap_ack " + num(snap) + ", commit " + num(commit_cycle(commit)) +
                    ", D " + num(d) + ", C presented " + num(c_first) + ", " + num(reads.size()) + " device reads";
  return c.result;
}

SeResult se_second_read(const HarnessOptions& options) {
  Check c;
  Harness h(options);
  if (!c.expect(h.ok(), h.load_error())) return c.result;
  std::vector<size_t> loads = data_loads(h.main_log);
  if (!c.expect(loads.size() == 2 && loads[1] == loads[0] + 1,
                "the program does not have two data register loads in a row"))
    return c.result;
  const size_t a_index = loads[0], b_index = loads[1];
  const uint64_t a_addr = h.main_log.insns[a_index].addr, b_addr = h.main_log.insns[b_index].addr;
  std::map<size_t, BurstOverride> table;
  table[a_index].ax = single_read(a_addr, 1);
  table[b_index].ax = single_read(b_addr, 2);
  const uint64_t a_value = AxiPeripheral::data_value(0), b_value = AxiPeripheral::data_value(1);
  h.model->expect_load(a_index, a_value);
  h.model->expect_load(b_index, b_value);
  RecordTrace trace;
  trace.attach(h);
  if (!record_bring_up(h, c, table, 40)) return c.result;
  if (!c.expect(h.main->index() < a_index, "read A reached before rollback mode")) return c.result;

  // READ A, THEN READ B BEFORE A'S ANSWER
  bool reached = h.run_until(20000, [&] { return trace.taken(a_addr, 0) != nullptr; });
  if (!c.expect(reached, "read A not accepted")) return c.result;
  const uint64_t a_taken = trace.taken(a_addr, 0)->cycle;
  reached = h.run_until(200, [&] { return trace.presented(b_addr, a_taken) != nullptr; });
  if (!c.expect(reached, "read B not presented after read A's acceptance in " + num(a_taken))) return c.result;
  const uint64_t b_first = trace.presented(b_addr, a_taken)->cycle;
  reached = h.run_until(500, [&] { return trace.snap_ack_after(b_first) != 0; });
  if (!c.expect(reached, "no snap_ack while read B waits")) return c.result;
  const uint64_t b_snap = trace.snap_ack_after(b_first);
  std::vector<PortR> early = trace.answers(1, a_taken);
  c.expect(early.empty() || early.front().cycle > b_snap, "stimulus: read A answered in " +
                                                              num(early.empty() ? 0 : early.front().cycle) +
                                                              ", before read B's snap_ack in " + num(b_snap));
  h.run_until(4000, [&] { return h.rst_req() || trace.taken(b_addr, b_first) != nullptr; });
  const TimedAr* b_taken = trace.taken(b_addr, b_first);
  if (!c.expect(b_taken != nullptr, "read B presented in " + num(b_first) + " never accepted")) {
    c.take(h.errors);
    return c.result;
  }
  const uint64_t b_accepted = b_taken->cycle;
  h.run_until(2000, [&] { return h.rst_req() || !trace.answers(2, b_accepted).empty(); });
  h.run(100);

  bool b_commit = false;
  for (const CommitRecord& k : h.commits) b_commit |= commit_cycle(k) > b_snap && commit_cycle(k) < b_accepted;
  c.expect(b_commit, "read B accepted in " + num(b_accepted) + " before the commit of its checkpoint (snap_ack " +
                         num(b_snap) + ")");
  expect_answer(c, trace.answers(1, a_taken), a_value, "read A");
  expect_answer(c, trace.answers(2, b_accepted), b_value, "read B");
  const std::vector<AxiPeripheral::DataRead>& reads = h.device->data_reads;
  c.expect(reads.size() == 2 && reads[0].addr == a_addr && reads[1].addr == b_addr,
           "the device saw " + num(reads.size()) + " data register reads, expected A and then B");
  c.expect(trace.on_bus(a_addr, 0).size() == 1 && trace.on_bus(b_addr, 0).size() == 1,
           "reads A and B on axi_req_o " + num(trace.on_bus(a_addr, 0).size()) + " and " +
               num(trace.on_bus(b_addr, 0).size()) + " times, expected once each");
  c.expect(h.err_edges.empty(), "err_o moved in " + num(h.err_edges.empty() ? 0 : h.err_edges.front()));
  expect_no_fault(c, h, "after read B");
  c.expect(counter(h, reg::CNT_MISMATCH) == 0, "CNT_MISMATCH is not 0");
  expect_mask(c, h, 0, 0, "before any rollback");
  c.take(h.errors);
  c.result.detail = "A taken " + num(a_taken) + ", B presented " + num(b_first) + ", B snap_ack " + num(b_snap) +
                    ", B taken " + num(b_accepted) + ", " + num(reads.size()) + " device reads";
  if (!c.result.failures.empty()) return c.result;

  // ROLLBACK WHILE B'S RECORD LIVES
  // No checkpoint follows B, so the rollback restores B's own and the re-run B is
  // answered from its record.
  const CommitRecord commit = h.commits.back();
  c.expect(commit.index == b_index, "the last commit restarts at index " + num(commit.index) + ", read B is at " +
                                        num(b_index));
  uint64_t d = 0;
  if (!rollback(c, h, d)) {
    c.take(h.errors);
    return c.result;
  }
  const uint64_t s = d + SEEN;
  const uint64_t release = h.main_restart_cycles.back();
  h.run_until(4000, [&] { return h.rst_req() || !trace.answers(2, release).empty(); });
  h.run(100);
  expect_no_fault(c, h, "after the re-run read B");
  std::vector<PortR> again = trace.answers(2, release);
  expect_answer(c, again, b_value, "re-run read B");
  c.expect(reads.size() == 2, "the device saw " + num(reads.size()) + " data register reads, expected 2");
  c.expect(trace.on_bus(b_addr, release).empty(), "re-run read B sent to axi_req_o, its record should answer it");
  if (!again.empty()) expect_mask(c, h, s + 1, again.front().cycle, "(rollback start " + num(s) + ")");
  c.expect(counter(h, reg::CNT_MISMATCH) == 1 && counter(h, reg::CNT_ROLLBACK) == 1,
           "CNT_MISMATCH and CNT_ROLLBACK are not 1");
  c.take(h.errors);
  c.result.detail += ", rollback D " + num(d) + ", " + num(reads.size()) + " device reads after it";
  return c.result;
}

// READ RECORD AND A MODE CHANGE
namespace {

constexpr int MODE_READ_LATENCY = 20;
constexpr uint64_t FAULT_AFTER_ANSWER = 4;  // the planted fault, cycles after the main took A's answer
constexpr uint64_t WRITE_IN_ROLLBACK = 12;  // access phase of the MODE write, cycles after S
constexpr uint64_t PENDING_SHOWS = 2;       // a MODE write in P shows as pending from P+2
constexpr uint64_t REGISTER_REQUEST = 3;    // a register trigger with its access phase in P gives snap_req in P+3
// A change that waited for the re-run read's answer requests its checkpoint in h+2,
// so snap_req rises in h+3, where h is the main's handshake of that answer.
constexpr uint64_t WAITED_REQUEST = 3;

enum class Write { NONE, ROLLBACK, RELEASE, ACCEPTED, ANSWERED };

const char* write_name(Write when) {
  switch (when) {
    case Write::ROLLBACK: return "MODE written in the rollback";
    case Write::RELEASE: return "MODE written after the release";
    case Write::ACCEPTED: return "MODE written after the re-run read's acceptance";
    case Write::ANSWERED: return "MODE written after the re-run answer";
    default: return "no MODE write";
  }
}

// Cycles of one run, from read A to the main's handshake of the re-run answer
struct Timeline {
  bool complete = false;
  uint64_t a_taken = 0, a_answer = 0, d = 0, s = 0;
  uint64_t release = 0, presented = 0, accepted = 0, answer = 0;
};

// The MODE write's access phase for a case, from the reference's cycles
uint64_t write_access(Write when, const Timeline& ref) {
  switch (when) {
    case Write::RELEASE: return ref.release + 1;
    case Write::ACCEPTED: return ref.accepted + 1;
    case Write::ANSWERED: return ref.answer + 1;
    default: return 0;
  }
}

// One run in rollback mode: read A, a planted fault after its answer, and the
// MODE write of the case. Without a write it is the reference of the others.
Timeline mode_case(const HarnessOptions& options, Mode target, Write when, const Timeline& ref, Check& c,
                   std::string& detail) {
  Timeline run;
  const size_t failures = c.result.failures.size();
  Harness h(options);
  if (!c.expect(h.ok(), h.load_error())) return run;
  std::vector<size_t> loads = data_loads(h.main_log);
  if (!c.expect(loads.size() == 2, "the program has " + num(loads.size()) + " data register loads, expected 2"))
    return run;
  const size_t a_index = loads[0], b_index = loads[1];
  const uint64_t a_addr = h.main_log.insns[a_index].addr, b_addr = h.main_log.insns[b_index].addr;
  std::map<size_t, BurstOverride> table;
  table[a_index].ax = single_read(a_addr, 1);
  table[b_index].ax = single_read(b_addr, 2);
  const uint64_t a_value = AxiPeripheral::data_value(0), b_value = AxiPeripheral::data_value(1);
  h.model->expect_load(a_index, a_value);
  h.model->expect_load(b_index, b_value);
  RecordTrace trace;
  trace.attach(h);
  if (!record_bring_up(h, c, table, MODE_READ_LATENCY, false)) return run;
  if (!c.expect(h.main->index() < a_index, "read A reached before rollback mode")) return run;
  h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);

  // READ A AND ITS ANSWER
  bool reached = h.run_until(20000, [&] { return trace.taken(a_addr, 0) != nullptr; });
  if (!c.expect(reached, "read A not accepted")) return run;
  run.a_taken = trace.taken(a_addr, 0)->cycle;
  reached = h.run_until(2000, [&] { return !trace.answers(1, run.a_taken).empty(); });
  if (!c.expect(reached, "read A accepted in " + num(run.a_taken) + " never answered")) return run;
  run.a_answer = trace.answers(1, run.a_taken).front().cycle;
  h.run(FAULT_AFTER_ANSWER);
  if (!c.expect(!h.commits.empty() && h.commits.back().index == a_index,
                "stimulus: the last commit before the fault does not restart at read A"))
    return run;

  // FAULT, AND THE MODE WRITE OF THE CASE
  size_t faults = h.faults.size();
  h.plan_fault({h.cycle(), false, S_RETIRE});
  reached = h.run_until(10, [&] { return h.faults.size() > faults; });
  if (!c.expect(reached, "the planned mismatch was not injected")) return run;
  run.d = h.faults.back().diverge_cycle;
  run.s = run.d + SEEN;
  uint64_t access = when == Write::ROLLBACK ? run.s + WRITE_IN_ROLLBACK : write_access(when, ref);
  if (when != Write::NONE) {
    if (!c.expect(access > h.cycle(), "stimulus: the MODE write in " + num(access) + " is already past")) return run;
    h.run(access - 1 - h.cycle());
    c.expect(!h.write_reg(reg::MODE, target), "MODE write refused");
  }

  // MODE READ BACK TO BACK UNTIL THE CHANGE IS DONE
  std::vector<std::pair<uint64_t, uint32_t>> reads;
  if (when != Write::NONE) {
    const uint64_t limit = h.cycle() + 6000;
    while (h.cycle() < limit && !h.rst_req()) {
      const uint64_t setup = h.cycle();
      const uint32_t value = h.read_reg(reg::MODE);
      reads.push_back({setup, value});
      if (value == uint32_t(target)) break;
    }
    if (!reads.empty() && reads.back().second == uint32_t(target)) h.mode = target;
  }

  // RELEASE AND THE RE-RUN READ
  h.run_until(8000, [&] { return h.rst_req() || trace.release_after(run.s) != 0; });
  const uint64_t release = trace.release_after(run.s);
  if (!c.expect(release != 0 && !h.rst_req(), "the rollback of D = " + num(run.d) + " did not release the main")) {
    c.take(h.errors);
    return run;
  }
  run.release = release;
  c.expect(!h.main_restored.empty() && h.main_restored.back()[STATE_INDEX] == a_index,
           "the rollback did not restore the checkpoint of read A");
  reached = h.run_until(4000, [&] { return h.rst_req() || !trace.answers(1, release).empty(); });
  const TimedAr* again = trace.presented(a_addr, release);
  const TimedAr* accepted = trace.taken(a_addr, release);
  if (!c.expect(reached && again && accepted && !trace.answers(1, release).empty(),
                "the re-run read was not presented, accepted and answered after the release in " + num(release))) {
    c.take(h.errors);
    return run;
  }
  run.presented = again->cycle;
  run.accepted = accepted->cycle;
  run.answer = trace.answers(1, release).front().cycle;
  run.complete = true;
  if (when == Write::NONE) {
    h.run(50);
  } else {
    reached = h.run_until(8000, [&] { return h.rst_req() || !trace.answers(2, run.answer).empty(); });
    c.expect(reached && !h.rst_req(), "read B was not answered after the change");
    h.run(50);
  }

  // THE STIMULUS PLACED AS INTENDED
  switch (when) {
    case Write::ROLLBACK:
      c.expect(access < release,
               "stimulus: MODE write in " + num(access) + ", not before the release in " + num(release));
      break;
    case Write::RELEASE:
      c.expect(access > release && access < run.accepted,
               "stimulus: MODE write in " + num(access) + ", not between the release in " + num(release) +
                   " and the re-run read's acceptance in " + num(run.accepted));
      break;
    case Write::ACCEPTED:
      c.expect(access > run.accepted && access < run.answer,
               "stimulus: MODE write in " + num(access) + ", not between the re-run read's acceptance in " +
                   num(run.accepted) + " and its answer in " + num(run.answer));
      break;
    case Write::ANSWERED:
      c.expect(access > run.answer, "stimulus: MODE write in " + num(access) + ", not after the re-run answer in " +
                                        num(run.answer));
      break;
    default: break;
  }

  // READ A REACHES THE DEVICE ONCE, AND THE RE-RUN READ IS ANSWERED FROM ITS RECORD
  std::vector<PortR> first;
  for (const PortR& r : trace.answers(1, run.a_taken))
    if (r.cycle < run.s) first.push_back(r);
  expect_answer(c, first, a_value, "read A");
  expect_answer(c, trace.answers(1, release), a_value, "re-run read A");
  const std::vector<TimedAr> a_bus = trace.on_bus(a_addr, 0);
  c.expect(a_bus.size() == 1 && a_bus.front().cycle < run.s,
           "read A on axi_req_o " + num(a_bus.size()) + " times, expected once before the rollback start" +
               (a_bus.size() > 1 ? ", again in " + num(a_bus[1].cycle) : std::string()));
  size_t a_reads = 0, b_reads = 0;
  for (const AxiPeripheral::DataRead& r : h.device->data_reads) {
    a_reads += r.addr == a_addr;
    b_reads += r.addr == b_addr;
  }
  c.expect(a_reads == 1, "the device saw read A " + num(a_reads) + " times, expected once");
  c.expect(h.device->data_reads.size() == a_reads + b_reads,
           "the device saw data register reads the program never made");
  expect_mask(c, h, run.s + 1, run.answer,
              "(rollback start " + num(run.s) + ", re-run answer " + num(run.answer) + ")");
  expect_no_fault(c, h, "after the re-run read");
  c.expect(counter(h, reg::CNT_MISMATCH) == 1 && counter(h, reg::CNT_ROLLBACK) == 1,
           "CNT_MISMATCH and CNT_ROLLBACK are not 1");
  const uint32_t irq = h.read_reg(reg::IRQ_STATUS);
  c.expect(irq & FLM_IRQ_RB_DONE, "IRQ_RB_DONE not set after the rollback");
  detail = "A taken " + num(run.a_taken) + ", answered " + num(run.a_answer) + ", D " + num(run.d) + ", release " +
           num(release) + ", re-run presented " + num(run.presented) + ", accepted " + num(run.accepted) +
           ", answered " + num(run.answer);
  if (when == Write::NONE) {
    const TimedAr* stray = nullptr;
    for (const TimedAr& b : trace.bus_presented)
      if (b.cycle > run.s && !stray) stray = &b;
    c.expect(stray == nullptr,
             "axi_req_o presented a read in " + num(stray ? stray->cycle : 0) + " after the rollback");
    c.take(h.errors);
    return run;
  }
  c.expect(b_reads == 1, "the device saw read B " + num(b_reads) + " times, expected once");
  c.expect(irq & FLM_IRQ_MODE_DONE, "IRQ_MODE_DONE not set after the change");

  // THE MODE-CHANGE CHECKPOINT
  detail += ", MODE write " + num(access);
  const bool waits = when != Write::ANSWERED;
  for (const RecordTrace::Request& r : trace.requests)
    if (r.rise >= run.s && r.rise <= run.answer)
      c.expect(false, "snap_req rose in " + num(r.rise) + ", not after the main took the re-run answer in " +
                          num(run.answer) + (r.halt ? " (a mode-change checkpoint)" : ""));
  const RecordTrace::Request* change = trace.request_from(run.answer + 1);
  const uint64_t expected = waits ? run.answer + WAITED_REQUEST : access + REGISTER_REQUEST;
  uint64_t commit = 0;
  if (c.expect(change && change->halt, "no mode-change checkpoint after the re-run answer in " + num(run.answer))) {
    c.expect(change->rise == expected,
             "the mode-change checkpoint's snap_req rose in " + num(change->rise) + ", expected " +
                 (waits ? "h+3 = " : "P+3 = ") + num(expected) + " (h = " + num(run.answer) + ", P = " +
                 num(access) + ")");
    c.expect(change->ack > run.accepted, "the mode-change checkpoint's snap_ack in " + num(change->ack) +
                                             " does not follow the re-run read's acceptance in " + num(run.accepted));
    bool written = false;
    for (const CommitRecord& k : h.commits) written |= commit_cycle(k) > change->ack;
    commit = written ? change->commit() : 0;
    c.expect(commit != 0, "the mode-change checkpoint never committed");
    detail += ", snap_req " + num(change->rise) + " (h+" + num(change->rise - run.answer) + "), snap_ack " +
              num(change->ack) + ", commit " + num(commit);
  }

  // MODE READS: PENDING UP TO THE COMMIT, THE TARGET AFTER IT
  size_t pending_in_wait = 0;
  for (const auto& [setup, value] : reads) {
    if (setup >= access + PENDING_SHOWS && (!commit || setup <= commit)) {
      c.expect(value == (MODE_ROLLBACK | FLM_MODE_PENDING),
               "MODE read set up in " + num(setup) + " returns 0x" + hex(value) +
                   ", expected rollback mode with the change pending");
      pending_in_wait += setup > release && setup <= run.answer + 2;
    }
    if (commit && setup > commit && target == MODE_FAIL_SILENT)
      c.expect((value & FLM_MODE_MASK) == uint32_t(target), "MODE read set up in commit+" + num(setup - commit) +
                                                                " shows mode " + num(value & FLM_MODE_MASK));
  }
  if (waits && access + PENDING_SHOWS <= run.answer + 2)
    c.expect(pending_in_wait > 0, "no MODE read showed the change pending between the release and h+2");
  c.expect(!reads.empty() && reads.back().second == uint32_t(target),
           "MODE reads 0x" + hex(reads.empty() ? 0 : reads.back().second) + " at the end, expected " + num(target));

  // READ B IN THE NEW MODE
  const TimedAr* b_taken = trace.taken(b_addr, run.answer);
  if (c.expect(b_taken != nullptr, "read B never accepted")) {
    const std::vector<TimedAr> b_bus = trace.on_bus(b_addr, b_taken->cycle);
    const std::vector<PortR> b_answers = trace.answers(2, b_taken->cycle);
    expect_answer(c, b_answers, b_value, "read B");
    const RecordTrace::Request* late = trace.request_from(change ? change->rise + 1 : run.answer + 1);
    c.expect(late == nullptr || (!b_answers.empty() && late->rise > b_answers.front().cycle),
             "snap_req rose in " + num(late ? late->rise : 0) + " after the change, before read B was answered");
    if (target == MODE_FAIL_SILENT)
      c.expect(b_bus.size() == 1 && b_bus.front().cycle >= b_taken->cycle + ISSUE_DELAY,
               "read B accepted in " + num(b_taken->cycle) + " on axi_req_o " + num(b_bus.size()) +
                   " times, expected once from t+6 after its compare");
    else
      c.expect(b_bus.size() == 1 && b_bus.front().cycle < b_taken->cycle + ISSUE_DELAY,
               "read B accepted in " + num(b_taken->cycle) + " on axi_req_o " + num(b_bus.size()) + " times" +
                   (b_bus.empty() ? std::string() : ", first in " + num(b_bus.front().cycle)) +
                   ", expected once without a compare wait");
    if (!b_bus.empty()) detail += ", B accepted " + num(b_taken->cycle) + ", on the bus " + num(b_bus.front().cycle);
  }
  if (target == MODE_SPLIT) {
    const std::vector<AxiPeripheral::DataRead>& own = h.chk_device->data_reads;
    c.expect(own.size() == 1 && own.front().addr == b_addr,
             "the checker's own master made " + num(own.size()) + " data register reads, expected read B");
  }
  c.take(h.errors);
  if (c.result.failures.size() > failures) return run;

  // A CHECKER UPSET IN THE NEW MODE
  const size_t errors = h.errors.size();
  h.fault_window = true;
  faults = h.faults.size();
  h.plan_fault({h.cycle(), false, S_RETIRE});
  h.run(300);
  if (c.expect(h.faults.size() > faults, "the mismatch after the change was not injected")) {
    const uint64_t d = h.faults.back().diverge_cycle;
    if (target == MODE_FAIL_SILENT) {
      c.expect(h.rst_req() && h.rst_req_rise == d + PIN_LATENCY,
               "a mismatch in fail-silent mode raised rst_req_o in " + num(h.rst_req_rise) + ", expected D+3 = " +
                   num(d + PIN_LATENCY));
      c.expect((h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK) == FLM_CAUSE_MISMATCH,
               "FAULT_CAUSE is not CAUSE_MISMATCH");
      c.expect(counter(h, reg::CNT_ROLLBACK) == 1, "a rollback started in fail-silent mode");
    } else {
      c.expect(h.err_edges_from(d).empty() && !h.rst_req(), "a checker upset in split mode moved err_o or rst_req_o");
      c.expect(counter(h, reg::CNT_MISMATCH) == 1, "a checker upset in split mode was counted as a mismatch");
    }
  }
  c.take(std::vector<std::string>(h.errors.begin() + errors, h.errors.end()));
  return run;
}

}  // namespace

SeResult se_record_mode_change(const HarnessOptions& options, Mode target) {
  Check c;
  std::string detail;
  c.prefix = "reference: ";
  const Timeline ref = mode_case(options, target, Write::NONE, Timeline{}, c, detail);
  std::printf("  reference, %s: %s\n", write_name(Write::NONE), detail.c_str());
  if (!ref.complete) return c.result;
  std::string summary;
  for (Write when : {Write::ROLLBACK, Write::RELEASE, Write::ACCEPTED, Write::ANSWERED}) {
    c.prefix = std::string(write_name(when)) + ": ";
    detail.clear();
    mode_case(options, target, when, ref, c, detail);
    std::printf("  %s: %s\n", write_name(when), detail.c_str());
    const size_t at = detail.find("snap_req ");
    summary += (summary.empty() ? "" : "; ") + std::string(write_name(when)) +
               (at == std::string::npos ? "" : ", " + detail.substr(at, detail.find(')', at) + 1 - at));
  }
  c.prefix.clear();
  c.result.detail = summary;
  return c.result;
}
