#include "tests_record_review.h"

#include <algorithm>
#include <cstdio>
#include <map>

#include "check.h"
#include "draw.h"
#include "flm_regs.h"

namespace {

using Check = ResultCheck<RecordReviewResult>;

constexpr uint64_t DATA_BASE = 0x50000000;  // side-effecting window 1, a FIFO data register
constexpr uint32_t DATA_MASK = 0xffff0000u;
constexpr uint64_t DATA_BYTES = 0x10000;
constexpr int DATA_WINDOW = 1;
constexpr int READ_LATENCY = 20;
constexpr uint64_t SEEN = 2;               // D to the rollback start S
constexpr uint64_t COMMIT_AFTER_LAST = 8;  // the commit is in L+8
constexpr uint64_t LAST_ABANDONING = 5;    // a mismatch with D up to L+5 abandons the checkpoint
constexpr uint64_t PENDING_SHOWS = 2;      // a MODE write with its access phase in A is pending from A+2
constexpr uint64_t WRITE_TO_REQUEST = 3;   // snap_req in A+3 for a MODE write, P+3 for CKPT_REQ
constexpr uint64_t RELEASE_TO_REQUEST = 2;  // snap_req in H+2 with no record pending
constexpr uint64_t ANSWER_TO_REQUEST = 3;   // snap_req in h+3 after the wait
constexpr uint64_t CHANGE_LIMIT = 20000;
constexpr int RETIRE_PC_BIT = 70 + 5;  // bit 5 of retire.pc in the packed retire port
constexpr uint32_t CAUSE_NONE = 0;

const char* mode_name(Mode mode) {
  static const char* const names[] = {"fail-silent", "rollback", "split", "voting"};
  return names[mode];
}

// PORT WATCH
struct TimedAr {
  uint64_t cycle;
  AxiAx ar;
};

struct PortR {
  uint64_t cycle, id, data, resp;
  bool last;
};

struct Checkpoint {
  uint64_t request = 0;  // snap_req rises
  uint64_t ack = 0;      // the main's snap_ack
  uint64_t last = 0;     // L, the main's ckpt_last word accepted
  bool halt = false;     // halt raised with snap_req
  uint64_t commit() const { return last ? last + COMMIT_AFTER_LAST : 0; }
};

class ReviewWatch {
 public:
  explicit ReviewWatch(Harness& h) : h_(h) {
    h_.cycle_hook = [this](uint64_t cycle, const BlockIn& in, const BlockOut& out) { sample(cycle, in, out); };
  }
  ~ReviewWatch() { h_.cycle_hook = nullptr; }
  ReviewWatch(const ReviewWatch&) = delete;
  ReviewWatch& operator=(const ReviewWatch&) = delete;

  // The checker's r_ready is held STAGGER cycles after the main's, so the ready
  // slice never differs.
  void hold_r_ready(uint64_t cycle, bool on) {
    holds_.insert({cycle, {HALF_MAIN, on}});
    holds_.insert({cycle + STAGGER, {HALF_CHECKER, on}});
  }

  const TimedAr* presented(uint64_t addr, uint64_t from) const { return find(main_presented, addr, from); }
  const TimedAr* taken(uint64_t addr, uint64_t from) const { return find(main_taken, addr, from); }
  size_t on_bus(uint64_t addr) const {
    return size_t(std::count_if(bus_presented.begin(), bus_presented.end(),
                                [&](const TimedAr& a) { return a.ar.addr == addr; }));
  }
  bool bus_took(uint64_t addr, uint64_t from) const {
    return std::any_of(bus_taken.begin(), bus_taken.end(),
                       [&](const TimedAr& a) { return a.cycle >= from && a.ar.addr == addr; });
  }
  std::vector<PortR> answers(uint64_t from) const {
    std::vector<PortR> list;
    for (const PortR& r : main_r)
      if (r.cycle >= from) list.push_back(r);
    return list;
  }
  static uint64_t first_from(const std::vector<uint64_t>& cycles, uint64_t from) {
    for (uint64_t c : cycles)
      if (c >= from) return c;
    return 0;
  }
  const Checkpoint* requested_from(uint64_t cycle) const {
    for (const Checkpoint& k : checkpoints)
      if (k.request >= cycle) return &k;
    return nullptr;
  }

  std::vector<TimedAr> main_presented, main_taken, bus_presented, bus_taken;
  std::vector<PortR> main_r;
  std::vector<uint64_t> r_shown;
  std::vector<Checkpoint> checkpoints;
  std::vector<uint64_t> releases, halt_rises;

