#pragma once

#include <algorithm>
#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "check.h"
#include "flm_regs.h"
#include "harness.h"

namespace se_record {

constexpr uint64_t DATA_BASE = 0x50000000;  // side-effecting window 1, a FIFO data register
constexpr uint32_t DATA_MASK = 0xffff0000u;
constexpr uint64_t DATA_BYTES = 0x10000;
constexpr int DATA_WINDOW = 1;
constexpr uint64_t SEEN = 2;               // D to the rollback start S, and D to an outvote E
constexpr uint64_t COMMIT_AFTER_LAST = 8;  // the commit is in L+8
constexpr uint64_t PENDING_SHOWS = 2;      // a MODE write with its access phase in A is pending from A+2
constexpr uint64_t CHANGE_LIMIT = 20000;
constexpr int RETIRE_PC_BIT = 70 + 5;  // bit 5 of retire.pc in the packed retire port
constexpr uint32_t CAUSE_NONE = 0;

inline const char* mode_name(Mode mode) {
  static const char* const names[] = {"fail-silent", "rollback", "split", "voting"};
  return names[mode];
}

// a cycle against a named one, as in h+3 or C-1
inline std::string against(uint64_t cycle, uint64_t base, const char* name) {
  return cycle >= base ? std::string(name) + "+" + num(cycle - base) : std::string(name) + "-" + num(base - cycle);
}

inline uint32_t counter(Harness& h, uint32_t addr) { return h.read_reg(addr) & FLM_COUNT_MASK; }

inline bool err_edge_in(const Harness& h, uint64_t cycle) {
  return std::find(h.err_edges.begin(), h.err_edges.end(), cycle) != h.err_edges.end();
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
  const TimedAr* bus_took(uint64_t addr, uint64_t from) const { return find(bus_taken, addr, from); }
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
// timer and the repeat limit off, then the mode entered
template <typename Result>
bool bring_up(ResultCheck<Result>& c, Harness& h, Mode mode, int latency) {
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

// READ A
struct ReadA {
  size_t index = 0;
  uint64_t addr = 0, id = 0;
  uint64_t taken = 0;
};

template <typename Result>
bool find_read(ResultCheck<Result>& c, Harness& h, ReadA& a) {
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

// An R beat taken by the main for read A or its re-run: A's ID, the device's first value,
// OKAY and last
template <typename Result>
void expect_a_answer(ResultCheck<Result>& c, const PortR& r, const ReadA& a, const std::string& what) {
  c.expect(r.id == a.id && r.data == AxiPeripheral::data_value(0) && r.resp == 0 && r.last,
           what + " answered in " + num(r.cycle) + " with ID " + num(r.id) + " data " + hex(r.data) + " resp " +
               num(r.resp) + " last " + num(r.last) + ", expected ID " + num(a.id) + " and the device's first value " +
               hex(AxiPeripheral::data_value(0)));
}

// Read A through its own checkpoint to the bus, and on to its answer when answered is set
template <typename Result>
bool run_read(ResultCheck<Result>& c, Harness& h, RecordWatch& w, ReadA& a, bool answered) {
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
    return bus && w.bus_took(a.addr, bus->cycle);
  });
  if (!c.expect(reached, "read A accepted in " + num(a.taken) + " never taken by the bus")) return false;
  if (answered) {
    reached = h.run_until(2000, [&] { return h.rst_req() || !w.answers(a.taken).empty(); });
    if (!c.expect(reached && !w.answers(a.taken).empty(), "read A never answered to the main")) return false;
    expect_a_answer(c, w.answers(a.taken).front(), a, "read A");
  }
  // no checkpoint since read A's own, so a rollback restores the state before it
  c.expect(!h.commits.empty() && h.commits.back().index == a.index,
           "the last commit restarts at index " + num(h.commits.empty() ? 0 : h.commits.back().index) +
               ", read A is at " + num(a.index));
  return true;
}

// FAULT AND ROLLBACK
// Bit 5 of retire.pc flipped in one half from cycle earliest, waiting up to limit
// cycles for the injection
inline bool flip_retire_pc(Harness& h, Half half, uint64_t earliest, uint64_t limit) {
  const size_t faults = h.faults.size();
  FaultPlan plan;
  plan.earliest = earliest;
  plan.main = half == HALF_MAIN;
  plan.third = half == HALF_THIRD;
  plan.slice = S_RETIRE;
  plan.bit = RETIRE_PC_BIT;
  h.plan_fault(plan);
  h.run_until(limit, [&] { return h.faults.size() > faults; });
  return h.faults.size() > faults;
}

template <typename Result>
bool wait_reset(ResultCheck<Result>& c, Harness& h, uint64_t d) {
  h.run_until(200, [&] { return h.main_in_reset(); });
  return c.expect(h.main_in_reset(), "the halves were not reset after D = " + num(d));
}

// The release of the rollback started in s, and the err_o edge of its mismatch in
// D+3. Returns 0 when the main is not released.
template <typename Result>
uint64_t wait_release(ResultCheck<Result>& c, Harness& h, const RecordWatch& w, uint64_t d, uint64_t s) {
  const bool released = h.run_until(8000, [&] { return h.rst_req() || w.release_after(s); });
  const uint64_t release = w.release_after(s);
  if (!c.expect(released && release && !h.rst_req(), "the rollback of D = " + num(d) + " did not release the main"))
    return 0;
  h.fault_window = false;
  c.expect(err_edge_in(h, d + PIN_LATENCY), "no err_o edge in D+3 = " + num(d + PIN_LATENCY));
  return release;
}

// CHECKS
template <typename Result>
void expect_pending(ResultCheck<Result>& c, Harness& h, Mode effective, const std::string& when) {
  const uint32_t mode = h.read_reg(reg::MODE);
  const uint32_t status = h.read_reg(reg::STATUS);
  c.expect((mode & FLM_MODE_MASK) == effective && (mode & FLM_MODE_PENDING),
           "MODE reads 0x" + hex(mode) + " " + when + ", expected mode " + num(effective) + " with the change pending");
  c.expect(status & FLM_STATUS_MODE_PENDING, "STATUS reads 0x" + hex(status) + " " + when + ", expected bit 7 set");
}

template <typename Result>
void expect_no_fault(ResultCheck<Result>& c, Harness& h) {
  c.expect(!h.rst_req_seen, "rst_req_o rose in " + num(h.rst_req_rise));
  const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
  c.expect(cause == CAUSE_NONE, "FAULT_CAUSE is " + num(cause) + ", expected CAUSE_NONE");
}

// Read A at the device once and on axi_req_o once over the whole run
template <typename Result>
void expect_device_once(ResultCheck<Result>& c, Harness& h, const RecordWatch& w, const ReadA& a) {
  const size_t reads = h.device->data_reads.size();
  c.expect(reads == 1, "the device saw " + num(reads) + " data register reads, expected read A once");
  const size_t issued = w.on_bus(a.addr, 0);
  c.expect(issued == 1, "read A on axi_req_o " + num(issued) + " times, expected once");
}

// Read A once at the device and once on axi_req_o in the whole run, and the
// re-run read answered once after from, with A's data
template <typename Result>
void expect_once(ResultCheck<Result>& c, Harness& h, const RecordWatch& w, const ReadA& a, uint64_t from,
                 const std::string& when) {
  expect_device_once(c, h, w, a);
  const std::vector<PortR> answers = w.answers(from);
  c.expect(answers.size() == 1,
           "the re-run read answered " + num(answers.size()) + " times " + when + ", expected once");
  if (!answers.empty()) expect_a_answer(c, answers.front(), a, "the re-run read");
}

// main_irq_o forced to 0 exactly in [first, last]: from S+1 to the re-run answer h
template <typename Result>
void expect_mask(ResultCheck<Result>& c, Harness& h, uint64_t first, uint64_t last) {
  const std::vector<uint64_t>& masked = h.irq_masked_cycles;
  const bool exact = !masked.empty() && masked.size() == last - first + 1 && masked.front() == first;
  const std::string seen = masked.empty() ? "in no cycle"
                                          : "from " + num(masked.front()) + " to " + num(masked.back()) + " (" +
                                                num(masked.size()) + " cycles)";
  c.expect(exact, "main_irq_o forced to 0 with irq_i set " + seen + ", expected from S+1 = " + num(first) +
                      " to the re-run answer in " + num(last));
}

// Read A's re-run answer is shown after the release while the main holds r_ready low,
// and r_ready rises again hold cycles later. The change must read as pending meanwhile.
template <typename Result>
bool show_held_answer(ResultCheck<Result>& c, Harness& h, RecordWatch& w, uint64_t release, uint64_t hold,
                      Mode effective) {
  const bool shown = h.run_until(2000, [&] { return h.rst_req() || RecordWatch::first_from(w.r_shown, release); });
  const uint64_t first_shown = RecordWatch::first_from(w.r_shown, release);
  if (!c.expect(shown && first_shown, "the re-run read was never answered")) return false;
  w.hold_r_ready(first_shown + hold, false);
  expect_pending(c, h, effective, "while the re-run answer waits");
  return true;
}

// h, the main's handshake of the held answer, or 0
template <typename Result>
uint64_t take_held_answer(ResultCheck<Result>& c, Harness& h, const RecordWatch& w, uint64_t release, uint64_t hold) {
  const bool taken = h.run_until(hold + 100, [&] { return !w.answers(release).empty(); });
  if (!c.expect(taken, "the main never took the re-run answer")) return 0;
  return w.answers(release).front().cycle;
}

// THE MODE CHANGE
struct Change {
  uint64_t request = 0, commit = 0, first_new = 0;
  uint64_t fall = 0;  // thd_rst_no falls, on an exit from voting
};

// The change's checkpoint is the first one requested from cycle from, streamed to L
template <typename Result>
bool stream_change(ResultCheck<Result>& c, Harness& h, const RecordWatch& w, uint64_t from, Checkpoint& k,
                   Change& change) {
  const bool streamed = h.run_until(CHANGE_LIMIT, [&] {
    const Checkpoint* found = w.requested_from(from);
    return h.rst_req() || (found && found->last);
  });
  const Checkpoint* found = w.requested_from(from);
  if (!c.expect(streamed && found && found->last, "no mode-change checkpoint streamed after " + num(from)))
    return false;
  k = *found;
  change.request = k.request;
  change.commit = k.commit();
  return true;
}

// MODE is read back to back from L on, because the new mode is effective from C+1
template <typename Result>
bool read_mode_through(ResultCheck<Result>& c, Harness& h, Mode old_mode, Mode target, Change& change) {
  std::string wrong;
  for (int i = 0; i < 300 && !h.rst_req(); i++) {
    const uint64_t setup = h.cycle();
    const uint32_t value = h.read_reg(reg::MODE);
    const uint32_t effective = value & FLM_MODE_MASK;
    if (effective == uint32_t(target) && !change.first_new) {
      change.first_new = setup;
      h.mode = target;
    }
    const uint32_t expected = setup > change.commit ? uint32_t(target) : uint32_t(old_mode);
    if (effective != expected && wrong.empty())
      wrong = "MODE read set up in " + against(setup, change.commit, "C") + " shows mode " + num(effective);
    if (change.first_new && !(value & FLM_MODE_PENDING)) break;
  }
  c.expect(wrong.empty(), wrong + " (commit C = " + num(change.commit) + ")");
  return c.expect(change.first_new != 0, std::string(mode_name(target)) + " never became effective");
}

}  // namespace se_record
