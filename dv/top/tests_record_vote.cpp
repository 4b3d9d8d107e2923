#include "tests_record_vote.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <map>

#include "check.h"
#include "draw.h"
#include "flm_regs.h"

namespace {

using Check = ResultCheck<RecordVoteResult>;

constexpr uint64_t DATA_BASE = 0x50000000;  // side-effecting window 1, a FIFO data register
constexpr uint32_t DATA_MASK = 0xffff0000u;
constexpr uint64_t DATA_BYTES = 0x10000;
constexpr int DATA_WINDOW = 1;
constexpr int SHORT_LATENCY = 20;  // R of read A, answered before the fault
constexpr int LONG_LATENCY = 400;  // R of read A, still on the bus through the rollback
constexpr uint64_t SEEN = 2;       // D to the rollback start S, and D to the outvote E
constexpr uint64_t COMMIT_AFTER_LAST = 8;  // the commit is in L+8
constexpr uint64_t RESYNC_BOUND = 400;     // outvote E to the main's release, 96 words
constexpr uint64_t PENDING_SHOWS = 2;  // a MODE write with its access phase in A is pending from A+2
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

// The main's port, the system port and the checkpoint handshakes as the pins show
// them. The main's r_ready can be held low, and the checker's is then held STAGGER
// cycles later, so that the ready slice never differs.
class RecordWatch {
 public:
  explicit RecordWatch(Harness& h) : h_(h) {
    h_.cycle_hook = [this](uint64_t cycle, const BlockIn& in, const BlockOut& out) { sample(cycle, in, out); };
  }
  ~RecordWatch() { h_.cycle_hook = nullptr; }
  RecordWatch(const RecordWatch&) = delete;
  RecordWatch& operator=(const RecordWatch&) = delete;

  void hold_r_ready(uint64_t cycle, bool on) {
    holds_.insert({cycle, {HALF_MAIN, on}});
    holds_.insert({cycle + STAGGER, {HALF_CHECKER, on}});
  }