 private:
  static const TimedAr* find(const std::vector<TimedAr>& list, uint64_t addr, uint64_t from) {
    for (const TimedAr& a : list)
      if (a.cycle >= from && a.ar.addr == addr) return &a;
    return nullptr;
  }

  void sample(uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    for (auto it = holds_.lower_bound(cycle); it != holds_.end() && it->first == cycle; ++it) {
      CoreHalf& half = it->second.first == HALF_MAIN ? *h_.main : *h_.chk;
      half.hold_ready(false, it->second.second);
    }

    // MAIN PORT
    const bool live = in.rst_n && out.main_rst_n;
    const bool ar = live && in.main_axi.ar_valid;
    if (ar && !main_waiting_) main_presented.push_back({cycle, in.main_axi.ar});
    main_waiting_ = ar && !out.main_axi.ar_ready;
    if (ar && out.main_axi.ar_ready) main_taken.push_back({cycle, in.main_axi.ar});
    if (live && out.main_axi.r_valid) r_shown.push_back(cycle);
    if (live && in.main_axi.r_ready && out.main_axi.r_valid)
      main_r.push_back({cycle, out.main_axi.r_id, out.main_axi.r_data, out.main_axi.r_resp, out.main_axi.r_last});

    // SYSTEM PORT
    if (out.axi.ar_valid && !bus_waiting_) bus_presented.push_back({cycle, out.axi.ar});
    bus_waiting_ = out.axi.ar_valid && !in.axi_rsp.ar_ready;
    if (out.axi.ar_valid && in.axi_rsp.ar_ready) bus_taken.push_back({cycle, out.axi.ar});

    // CHECKPOINTS AND RELEASES
    if (!in.rst_n) {
      snap_req_ = halt_ = false;
      return;
    }
    if (out.main_ctrl.snap_req && !snap_req_) {
      checkpoints.push_back(Checkpoint{});
      checkpoints.back().request = cycle;
      checkpoints.back().halt = out.main_ctrl.halt;
    }
    snap_req_ = out.main_ctrl.snap_req;
    if (!checkpoints.empty()) {
      Checkpoint& k = checkpoints.back();
      if (!k.ack && in.main_stat.snap_ack && out.main_ctrl.snap_req) k.ack = cycle;
      if (k.ack && !k.last && in.main_stat.ckpt_valid && in.main_stat.ckpt_last && out.main_ctrl.ckpt_ready)
        k.last = cycle;
    }
    if (halt_ && !out.main_ctrl.halt) releases.push_back(cycle);
    if (!halt_ && out.main_ctrl.halt) halt_rises.push_back(cycle);
    halt_ = out.main_ctrl.halt;
  }

  Harness& h_;
  std::multimap<uint64_t, std::pair<Half, bool>> holds_;
  bool main_waiting_ = false, bus_waiting_ = false, snap_req_ = false, halt_ = false;
};

// BRING-UP
// The data register behind window 1, irq_i driven so that a mask shows, the timer
// and the repeat limit off, then rollback mode entered.
bool bring_up(Check& c, Harness& h) {
  h.device->add_data_register(DATA_BASE, DATA_BYTES);
  h.device->set_read_latency(READ_LATENCY, READ_LATENCY);
  h.irq_lines = 0x5;
  reset_block(h);
  bool refused = h.write_reg(reg::KEY, reg::KEY_OPEN_VALUE);
  refused |= h.write_reg(reg::SE_BASE0 + 8 * DATA_WINDOW, uint32_t(DATA_BASE));
  refused |= h.write_reg(reg::SE_MASK0 + 8 * DATA_WINDOW, DATA_MASK);
  refused |= h.write_reg(reg::SE_EN, 1u << DATA_WINDOW);
  refused |= h.write_reg(reg::CKPT_TIMER, 0);
  refused |= h.write_reg(reg::RB_LIMIT, 0);
  c.expect(!refused, "a configuration write was refused");
  if (!c.expect(h.set_mode(MODE_ROLLBACK, CHANGE_LIMIT), "rollback mode not entered")) return false;
  h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);
  return true;
}

uint32_t counter(Harness& h, uint32_t addr) { return h.read_reg(addr) & FLM_COUNT_MASK; }

// READ A
struct ReadA {
  size_t index = 0;
  uint64_t addr = 0, id = 0;
  uint64_t taken = 0, answer = 0;
};

bool find_read(Check& c, Harness& h, ReadA& a) {
  std::vector<size_t> loads;
  for (size_t i = 0; i < h.main_log.insns.size(); i++)
    if (h.main_log.insns[i].load && h.main_log.insns[i].addr - DATA_BASE < DATA_BYTES) loads.push_back(i);
  if (!c.expect(loads.size() == 1, "the program has " + num(loads.size()) + " data register loads, expected 1"))
    return false;
  a.index = loads[0];
  a.addr = h.main_log.insns[a.index].addr;
  // the first read of the data register returns its first value
  h.model->expect_load(a.index, AxiPeripheral::data_value(0));
  return true;
}

// Read A through its own checkpoint, the bus and its answer to the main
bool run_read(Check& c, Harness& h, ReviewWatch& w, ReadA& a) {
  if (!c.expect(h.main->index() < a.index, "read A reached before rollback mode was entered")) return false;
  bool reached = h.run_until(40000, [&] { return h.rst_req() || w.taken(a.addr, 0) != nullptr; });
  if (!c.expect(reached && w.taken(a.addr, 0), "read A not accepted")) return false;
  const uint64_t first = w.presented(a.addr, 0)->cycle;
  a.taken = w.taken(a.addr, 0)->cycle;
  a.id = w.taken(a.addr, 0)->ar.id;
  bool own = false;
  for (const Checkpoint& k : w.checkpoints)
    own |= k.ack >= first && k.ack < a.taken && k.commit() && k.commit() < a.taken;
  c.expect(own, "read A presented in " + num(first) + " accepted in " + num(a.taken) +
                    " without the commit of a checkpoint whose snap_ack came while it waited");
  reached = h.run_until(2000, [&] { return h.rst_req() || !w.answers(a.taken).empty(); });
  if (!c.expect(reached && !w.answers(a.taken).empty(), "read A never answered to the main")) return false;
  const PortR r = w.answers(a.taken).front();
  a.answer = r.cycle;
  c.expect(r.id == a.id && r.data == AxiPeripheral::data_value(0) && r.resp == 0 && r.last,
           "read A answered with ID " + num(r.id) + " data " + hex(r.data) + " resp " + num(r.resp) +
               ", expected the device's first value " + hex(AxiPeripheral::data_value(0)));
  c.expect(w.bus_took(a.addr, a.taken), "read A answered without a bus handshake");
  c.expect(!h.commits.empty() && h.commits.back().index == a.index,
           "the last commit restarts at index " + num(h.commits.empty() ? 0 : h.commits.back().index) +
               ", read A is at " + num(a.index));
  return true;
}

// CHECKER FLIP
// Bit 5 of the checker's retire.pc, driven in cycle d
bool flip_checker(Check& c, Harness& h, uint64_t d, uint64_t& seen) {
  const size_t faults = h.faults.size();
  FaultPlan plan;
  plan.earliest = d;
  plan.slice = S_RETIRE;
  plan.bit = RETIRE_PC_BIT;
  h.plan_fault(plan);
  h.run_until(d + 4 - std::min(d, h.cycle()), [&] { return h.faults.size() > faults; });
  if (!c.expect(h.faults.size() > faults, "the planned flip was not injected")) return false;
  seen = h.faults.back().diverge_cycle;
  return c.expect(seen == d, "stimulus: the flip diverged in " + num(seen) + ", planned for " + num(d));
}

// CHECKS
void expect_pending(Check& c, Harness& h, Mode effective, const std::string& when) {
  const uint32_t mode = h.read_reg(reg::MODE);
  const uint32_t status = h.read_reg(reg::STATUS);
  c.expect((mode & FLM_MODE_MASK) == effective && (mode & FLM_MODE_PENDING),
           "MODE reads 0x" + hex(mode) + " " + when + ", expected mode " + num(effective) + " with the change pending");
  c.expect(status & FLM_STATUS_MODE_PENDING, "STATUS reads 0x" + hex(status) + " " + when + ", expected bit 7 set");
}

void expect_no_fault(Check& c, Harness& h) {
  c.expect(!h.rst_req_seen, "rst_req_o rose in " + num(h.rst_req_rise));
  const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
  c.expect(cause == CAUSE_NONE, "FAULT_CAUSE is " + num(cause) + ", expected CAUSE_NONE");
}