  const TimedAr* presented(uint64_t addr, uint64_t from) const { return find(main_presented, addr, from); }
  const TimedAr* taken(uint64_t addr, uint64_t from) const { return find(main_taken, addr, from); }
  const TimedAr* issued(uint64_t addr, uint64_t from) const { return find(bus_presented, addr, from); }
  size_t on_bus(uint64_t addr, uint64_t from) const {
    size_t count = 0;
    for (const TimedAr& a : bus_presented) count += a.cycle >= from && a.ar.addr == addr;
    return count;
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
  uint64_t release_after(uint64_t cycle) const {
    for (uint64_t c : releases)
      if (c > cycle) return c;
    return 0;
  }
  const Checkpoint* requested_from(uint64_t cycle) const {
    for (const Checkpoint& k : checkpoints)
      if (k.request >= cycle) return &k;
    return nullptr;
  }

  std::vector<TimedAr> main_presented, main_taken, bus_presented, bus_taken;
  std::vector<PortR> main_r;
  std::vector<uint64_t> r_shown;  // r_valid shown to the main
  std::vector<uint64_t> bus_r;    // R beats taken from the system bus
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
    if (out.axi.r_ready && in.axi_rsp.r_valid) bus_r.push_back(cycle);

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
// The data register behind window 1, irq_i driven so that the mask shows, the
// timer and the repeat limit off, then the mode entered.
bool bring_up(Check& c, Harness& h, Mode mode, int latency) {
  h.device->add_data_register(DATA_BASE, DATA_BYTES);
  h.device->set_read_latency(latency, latency);
  h.irq_lines = 0x5;
  reset_block(h);
  bool refused = h.write_reg(reg::KEY, reg::KEY_OPEN_VALUE);
  refused |= h.write_reg(reg::SE_BASE0 + 8 * DATA_WINDOW, uint32_t(DATA_BASE));
  refused |= h.write_reg(reg::SE_MASK0 + 8 * DATA_WINDOW, DATA_MASK);
  refused |= h.write_reg(reg::SE_EN, 1u << DATA_WINDOW);
  refused |= h.write_reg(reg::CKPT_TIMER, 0);
  refused |= h.write_reg(reg::RB_LIMIT, 0);
  c.expect(!refused, "a configuration write was refused");
  if (!c.expect(h.set_mode(mode, CHANGE_LIMIT), std::string(mode_name(mode)) + " mode not entered")) return false;
  h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);
  return true;
}

uint32_t counter(Harness& h, uint32_t addr) { return h.read_reg(addr) & FLM_COUNT_MASK; }

// READ A
struct ReadA {
  size_t index = 0;
  uint64_t addr = 0, id = 0;
  uint64_t taken = 0;
};

bool find_read(Check& c, Harness& h, ReadA& a) {
  std::vector<size_t> loads;
  for (size_t i = 0; i < h.main_log.insns.size(); i++)
    if (h.main_log.insns[i].load && h.main_log.insns[i].addr - DATA_BASE < DATA_BYTES) loads.push_back(i);
  if (!c.expect(loads.size() == 1, "the program has " + num(loads.size()) + " data register loads, expected 1"))
    return false;
  a.index = loads[0];
  a.addr = h.main_log.insns[a.index].addr;
  // the device answers the first read of its data register with its first value
  h.model->expect_load(a.index, AxiPeripheral::data_value(0));
  return true;
}

// Read A through its own checkpoint to the bus, and on to its answer when answered is set
bool run_read(Check& c, Harness& h, RecordWatch& w, ReadA& a, bool answered) {
  if (!c.expect(h.main->index() < a.index, "read A reached before the mode was entered")) return false;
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
  reached = h.run_until(500, [&] {
    const TimedAr* bus = w.issued(a.addr, a.taken);
    return bus && std::any_of(w.bus_taken.begin(), w.bus_taken.end(),
                              [&](const TimedAr& t) { return t.cycle >= bus->cycle && t.ar.addr == a.addr; });
  });
  if (!c.expect(reached, "read A accepted in " + num(a.taken) + " never taken by the bus")) return false;
  if (answered) {
    reached = h.run_until(2000, [&] { return !w.answers(a.taken).empty(); });
    if (!c.expect(reached, "read A never answered to the main")) return false;
    const PortR r = w.answers(a.taken).front();
    c.expect(r.id == a.id && r.data == AxiPeripheral::data_value(0) && r.resp == 0 && r.last,
             "read A answered with ID " + num(r.id) + " data " + hex(r.data) + " resp " + num(r.resp) +
                 ", expected the device's first value " + hex(AxiPeripheral::data_value(0)));
  }
  // no checkpoint since read A's own, so a rollback restores the state before it
  c.expect(!h.commits.empty() && h.commits.back().index == a.index,
           "the last commit restarts at index " + num(h.commits.empty() ? 0 : h.commits.back().index) +
               ", read A is at " + num(a.index));
  return true;
}

// ROLLBACK WITH A MODE WRITE
// Bit 5 of retire.pc flipped in the checker, or in the main, whose fault rolls back
// in voting too. The MODE write comes while the halves are in reset.
struct Rollback {
  uint64_t d = 0, s = 0, write = 0, release = 0;
};

bool rollback_with_write(Check& c, Harness& h, RecordWatch& w, bool main, Mode from, Mode target, Rollback& r,
                         const std::function<void()>& in_reset = nullptr) {
  h.fault_window = true;
  const size_t faults = h.faults.size();
  FaultPlan plan;
  plan.earliest = h.cycle();
  plan.main = main;
  plan.slice = S_RETIRE;
  plan.bit = RETIRE_PC_BIT;
  h.plan_fault(plan);
  h.run_until(10, [&] { return h.faults.size() > faults; });
  if (!c.expect(h.faults.size() > faults, "the planned fault was not injected")) return false;
  r.d = h.faults.back().diverge_cycle;
  r.s = r.d + SEEN;
  h.run_until(200, [&] { return h.main_in_reset(); });
  if (!c.expect(h.main_in_reset(), "the halves were not reset after D = " + num(r.d))) return false;

  r.write = h.cycle() + 1;
  c.expect(!h.write_reg(reg::MODE, target), "MODE write refused");
  if (in_reset) in_reset();
  h.run_until(4, [&] { return h.cycle() >= r.write + PENDING_SHOWS; });
  const uint32_t mode = h.read_reg(reg::MODE);
  c.expect((mode & FLM_MODE_MASK) == from && (mode & FLM_MODE_PENDING),
           "MODE reads 0x" + hex(mode) + " in the rollback, expected mode " + num(from) + " with the change pending");

  const bool released = h.run_until(8000, [&] { return h.rst_req() || w.release_after(r.s); });
  r.release = w.release_after(r.s);
  if (!c.expect(released && r.release && !h.rst_req(), "the rollback of D = " + num(r.d) + " did not release the main"))
    return false;
  h.fault_window = false;
  const bool edge = std::find(h.err_edges.begin(), h.err_edges.end(), r.d + PIN_LATENCY) != h.err_edges.end();
  c.expect(edge, "no err_o edge in D+3 = " + num(r.d + PIN_LATENCY));
  return true;
}

// CHECKS
void expect_waiting(Check& c, Harness& h, Mode effective, const std::string& when) {
  const uint32_t mode = h.read_reg(reg::MODE);
  const uint32_t status = h.read_reg(reg::STATUS);
  c.expect((mode & FLM_MODE_MASK) == effective && (mode & FLM_MODE_PENDING),
           "MODE reads 0x" + hex(mode) + " " + when + ", expected mode " + num(effective) + " with the change pending");
  c.expect(status & FLM_STATUS_MODE_PENDING, "STATUS reads 0x" + hex(status) + " " + when + ", expected bit 7 set");
}

// main_irq_o forced to 0 exactly in [first, last]
void expect_mask(Check& c, Harness& h, uint64_t first, uint64_t last) {
  const std::vector<uint64_t>& masked = h.irq_masked_cycles;
  const bool exact = masked.size() == last - first + 1 && masked.front() == first;
  const std::string seen = masked.empty() ? "in no cycle"
                                          : "from " + num(masked.front()) + " to " + num(masked.back()) + " (" +
                                                num(masked.size()) + " cycles)";
  c.expect(exact, "main_irq_o forced to 0 with irq_i set " + seen + ", expected from S+1 = " + num(first) +
                      " to the re-run answer in " + num(last));
}

// Read A once at the device and once on axi_req_o in the whole run, and the
// re-run read answered once after from, with A's data
void expect_once(Check& c, Harness& h, RecordWatch& w, const ReadA& a, uint64_t from, const std::string& when) {
  const std::vector<AxiPeripheral::DataRead>& reads = h.device->data_reads;
  c.expect(reads.size() == 1, "the device saw " + num(reads.size()) + " data register reads, expected read A once");
  const size_t issued = w.on_bus(a.addr, 0);
  c.expect(issued == 1, "read A on axi_req_o " + num(issued) + " times, expected once");
  const std::vector<PortR> answers = w.answers(from);
  c.expect(answers.size() == 1,
           "the re-run read answered " + num(answers.size()) + " times " + when + ", expected once");
  if (answers.empty()) return;
  const PortR& r = answers.front();
  c.expect(r.id == a.id && r.data == AxiPeripheral::data_value(0) && r.resp == 0 && r.last,
           "the re-run read answered in " + num(r.cycle) + " with ID " + num(r.id) + " data " + hex(r.data) +
               " resp " + num(r.resp) + " last " + num(r.last) + ", expected read A's record " +
               hex(AxiPeripheral::data_value(0)));
}

// a cycle against h, the main's handshake of the re-run answer
std::string from_answer(uint64_t cycle, uint64_t answer) {
  return cycle >= answer ? "h+" + num(cycle - answer) : "h-" + num(answer - cycle);
}

void expect_no_fault(Check& c, Harness& h) {
  c.expect(!h.rst_req_seen, "rst_req_o rose in " + num(h.rst_req_rise));
  const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
  c.expect(cause == CAUSE_NONE, "FAULT_CAUSE is " + num(cause) + ", expected CAUSE_NONE");
}

// EXIT FROM VOTING
// The change's checkpoint is the first one requested from cycle from, and its
// snap_req rises in h+3. MODE is read back to back from L on, because the exit takes
// effect in C+1, which is also where thd_rst_no must fall.
struct Exit {
  uint64_t request = 0, commit = 0, first_new = 0, fall = 0;
};

void follow_exit(Check& c, Harness& h, RecordWatch& w, Mode target, uint64_t from, uint64_t answer, Exit& e) {
  const bool streamed = h.run_until(CHANGE_LIMIT, [&] {
    const Checkpoint* k = w.requested_from(from);
    return h.rst_req() || (k && k->last);
  });
  const Checkpoint* found = w.requested_from(from);
  if (!c.expect(streamed && found && found->last, "no mode-change checkpoint streamed after " + num(from))) return;
  const Checkpoint k = *found;
  e.request = k.request;
  e.commit = k.commit();
  c.expect(k.halt, "halt did not rise with the snap_req of " + num(k.request) + ", not a mode-change checkpoint");
  c.expect(k.request == answer + 3, "snap_req of the change rose in " + num(k.request) + ", expected h+3 = " +
                                        num(answer + 3) + " after the main took the re-run answer");

  std::string wrong;
  for (int i = 0; i < 300 && !h.rst_req(); i++) {
    const uint64_t setup = h.cycle();
    const uint32_t value = h.read_reg(reg::MODE);
    const uint32_t effective = value & FLM_MODE_MASK;
    if (effective == uint32_t(target) && !e.first_new) {
      e.first_new = setup;
      h.mode = target;
    }
    // an exit from voting takes effect in the cycle after the commit
    const uint32_t want = setup > e.commit ? uint32_t(target) : uint32_t(MODE_VOTING);
    if (effective != want && wrong.empty())
      wrong = "MODE read set up in C" + std::string(setup >= e.commit ? "+" : "-") +
              num(setup >= e.commit ? setup - e.commit : e.commit - setup) + " shows mode " + num(effective);
    if (e.first_new && !(value & FLM_MODE_PENDING)) break;
  }
  c.expect(wrong.empty(), wrong + " (commit C = " + num(e.commit) + ")");
  if (!c.expect(e.first_new != 0, std::string(mode_name(target)) + " never became effective")) return;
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
    const bool shown = h.run_until(2000, [&] { return h.rst_req() || RecordWatch::first_from(w.r_shown, r.release); });
    const uint64_t first_shown = RecordWatch::first_from(w.r_shown, r.release);
    if (!c.expect(shown && first_shown, "the re-run read was never answered")) {
      c.take(h.errors);
      continue;
    }
    w.hold_r_ready(first_shown + hold, false);
    expect_waiting(c, h, MODE_VOTING, "while the re-run answer waits");
    const bool taken = h.run_until(hold + 100, [&] { return !w.answers(r.release).empty(); });
    if (!c.expect(taken, "the main never took the re-run answer")) {
      c.take(h.errors);
      continue;
    }
    const uint64_t answer = w.answers(r.release).front().cycle;

    Exit e;
    follow_exit(c, h, w, target, r.release, answer, e);
    expect_once(c, h, w, a, r.release, "after the rollback");
    expect_mask(c, h, r.s + 1, answer);
    expect_no_fault(c, h);
    c.take(h.errors);
    detail += std::string("; ") + mode_name(target) + ": release " + num(r.release) + ", h " + num(answer) +
              ", snap_req " + from_answer(e.request, answer) + ", commit " + num(e.commit) +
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
  expect_waiting(c, h, MODE_VOTING, "after the release, with the re-run read at the port");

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
  const size_t faults = h.faults.size();
  FaultPlan plan;
  plan.earliest = h.cycle();
  plan.third = third;
  plan.slice = S_RETIRE;
  plan.bit = RETIRE_PC_BIT;
  h.plan_fault(plan);
  h.run_until(10, [&] { return h.faults.size() > faults; });
  if (!c.expect(h.faults.size() > faults, "the outvote's flip was not injected")) {
    c.take(h.errors);
    return c.result;
  }
  const uint64_t d = h.faults.back().diverge_cycle;
  const uint64_t e = d + SEEN;
  h.run_until(10, [&] { return h.cycle() > d + PIN_LATENCY; });
  const bool edge = std::find(h.err_edges.begin(), h.err_edges.end(), d + PIN_LATENCY) != h.err_edges.end();
  c.expect(edge, "no err_o edge in D+3 = " + num(d + PIN_LATENCY) + " for the outvote");
  const size_t restores = h.restore_cycles.size(), chk_restores = h.chk_restore_cycles.size();
  const size_t thd_restores = h.thd_restore_cycles.size();
  expect_waiting(c, h, MODE_VOTING, "in the resynchronization");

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
  Exit exit;
  follow_exit(c, h, w, MODE_FAIL_SILENT, resync.request + 1, answer, exit);
  expect_once(c, h, w, a, r.release, "after the rollback");
  expect_mask(c, h, r.s + 1, answer);
  expect_no_fault(c, h);
  c.expect(counter(h, FLM_REG_CNT_VOTED) == 1, "CNT_VOTED is not 1");
  c.expect(counter(h, reg::CNT_ROLLBACK) == 1, "CNT_ROLLBACK is not 1");
  c.take(h.errors);
  c.result.detail = std::string(HALF_NAMES[odd]) + " outvoted " + num(gap) + " cycles before the bus answer, E " +
                    num(e) + ", resynchronization " + num(resync_release - e) + " cycles, h " + num(answer) +
                    ", change snap_req " + from_answer(exit.request, answer) +
                    ", thd_rst_no fell " + num(exit.fall);
  return c.result;
}