// Read A at the device once and on axi_req_o once over the whole run
void expect_device_once(Check& c, Harness& h, const ReviewWatch& w, const ReadA& a) {
  const size_t reads = h.device->data_reads.size();
  c.expect(reads == 1, "the device saw " + num(reads) + " data register reads, expected read A once");
  const size_t issued = w.on_bus(a.addr);
  c.expect(issued == 1, "read A on axi_req_o " + num(issued) + " times, expected once");
}

std::string against(uint64_t cycle, uint64_t base, const char* name) {
  return cycle >= base ? std::string(name) + "+" + num(cycle - base) : std::string(name) + "-" + num(base - cycle);
}

// THE MODE CHANGE
// The change's checkpoint is the first one requested from cycle from, and its snap_req
// and halt must rise in want. MODE is read back to back from L on, because the new mode
// is effective from C+1.
struct Change {
  uint64_t request = 0, commit = 0, first_new = 0;
};

void follow_change(Check& c, Harness& h, ReviewWatch& w, Mode target, uint64_t from, uint64_t want,
                   const std::string& want_name, Change& change) {
  const bool streamed = h.run_until(CHANGE_LIMIT, [&] {
    const Checkpoint* k = w.requested_from(from);
    return h.rst_req() || (k && k->last);
  });
  const Checkpoint* found = w.requested_from(from);
  if (!c.expect(streamed && found && found->last, "no mode-change checkpoint streamed after " + num(from))) return;
  const Checkpoint k = *found;
  change.request = k.request;
  change.commit = k.commit();
  const uint64_t halt_rise = ReviewWatch::first_from(w.halt_rises, from);
  c.expect(k.request == want && k.halt && halt_rise == want,
           "the change's snap_req rose in " + num(k.request) + " and halt in " + num(halt_rise) + ", expected " +
               want_name + " = " + num(want) + " for both");

  std::string wrong;
  for (int i = 0; i < 300 && !h.rst_req(); i++) {
    const uint64_t setup = h.cycle();
    const uint32_t value = h.read_reg(reg::MODE);
    const uint32_t effective = value & FLM_MODE_MASK;
    if (effective == uint32_t(target) && !change.first_new) {
      change.first_new = setup;
      h.mode = target;
    }
    const uint32_t expected = setup > change.commit ? uint32_t(target) : uint32_t(MODE_ROLLBACK);
    if (effective != expected && wrong.empty())
      wrong = "MODE read set up in " + against(setup, change.commit, "C") + " shows mode " + num(effective);
    if (change.first_new && !(value & FLM_MODE_PENDING)) break;
  }
  c.expect(wrong.empty(), wrong + " (commit C = " + num(change.commit) + ")");
  if (!c.expect(change.first_new != 0, std::string(mode_name(target)) + " never became effective")) return;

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
    ReviewWatch w(h);
    if (!bring_up(c, h) || !run_read(c, h, w, a)) {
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
    const uint64_t first_halt = ReviewWatch::first_from(w.halt_rises, write);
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
    h.run_until(200, [&] { return h.main_in_reset(); });
    if (!c.expect(h.main_in_reset(), "the halves were not reset after D = " + num(d))) {
      c.take(h.errors);
      continue;
    }
    const Checkpoint abandoned = *w.requested_from(write);
    c.expect(!abandoned.last || d <= abandoned.last + LAST_ABANDONING,
             "stimulus: D = " + num(d) + " is after L+5 of the change's checkpoint (L = " + num(abandoned.last) + ")");
    w.hold_r_ready(h.cycle(), true);
    expect_pending(c, h, MODE_ROLLBACK, "in the rollback");

    const bool released = h.run_until(8000, [&] { return h.rst_req() || ReviewWatch::first_from(w.releases, s); });
    const uint64_t release = ReviewWatch::first_from(w.releases, s);
    if (!c.expect(released && release, "the rollback of D = " + num(d) + " did not release the main")) {
      c.take(h.errors);
      continue;
    }
    h.fault_window = false;
    const bool edge = std::find(h.err_edges.begin(), h.err_edges.end(), d + PIN_LATENCY) != h.err_edges.end();
    c.expect(edge, "no err_o edge in D+3 = " + num(d + PIN_LATENCY));
    c.expect(counter(h, reg::CNT_COMMIT) == commits, "the change's checkpoint committed before S = " + num(s));
    c.expect(counter(h, reg::CNT_TORN) == torn + 1,
             "CNT_TORN moved by " + num(counter(h, reg::CNT_TORN) - torn) + ", expected 1 for the abandoned slot");

    // THE WAIT FOR h
    const bool shown = h.run_until(2000, [&] { return h.rst_req() || ReviewWatch::first_from(w.r_shown, release); });
    const uint64_t first_shown = ReviewWatch::first_from(w.r_shown, release);
    if (!c.expect(shown && first_shown, "the re-run read was never answered")) {
      c.take(h.errors);
      continue;
    }
    w.hold_r_ready(first_shown + hold, false);
    expect_pending(c, h, MODE_ROLLBACK, "while the re-run answer waits");
    c.expect(!(h.read_reg(reg::IRQ_STATUS) & FLM_IRQ_MODE_DONE), "IRQ_MODE_DONE set while the change waits");
    const bool taken = h.run_until(hold + 100, [&] { return !w.answers(release).empty(); });
    if (!c.expect(taken, "the main never took the re-run answer")) {
      c.take(h.errors);
      continue;
    }
    const uint64_t answer = w.answers(release).front().cycle;

    // THE CHANGE AND THE RECORD
    Change change;
    follow_change(c, h, w, target, release, answer + ANSWER_TO_REQUEST, "h+3", change);
    const TimedAr* rerun = w.taken(a.addr, release);
    c.expect(rerun && rerun->cycle < answer, "the re-run read was not accepted before its answer in h = " +
                                                 num(answer));
    const std::vector<PortR> answers = w.answers(release);
    c.expect(answers.size() == 1, "the main took " + num(answers.size()) + " R beats after the release, expected 1");
    const PortR& r = answers.front();
    c.expect(r.id == a.id && r.data == AxiPeripheral::data_value(0) && r.resp == 0 && r.last,
             "the re-run read answered with ID " + num(r.id) + " data " + hex(r.data) + " resp " + num(r.resp) +
                 " last " + num(r.last) + ", expected read A's record " + hex(AxiPeripheral::data_value(0)));
    expect_device_once(c, h, w, a);
    const std::vector<uint64_t>& masked = h.irq_masked_cycles;
    c.expect(masked.size() == answer - s && !masked.empty() && masked.front() == s + 1,
             "main_irq_o forced to 0 " +
                 (masked.empty() ? std::string("in no cycle")
                                 : "from " + num(masked.front()) + " to " + num(masked.back()) + " (" +
                                       num(masked.size()) + " cycles)") +
                 ", expected from S+1 = " + num(s + 1) + " to h = " + num(answer));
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
  ReviewWatch w(h);
  if (!bring_up(c, h) || !run_read(c, h, w, a)) {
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
  h.run_until(200, [&] { return h.main_in_reset(); });
  if (!c.expect(h.main_in_reset(), "the halves were not reset after D = " + num(d))) {
    c.take(h.errors);
    return c.result;
  }
  const uint64_t write = h.cycle() + 1;
  c.expect(!h.write_reg(reg::MODE, MODE_FAIL_SILENT), "MODE write refused");
  h.run_until(4, [&] { return h.cycle() >= write + PENDING_SHOWS; });
  expect_pending(c, h, MODE_ROLLBACK, "in the rollback");

  const bool released = h.run_until(8000, [&] { return h.rst_req() || ReviewWatch::first_from(w.releases, s); });
  const uint64_t release = ReviewWatch::first_from(w.releases, s);
  if (!c.expect(released && release, "the rollback of D = " + num(d) + " did not release the main")) {
    c.take(h.errors);
    return c.result;
  }
  h.fault_window = false;
  const bool edge = std::find(h.err_edges.begin(), h.err_edges.end(), d + PIN_LATENCY) != h.err_edges.end();
  c.expect(edge, "no err_o edge in D+3 = " + num(d + PIN_LATENCY));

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
  const uint64_t masked = ReviewWatch::first_from(h.irq_masked_cycles, s + 1);
  c.expect(!masked, "main_irq_o forced to 0 in " + num(masked) + ", after S = " + num(s) + " found no record");
  expect_no_fault(c, h);
  c.expect(counter(h, reg::CNT_ROLLBACK) == 1, "CNT_ROLLBACK is not 1");
  c.take(h.errors);
  c.result.detail = "CKPT_REQ " + num(gap) + " cycles after A's answer, A taken " + num(a.taken) + ", snap_ack " +
                    num(k.ack) + ", L " + num(k.last) + ", C = S = " + num(s) + ", MODE write " + num(write) +
                    ", release " + num(release) + ", snap_req " + against(change.request, release, "H");
  return c.result;
}
