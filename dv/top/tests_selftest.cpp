#include "tests_selftest.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <functional>
#include <sstream>

#include "check.h"
#include "vpi_user.h"

namespace {

constexpr uint32_t IRQ_RECOVERABLE = 1u << 0;
constexpr uint32_t IRQ_FATAL = 1u << 1;
constexpr uint32_t IRQ_RB_DONE = 1u << 2;
constexpr uint32_t IRQ_CORRECTED = 1u << 3;
constexpr uint32_t IRQ_BUS_ERR = 1u << 5;
constexpr uint32_t IRQ_LOCKED_WR = 1u << 6;
constexpr uint32_t IRQ_CAN = 1u << 7;
constexpr uint32_t IRQ_COMMIT = 1u << 9;
constexpr uint32_t CAUSE_SELFTEST = 6;
constexpr uint32_t CAN_WINDOW = 0x5000;

// INTERNAL PROBES
// The two registers the specification names as the observed side of the
// self-test checks: the stage-2 slice flags and each guardian channel's
// disagreement register. top.vlt makes both readable.
const char* const FLAG_PATH = "TOP.flm_top.u_comparator.raw_q";
const char* const DISAGREE_PATH = "TOP.flm_top.u_guardians.g_channel[%d].u_guardian.disagree_q";

class Probe {
 public:
  bool attach(const std::string& path) {
    path_ = path;
    handle_ = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
    return handle_ != nullptr;
  }
  bool attached() const { return handle_ != nullptr; }
  const std::string& path() const { return path_; }
  uint32_t read() const {
    s_vpi_value value;
    value.format = vpiIntVal;
    vpi_get_value(handle_, &value);
    return uint32_t(value.value.integer);
  }

 private:
  std::string path_;
  vpiHandle handle_ = nullptr;
};

// CYCLE RECORD
struct Record {
  bool seen = false;
  bool snap_ack = false;  // main snap_ack of a self-tested checkpoint
  uint64_t passed = 0;    // P in this cycle
  size_t index = 0;       // main instruction
  bool aw_valid = false, w_valid = false, w_last = false;
  uint64_t aw_addr = 0;
  uint32_t flags = 0, disagree = 0;
  uint32_t main_tx = 0xf, chk_tx = 0xf;
  // block outputs of this cycle, filled in the next one
  bool out = false;
  uint32_t txd = 0xf, restart = 0;
  bool write_done = false;  // last handshake of a main write
  bool bus_aw_ready = false;
  bool bus_aw = false;  // AW accepted on axi_req_o
  bool bus_aw_valid = false;
  bool can_write = false;
  bool err = false, irq = false, rst_req = false;
};

struct Flip {
  uint64_t cycle;
  int target;
  int bit;
  bool idle_only;  // AXI4 slices: only while the checker's channel is idle
};

// Every cycle is seen through the harness's port hook, so cycles stepped by
// APB accesses are recorded too.
class Watch {
 public:
  explicit Watch(Harness& h) : h_(h) {
    h.port_hook = [this](bool main, BitVec& axi, BitVec& tcm, BitVec& retire, BitVec& stat, BitVec& can) {
      if (main) observe(axi, stat, can);
      else flip(axi, tcm, retire, stat, can);
    };
  }
  ~Watch() { h_.port_hook = nullptr; }

  bool attach_probes(std::string& error) {
    if (!flag_probe_.attach(FLAG_PATH)) error = std::string("probe ") + FLAG_PATH + " not found";
    for (int c = 0; c < CAN_CHANNELS; c++) {
      char path[160];
      std::snprintf(path, sizeof path, DISAGREE_PATH, c);
      if (!disagree_probe_[c].attach(path) && error.empty()) error = std::string("probe ") + path + " not found";
    }
    probes_ = error.empty();
    return probes_;
  }
  bool probed() const { return probes_; }

  Record& at(uint64_t c) {
    if (cycles.size() <= c) cycles.resize(c + 1);
    return cycles[c];
  }

  std::vector<Record> cycles;
  std::vector<uint64_t> snaps;  // snap_ack cycles of self-tested checkpoints
  SelftestModel st;
  std::vector<Flip> flips;
  std::vector<Flip> applied, skipped;
  std::function<void(uint64_t)> on_cycle;  // called once the outputs of the previous cycle are in
  std::vector<size_t> writes_done;         // main write instructions, by cycle of their last handshake
  std::vector<uint64_t> write_cycles;

 private:
  void observe(const BitVec& axi_bits, const BitVec& stat_bits, const BitVec& can) {
    uint64_t c = h_.cycle();
    if (c > 0) finish(c - 1);
    while (st.passed() < h_.commits.size()) st.commit();

    Record& r = at(c);
    AxiReq axi = unpack_axi_req(axi_bits);
    CoreStat stat = unpack_core_stat(stat_bits);
    r.seen = true;
    r.passed = st.passed();
    r.index = h_.main->index();
    r.aw_valid = axi.aw_valid;
    r.aw_addr = axi.aw.addr;
    r.w_valid = axi.w_valid;
    r.w_last = axi.w_last;
    r.main_tx = can.w[0] & 0xf;
    r.bus_aw_ready = h_.device->outputs().aw_ready;
    if (probes_) {
      r.flags = flag_probe_.read();
      for (int ch = 0; ch < CAN_CHANNELS; ch++) r.disagree |= (disagree_probe_[ch].read() & 1) << ch;
    }
    if (stat.snap_ack && h_.mode != MODE_SPLIT && !h_.main_in_reset()) {
      r.snap_ack = true;
      snaps.push_back(c);
    }
    if (on_cycle) on_cycle(c);
  }

  void finish(uint64_t c) {
    Record& r = at(c);
    if (r.out || !r.seen) return;
    const BlockOut& o = h_.pins();
    r.out = true;
    r.txd = o.can_txd;
    r.restart = uint32_t(o.main_can_ctl.restart);
    r.err = o.err;
    r.irq = o.irq;
    r.rst_req = o.rst_req;
    r.bus_aw_valid = o.axi.aw_valid;
    r.bus_aw = o.axi.aw_valid && r.bus_aw_ready;
    CanReg reg = unpack_can_reg(o.main_can_reg);
    r.can_write = reg.valid && reg.write;

    // write handshakes of the main, the later of AW and the last W beat
    if (r.aw_valid || r.w_valid) {
      if (write_index_ != r.index || !write_open_) {
        write_index_ = r.index;
        write_open_ = true;
        aw_done_ = w_done_ = false;
      }
      bool aw = r.aw_valid && o.main_axi.aw_ready;
      bool w = r.w_valid && r.w_last && o.main_axi.w_ready;
      aw_done_ |= aw;
      w_done_ |= w;
      if (aw_done_ && w_done_ && (aw || w)) {
        r.write_done = true;
        write_open_ = false;
        writes_done.push_back(r.index);
        write_cycles.push_back(c);
      }
    }
  }

  void flip(BitVec& axi, BitVec& tcm, BitVec& retire, BitVec& stat, BitVec& can) {
    uint64_t c = h_.cycle();
    for (size_t i = 0; i < flips.size();) {
      Flip f = flips[i];
      if (f.cycle != c) {
        i++;
        continue;
      }
      flips.erase(flips.begin() + i);
      AxiReq chk = unpack_axi_req(axi);
      bool busy = (f.target == ST_AW && chk.aw_valid) || (f.target == ST_AR && chk.ar_valid) ||
                  (f.target == ST_W && chk.w_valid);
      if (f.idle_only && busy) {
        skipped.push_back(f);
        continue;
      }
      BitVec* bits = &axi;
      if (f.target == ST_TCM) bits = &tcm;
      else if (f.target == ST_RETIRE) bits = &retire;
      else if (f.target == ST_CKPT) bits = &stat;
      else if (f.target == ST_CAN) bits = &can;
      bits->flip(SelftestModel::port_bit(f.target, f.bit));
      applied.push_back(f);
    }
    at(c).chk_tx = can.w[0] & 0xf;
  }

  Harness& h_;
  Probe flag_probe_;
  Probe disagree_probe_[CAN_CHANNELS];
  bool probes_ = false;
  size_t write_index_ = 0;
  bool write_open_ = false, aw_done_ = false, w_done_ = false;
};

// HELPERS
using Check = ResultCheck<SelftestResult&>;

std::string cycles_text(const std::vector<uint64_t>& list) {
  std::string text = "{";
  for (size_t i = 0; i < list.size() && i < 24; i++) text += (i ? " " : "") + std::to_string(list[i]);
  if (list.size() > 24) text += " ... (" + std::to_string(list.size()) + ")";
  return text + "}";
}

void take_errors(SelftestResult& r, Harness& h) {
  for (size_t i = 0; i < h.errors.size() && i < 10; i++) r.failures.push_back(h.errors[i]);
  if (h.errors.size() > 10) r.failures.push_back(std::to_string(h.errors.size() - 10) + " further scoreboard errors");
}

uint32_t counter(Harness& h, uint32_t addr) { return h.read_reg(addr) & 0xffff; }

std::vector<uint64_t> edges_between(const Harness& h, uint64_t from, uint64_t to) {
  std::vector<uint64_t> seen;
  for (uint64_t e : h.err_edges)
    if (e >= from && e <= to) seen.push_back(e);
  return seen;
}

uint64_t release_after(const Harness& h, uint64_t cycle) {
  for (uint64_t c : h.main_restart_cycles)
    if (c > cycle) return c;
  return 0;
}

// The edges of a recoverable pattern depend on whether an inversion that falls
// on the settle cycle is made, and either reading is accepted.
std::string pin_check(const PinModel& pin, const std::vector<uint64_t>& seen, uint64_t until, uint64_t release) {
  std::vector<uint64_t> want = pin.edges(until, release, false);
  if (seen == want || seen == pin.edges(until, release, true)) return "";
  return "error pin edges " + cycles_text(seen) + ", expected " + cycles_text(want);
}

bool start_lockstep(Harness& h, Check& check, Mode mode, uint32_t timer) {
  h.set_reset(true);
  h.run(8);
  h.set_reset(false);
  // P is counted from the slot headers, so without them nothing can be predicted
  if (!h.slots_attached()) {
    check.expect(false, "slot RAMs not reachable, so the commits are unknown");
    return false;
  }
  h.configure_windows();
  h.write_reg(reg::CKPT_TIMER, timer);
  if (mode == MODE_ROLLBACK && !h.set_mode(MODE_ROLLBACK, 50000)) {
    check.expect(false, "rollback mode not entered");
    return false;
  }
  uint64_t start = h.main_retired;
  if (!h.run_until(5000, [&] { return h.main_retired > start + 10; })) {
    check.expect(false, "main half does not run");
    return false;
  }
  return true;
}

// Next self-tested checkpoint after the ones already seen
bool next_snap(Harness& h, Watch& w, uint64_t limit, uint64_t& snap) {
  size_t seen = w.snaps.size();
  if (!h.run_until(limit, [&] { return w.snaps.size() > seen; })) return false;
  snap = w.snaps[seen];
  return true;
}

// First self-tested checkpoint from cycle from on, seen at most two cycles ago
bool snap_from(Harness& h, Watch& w, uint64_t from, uint64_t limit, uint64_t& snap) {
  auto found = [&] { return !w.snaps.empty() && w.snaps.back() >= from; };
  if (!h.run_until(limit, found)) return false;
  auto it = std::lower_bound(w.snaps.begin(), w.snaps.end(), from);
  snap = *it;
  return h.cycle() <= snap + 2;
}

// Released rollbacks since the last commit
unsigned rollbacks_since_commit(const Harness& h) {
  uint64_t last = h.commits.empty() ? 0 : h.commits.back().cycle;
  unsigned n = 0;
  for (uint64_t c : h.restore_cycles)
    if (c > last) n++;
  return n;
}

// Another bit of the slice for an ordinary mismatch. The valid of an AXI4
// slice is avoided, because a checker request that appears for one cycle
// breaks the handshake rules that assertions may check.
int other_bit(int target, int bit) {
  int width = SelftestModel::width(target);
  int other = (bit + 1) % width;
  bool axi = target == ST_AW || target == ST_AR || target == ST_W;
  if (axi && other == 0) other = bit - 1;
  return other;
}

}  // namespace

// SELF-TEST AT EVERY CHECKPOINT
// A long run in rollback mode with frames on every bus. One CAN disagreement
// puts a channel through its flag and recovery, so later self-tests meet a
// masked and not Armed channel. The mode-change checkpoint after reset meets
// every channel Held.
SelftestResult selftest_checkpoints(const HarnessOptions& options) {
  SelftestResult result;
  Check check{result};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Watch w(h);
  std::string probe_error;
  check.expect(w.attach_probes(probe_error), probe_error);
  if (!start_lockstep(h, check, MODE_ROLLBACK, 300)) return result;
  uint64_t mode_cycle = h.cycle();
  uint32_t status = h.read_reg(reg::STATUS);
  bool held_at_entry = ((status >> 12) & 0xf) == 0;
  h.write_reg(reg::IRQ_ENABLE, IRQ_RECOVERABLE | IRQ_FATAL | IRQ_CAN | IRQ_CORRECTED);
  h.write_reg(reg::IRQ_STATUS, 0x3ff);

  // every channel Armed before the observed run
  uint64_t armed_from = 0;
  h.run_until(20000, [&] {
    if (h.cycle() % 64) return false;
    if (((h.read_reg(reg::STATUS) >> 12) & 0xf) != 0xf) return false;
    armed_from = h.cycle();
    return true;
  });
  check.expect(armed_from != 0, "CAN channels never Armed after reset");

  // frames on every bus, the checker copies STAGGER cycles behind
  const int bit = options.can_bit_clocks;
  for (int c = 0; c < CAN_CHANNELS; c++)
    for (int n = 0; n < 10; n++) {
      CanFrame frame{uint32_t(0x100 + 0x10 * c + n), {uint8_t(n), uint8_t(c), 0x5a, 0xc3}};
      uint64_t start = h.cycle() + 200 + 1700 * c + 13000 * n;
      h.main_can[c].queue(frame, start);
      h.chk_can[c].queue(frame, start + STAGGER);
    }

  // one disagreement on channel 1 mid-run, from a flipped bit of the checker copy
  const int disturbed = 1;
  h.run(40000);
  h.run_until(40 * bit * 20, [&] { return h.chk_can[disturbed].sending(); });
  check.expect(h.chk_can[disturbed].sending(), "stimulus: channel 1 carries a frame");
  h.run(30 * bit - 2);
  h.chk_can[disturbed].flip_next_bit();
  size_t disagreements = h.disagree_cycles[disturbed].size();
  h.fault_window = true;
  h.run_until(4 * bit, [&] { return h.disagree_cycles[disturbed].size() > disagreements; });
  uint64_t d = h.disagree_cycles[disturbed].size() > disagreements ? h.disagree_cycles[disturbed].back() : 0;
  check.expect(d != 0, "stimulus: no disagreement at the guardian of channel 1");
  h.run_until(5000, [&] { return release_after(h, d) != 0; });
  h.fault_window = false;
  uint64_t release = release_after(h, d);
  check.expect(release != 0, "no release after the CAN disagreement");
  h.run(60000);

  // final checkpoint, so that every write of the run is released
  h.write_reg(reg::CKPT_REQ, 1);
  h.run(2000);
  uint64_t end = h.cycle();

  // GUARDIAN STATE
  // A channel is masked and not Armed from the cycle after its disagreement
  // until STAGGER+2 cycles after the restart pulse.
  auto rearm = [&](int ch, uint64_t from) -> uint64_t {
    for (uint64_t c = from; c < w.cycles.size(); c++)
      if ((w.cycles[c].restart >> ch) & 1) return c + STAGGER + 2;
    return ~0ull;
  };
  std::array<std::vector<std::pair<uint64_t, uint64_t>>, CAN_CHANNELS> masked_spans;
  for (int ch = 0; ch < CAN_CHANNELS; ch++)
    for (uint64_t dc : h.disagree_cycles[ch]) masked_spans[ch].push_back({dc + 1, rearm(ch, dc + 1)});
  auto masked = [&](int ch, uint64_t t) {
    for (auto& span : masked_spans[ch])
      if (t >= span.first && t < span.second) return true;
    return false;
  };
  auto armed = [&](int ch, uint64_t t) { return armed_from && t >= armed_from && !masked(ch, t); };
  auto in_flag = [&](int ch, uint64_t t) {
    for (uint64_t f : h.flag_starts[ch])
      if (t >= f && t < f + 6 * uint64_t(bit)) return true;
    return false;
  };
  // cycles near the disagreement and its rollback carry real mismatches
  uint64_t quiet_from = d ? d - 2 : ~0ull;
  uint64_t quiet_to = release ? release + 40 : ~0ull;
  auto excluded = [&](uint64_t t) { return t >= quiet_from && t <= quiet_to; };

  // PROBES
  std::vector<uint32_t> want_flags(end + 8, 0);
  std::vector<uint32_t> want_disagree(end + 8, 0);
  int checked = 0, masked_can = 0, held_guardian = 0, txd_checks = 0;
  for (uint64_t a : w.snaps) {
    if (a + 16 >= end) continue;
    bool clean = !excluded(a) && !excluded(a + 16);
    uint64_t p = w.cycles[a].passed;
    for (int k = 0; k <= ST_CKPT; k++) {
      uint64_t t = SelftestModel::inject_cycle(a, k);
      bool flag = true;
      if (k == ST_CAN) {
        int ch = int(p % CAN_CHANNELS);
        if (masked(ch, t)) {
          flag = false;
          masked_can++;
        }
      }
      if (flag) want_flags[t + 2] |= 1u << k;
    }
    for (int ch = 0; ch < CAN_CHANNELS; ch++) {
      uint64_t t = SelftestModel::inject_cycle(a, ST_GUARD0 + ch);
      if (armed(ch, t) && armed(ch, t + 1)) want_disagree[t + 1] |= 1u << ch;
      else if (masked(ch, t) || (held_at_entry && t < mode_cycle)) held_guardian++;

      // TXD in and after the injection follows the copies alone: the gated TX
      // while Armed, else dominant only in the error flag
      for (uint64_t c = t; c <= t + 2; c++) {
        const Record& r = w.cycles[c];
        int want = 1;
        if (armed(ch, c)) want = ((w.cycles[c - STAGGER].main_tx >> ch) & 1) | ((r.chk_tx >> ch) & 1);
        else if (in_flag(ch, c)) want = 0;
        txd_checks++;
        if (int((r.txd >> ch) & 1) != want)
          check.expect(false, "channel " + std::to_string(ch) + ": can_txd_o " + std::to_string((r.txd >> ch) & 1) +
                                  " in cycle " + std::to_string(c) + " around its injection in " +
                                  std::to_string(t) + ", expected " + std::to_string(want));
      }
    }
    if (clean) checked++;
  }
  int flag_cycles = 0, disagree_cycles = 0;
  if (w.probed()) {
    int flag_errors = 0, disagree_errors = 0;
    for (uint64_t t = mode_cycle; t < end; t++) {
      const Record& r = w.cycles[t];
      if (!r.seen || excluded(t)) continue;
      flag_cycles += r.flags != 0;
      disagree_cycles += r.disagree != 0;
      if (r.flags != want_flags[t] && ++flag_errors <= 5) {
        char text[200];
        std::snprintf(text, sizeof text, "stage-2 slice flags %02x in cycle %" PRIu64 ", expected %02x", r.flags, t,
                      want_flags[t]);
        check.expect(false, text);
      }
      for (int ch = 0; ch < CAN_CHANNELS; ch++) {
        if (!armed(ch, t - 1) || !armed(ch, t)) continue;
        // the register holds the compare of the cycle before, injection included
        int copies = ((w.cycles[t - 1 - STAGGER].main_tx >> ch) & 1) ^ ((w.cycles[t - 1].chk_tx >> ch) & 1);
        int want = copies ^ int((want_disagree[t] >> ch) & 1);
        if (int((r.disagree >> ch) & 1) != want && ++disagree_errors <= 5)
          check.expect(false, "guardian " + std::to_string(ch) + " disagreement register " +
                                  std::to_string((r.disagree >> ch) & 1) + " in cycle " + std::to_string(t) +
                                  ", expected " + std::to_string(want));
      }
    }
    if (flag_errors > 5) check.expect(false, std::to_string(flag_errors) + " cycles with wrong slice flags in all");
    if (disagree_errors > 5)
      check.expect(false, std::to_string(disagree_errors) + " wrong disagreement register values in all");
  }
  check.expect(checked > 100, "only " + std::to_string(checked) + " self-tested checkpoints observed");
  check.expect(masked_can > 0, "stimulus: no CAN slice injection into a masked channel");
  check.expect(held_guardian > 0, "stimulus: no guardian injection into a channel that is not Armed");
  check.expect(held_at_entry, "stimulus: channels already Armed at the mode-change checkpoint");

  // FAULT OUTPUTS
  // Only the CAN disagreement is a fault: one recoverable event at D+3.
  PinModel pin;
  if (d) pin.event(d + PIN_LATENCY, PinModel::Kind::RECOVERABLE);
  std::string pin_error = pin_check(pin, edges_between(h, 0, end), end, release);
  check.expect(pin_error.empty(), pin_error);
  std::vector<uint64_t> rises;
  for (uint64_t c : h.irq_rises)
    if (c > mode_cycle + 20) rises.push_back(c);
  check.expect(rises.size() == 1, "irq_o rose at " + cycles_text(rises) + ", only the CAN disagreement raises it");
  check.expect(!h.rst_req(), "no reset request");
  check.expect(h.txd_violations == 0, "TXD departed from the copies " + std::to_string(h.txd_violations) + " times");
  uint32_t irq_status = h.read_reg(reg::IRQ_STATUS);
  uint32_t must = IRQ_RECOVERABLE | IRQ_RB_DONE | IRQ_CAN | IRQ_COMMIT;
  uint32_t never = IRQ_FATAL | IRQ_CORRECTED | IRQ_BUS_ERR | IRQ_LOCKED_WR;
  check.expect((irq_status & must) == must && !(irq_status & never),
               "IRQ_STATUS " + std::to_string(irq_status));
  check.expect(counter(h, reg::CNT_MISMATCH) == 1, "CNT_MISMATCH is not 1");
  check.expect(counter(h, reg::CNT_ROLLBACK) == 1, "CNT_ROLLBACK is not 1");
  check.expect((h.read_reg(reg::FAULT_CAUSE) & 0xf) == 0, "FAULT_CAUSE is not 0");
  // A commit in the read's setup cycle or later is returned by the next read.
  uint64_t setup = h.cycle();
  uint32_t commits = counter(h, reg::CNT_COMMIT);
  size_t before = 0;
  for (const CommitRecord& c : h.commits) before += c.cycle <= setup ? 1 : 0;
  check.expect(commits == before, "CNT_COMMIT " + std::to_string(commits) + ", slot headers show " +
                                      std::to_string(before) + " commits before the read");

  // CORES
  check.expect(h.slots_attached(), "slot RAMs reachable for the CRC check");
  size_t committed = h.commits.empty() ? 0 : h.commits.back().index;
  size_t due = h.model->writes_before(committed).size();
  // The last commit can fall in the final cycles of the run, so its writes are given time to leave.
  h.run_until(2000, [&] { return h.device->writes.size() >= due; });
  check.expect(h.device->writes.size() >= due, "device saw " + std::to_string(h.device->writes.size()) +
                                                   " writes, committed intervals hold " + std::to_string(due));
  size_t frames = 0;
  for (int c = 0; c < CAN_CHANNELS; c++) frames += h.can_node[c].received.size();
  check.expect(frames >= 20, "only " + std::to_string(frames) + " frames reached the bus");

  result.detail = std::to_string(checked) + " self-tests checked (" + std::to_string(flag_cycles) +
                  " cycles with slice flags, " + std::to_string(disagree_cycles) +
                  " with a disagreement register set, " + std::to_string(txd_checks) + " TXD samples), " +
                  std::to_string(masked_can) +
                  " into a masked CAN channel, " + std::to_string(held_guardian) + " guardian injections not Armed, " +
                  std::to_string(frames) + " frames, " + std::to_string(h.main_retired) + " retired";
  take_errors(result, h);
  return result;
}

// FIRST MISS IN ROLLBACK MODE
// For each slice whose checker value the harness can reach on its own: the
// injected bit flipped in the injection cycle is a miss and rolls back, the
// repeated self-test injects the same bit, which a flip one bit away then shows
// as an ordinary mismatch, and the self-test after that passes and commits.
// The CAN slice is left out, because a flipped checker TX is also a guardian
// disagreement.
SelftestResult selftest_miss_rollback(const HarnessOptions& options) {
  SelftestResult result;
  Check check{result};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Watch w(h);
  std::string probe_error;
  check.expect(w.attach_probes(probe_error), probe_error);
  if (!start_lockstep(h, check, MODE_ROLLBACK, 300)) return result;
  uint32_t rb_limit = h.read_reg(reg::RB_LIMIT) & 0xff;
  h.write_reg(reg::IRQ_ENABLE, IRQ_RECOVERABLE | IRQ_FATAL | IRQ_CAN);
  h.write_reg(reg::IRQ_STATUS, 0x3ff);
  h.run(500);

  uint32_t mismatches = counter(h, reg::CNT_MISMATCH);
  uint32_t rollbacks = counter(h, reg::CNT_ROLLBACK);
  const int targets[] = {ST_AW, ST_AR, ST_W, ST_READY, ST_TCM, ST_RETIRE, ST_CKPT};
  int done = 0;
  std::string detail;

  // One fault in the self-test of the next checkpoint, on the injected bit or
  // one bit away. The state at its snap_ack is kept for the checks.
  struct Shot {
    uint64_t snap = 0, inject = 0, passed = 0;
    int injected = 0, bit = 0;
    size_t commits = 0;
    unsigned released = 0;
  };
  auto fault_at_next = [&](int target, bool injected_bit, Shot& shot, uint64_t from) {
    shot = Shot{};
    if (!snap_from(h, w, from, 20000, shot.snap)) return false;
    shot.passed = w.cycles[shot.snap].passed;
    shot.commits = h.commits.size();
    shot.released = rollbacks_since_commit(h);
    shot.injected = int(shot.passed % uint64_t(SelftestModel::width(target)));
    shot.bit = injected_bit ? shot.injected : other_bit(target, shot.injected);
    uint64_t t = SelftestModel::inject_cycle(shot.snap, target);
    bool axi = target == ST_AW || target == ST_AR || target == ST_W;
    if (axi && shot.bit == 0) return false;
    // This program takes its checkpoints with a read waiting at the port, so AR
    // is flipped while presented.
    w.flips.push_back({t, target, shot.bit, target != ST_AR});
    size_t applied = w.applied.size();
    h.run_until(t + 1 - h.cycle(), [&] { return h.cycle() > t; });
    if (w.applied.size() > applied) shot.inject = t;
    return shot.inject != 0;
  };

  // Waits for the release of the rollback that follows an injection in t,
  // checks what is known by then and clears IRQ_STATUS for the next event.
  auto rolled_back = [&](const std::string& name, uint64_t t, size_t commits) -> uint64_t {
    h.run_until(5000, [&] { return release_after(h, t) != 0 || h.rst_req(); });
    uint64_t release = release_after(h, t);
    check.expect(release != 0, name + ": no release after the rollback");
    check.expect(h.commits.size() == commits, name + ": the checkpoint committed");
    check.expect(!h.rst_req(), name + ": reset request raised");
    uint64_t irq_rise = 0;
    for (uint64_t c : h.irq_rises)
      if (c > t && !irq_rise) irq_rise = c;
    check.expect(irq_rise == t + 4, name + ": irq_o rose in T+" + std::to_string(int64_t(irq_rise - t)) +
                                        ", expected T+4 (E+2)");
    uint32_t irq_status = h.read_reg(reg::IRQ_STATUS);
    check.expect((irq_status & (IRQ_RECOVERABLE | IRQ_RB_DONE)) == (IRQ_RECOVERABLE | IRQ_RB_DONE) &&
                     !(irq_status & IRQ_FATAL),
                 name + ": IRQ_STATUS " + std::to_string(irq_status));
    h.write_reg(reg::IRQ_STATUS, 0x3ff);
    return release;
  };
  auto pattern = [&](const std::string& name, uint64_t t, uint64_t release, uint64_t until) {
    PinModel pin;
    pin.event(t + 3, PinModel::Kind::RECOVERABLE);
    std::string pin_error = pin_check(pin, edges_between(h, t, until), until, release);
    check.expect(pin_error.empty(), name + ": " + pin_error);
  };

  for (int target : targets) {
    std::string slice = SELFTEST_TARGET_NAMES[target];
    bool finished = false;
    for (int attempt = 0; attempt < 60 && !finished; attempt++) {
      // the injected bit: a miss, unless the checker's channel was busy
      Shot miss;
      if (!fault_at_next(target, true, miss, h.cycle())) continue;
      MissOutcome want = w.st.miss(target, miss.inject, true, miss.released, rb_limit);
      check.expect(want.rollback && !want.fatal && !want.escalates, slice + ": model predicts no first miss");
      std::string name = slice + " bit " + std::to_string(miss.bit);
      uint64_t release = rolled_back(name + " miss", miss.inject, miss.commits);
      if (!release) break;

      // the repeated self-test, with the checker one bit away
      Shot away;
      if (!fault_at_next(target, false, away, release)) {
        check.expect(false, slice + ": no checkpoint after the rollback, or its checker channel was busy");
        break;
      }
      check.expect(away.passed == miss.passed, slice + ": P moved from " + std::to_string(miss.passed) + " to " +
                                                   std::to_string(away.passed) + " without a commit");
      check.expect(away.commits == miss.commits, slice + ": a commit before the repeated self-test");
      w.st.pass(target);
      pattern(name + " miss", miss.inject, release, away.inject + 2);
      std::string away_name = slice + " bit " + std::to_string(away.bit);
      uint64_t away_release = rolled_back(away_name + " mismatch", away.inject, miss.commits);
      if (!away_release) break;

      // the self-test after that passes and commits
      uint64_t snap = 0, t3 = 0;
      if (snap_from(h, w, away_release, 20000, snap)) t3 = SelftestModel::inject_cycle(snap, target);
      check.expect(t3 && w.cycles[snap].passed == miss.passed, slice + ": P moved before the passing self-test");
      bool committed = h.run_until(3000, [&] { return h.commits.size() > miss.commits; });
      check.expect(committed, slice + ": the repeated self-test did not commit");
      pattern(away_name + " mismatch", away.inject, away_release, h.cycle() - 1);
      if (w.probed() && t3) {
        h.run(4);
        check.expect((w.cycles[t3 + 2].flags >> target) & 1,
                     slice + ": no slice flag in T+2 of the repeated self-test");
      }
      uint32_t now_mismatch = counter(h, reg::CNT_MISMATCH);
      uint32_t now_rollback = counter(h, reg::CNT_ROLLBACK);
      check.expect(now_mismatch == mismatches + 1, slice + ": CNT_MISMATCH went from " +
                                                       std::to_string(mismatches) + " to " +
                                                       std::to_string(now_mismatch) + ", the mismatch alone counts");
      check.expect(now_rollback == rollbacks + 2, slice + ": CNT_ROLLBACK went from " + std::to_string(rollbacks) +
                                                      " to " + std::to_string(now_rollback) + ", expected 2 more");
      check.expect((h.read_reg(reg::FAULT_CAUSE) & 0xf) == 0, slice + ": FAULT_CAUSE set");
      mismatches = now_mismatch;
      rollbacks = now_rollback;
      detail += (detail.empty() ? "" : ", ") + slice + " bit " + std::to_string(miss.injected);
      finished = true;
      done++;
    }
    check.expect(finished, slice + ": no self-test could be hit");
  }
  h.run(2000);
  check.expect(!h.rst_req(), "reset request at the end");
  check.expect(counter(h, reg::CNT_MISMATCH) == mismatches, "CNT_MISMATCH moved after the last case");
  result.detail = std::to_string(done) + " slices: " + detail;
  take_errors(result, h);
  return result;
}

// STUCK COMPARE BIT
// The copy is built by dv/top/stuck_copy.sh, which also writes the stuck
// slice and bit to stuck.txt next to the binary.
SelftestResult selftest_stuck_bit(const HarnessOptions& options, const std::string& progs, const std::string& out) {
  SelftestResult result;
  Check check{result};
  std::string binary = out + "/stuck/obj/tb_top";
  std::ifstream exists(binary);
  if (!exists) {
    check.expect(false, "copy with the stuck compare bit not built (" + binary + ")");
    return result;
  }
  std::string command = binary + " +test=selftest_stuck_copy +progs=" + progs + " +out=" + out +
                        " +seed=" + std::to_string(options.seed);
  if (!options.slot_path[0].empty())
    command += " '+slot0=" + options.slot_path[0] + "' '+slot1=" + options.slot_path[1] + "'";
  FILE* pipe = popen((command + " 2>&1").c_str(), "r");
  if (!pipe) {
    check.expect(false, "cannot run " + binary);
    return result;
  }
  char line[1024];
  std::string verdict;
  while (std::fgets(line, sizeof line, pipe)) {
    std::string text(line);
    if (text.compare(0, 25, "top/selftest_stuck_copy: ") == 0) verdict = text.substr(25);
    else std::fputs(line, stdout);
  }
  int status = pclose(pipe);
  while (!verdict.empty() && verdict.back() == '\n') verdict.pop_back();
  check.expect(!verdict.empty(), "the copy printed no result (exit status " + std::to_string(status) + ")");
  if (verdict.compare(0, 4, "PASS") != 0 && !verdict.empty()) check.expect(false, "copy: " + verdict);
  if (verdict.size() > 5) result.detail = verdict.substr(5);
  return result;
}

SelftestResult selftest_stuck_copy(const HarnessOptions& options, const std::string& out) {
  SelftestResult result;
  Check check{result};
  std::ifstream described(out + "/stuck/stuck.txt");
  std::vector<std::pair<int, int>> stuck;  // target, bit
  std::string name;
  int bit = 0;
  while (described >> name >> bit)
    for (int k = 0; k < ST_TARGETS; k++)
      if (name == SELFTEST_TARGET_NAMES[k]) stuck.push_back({k, bit});
  if (stuck.empty()) {
    check.expect(false, "no stuck compare bit described in " + out + "/stuck/stuck.txt");
    return result;
  }
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Watch w(h);
  if (!start_lockstep(h, check, MODE_ROLLBACK, 300)) {
    take_errors(result, h);
    return result;
  }
  // The copy's own assertions see the stuck bit, so the harness scoreboard is
  // left out of the verdict.
  uint32_t rb_limit = h.read_reg(reg::RB_LIMIT) & 0xff;
  h.write_reg(reg::IRQ_ENABLE, IRQ_RECOVERABLE | IRQ_FATAL);
  h.write_reg(reg::IRQ_STATUS, 0x3ff);
  uint32_t mismatches = counter(h, reg::CNT_MISMATCH);
  uint32_t rollbacks = counter(h, reg::CNT_ROLLBACK);

  // the first self-test whose injection lands on a stuck bit
  auto first_miss = [&](uint64_t snap, uint64_t& t) {
    for (int k = 0; k < ST_TARGETS; k++)
      for (auto& s : stuck)
        if (s.first == k && w.cycles[snap].passed % SelftestModel::width(k) == uint64_t(s.second)) {
          t = SelftestModel::inject_cycle(snap, k);
          return k;
        }
    return -1;
  };
  uint64_t snap = 0, t1 = 0, t2 = 0;
  int target = -1;
  h.fault_window = true;
  while (target < 0 && !h.rst_req()) {
    size_t edges = h.err_edges.size();
    if (!next_snap(h, w, 20000, snap)) break;
    target = first_miss(snap, t1);
    if (target < 0) {
      size_t commits = h.commits.size();
      h.run_until(3000, [&] { return h.commits.size() > commits; });
      check.expect(h.err_edges.size() == edges, "error pin moved in a self-test away from the stuck bit");
      if (result.failures.size() > 4) break;
    }
  }
  check.expect(target >= 0, "no self-test reached the stuck bit");
  if (target < 0) {
    take_errors(result, h);
    return result;
  }
  std::string slice = SELFTEST_TARGET_NAMES[target];
  unsigned released = rollbacks_since_commit(h);
  MissOutcome first = w.st.miss(target, t1, true, released, rb_limit);
  size_t commits = h.commits.size();
  h.run_until(5000, [&] { return release_after(h, t1) != 0 || h.rst_req(); });
  uint64_t release = release_after(h, t1);
  check.expect(release != 0, slice + ": the first miss did not roll back");
  check.expect(!first.fatal, slice + ": model predicts a fatal first miss");

  // the repeated self-test misses the same bit again
  if (release && next_snap(h, w, 20000, snap)) {
    int again = first_miss(snap, t2);
    check.expect(again == target, slice + ": the repeated self-test is not on the stuck bit (P moved)");
  }
  check.expect(h.commits.size() == commits, slice + ": a commit between the two misses");
  MissOutcome second = w.st.miss(target, t2, true, rollbacks_since_commit(h), rb_limit);
  check.expect(second.fatal && second.cause == CAUSE_SELFTEST, slice + ": model predicts no fatal second miss");
  h.run_until(200, [&] { return h.rst_req(); });
  h.run(60);
  uint64_t end = h.cycle() - 1;  // last cycle stepped

  PinModel pin;
  pin.event(first.pin, PinModel::Kind::RECOVERABLE);
  pin.released(release);
  if (t2) pin.event(second.pin, PinModel::Kind::FATAL);
  std::string pin_error = pin_check(pin, edges_between(h, t1, end), end, release);
  check.expect(pin_error.empty(), slice + ": " + pin_error);
  check.expect(h.rst_req_seen && h.rst_req_rise == second.pin,
               slice + ": rst_req_o rose in cycle " + std::to_string(h.rst_req_rise) + ", expected " +
                   std::to_string(second.pin) + " (T+3 of the second miss)");
  std::vector<uint64_t> rises;
  for (uint64_t c : h.irq_rises)
    if (c > t1) rises.push_back(c);
  std::vector<uint64_t> want_rises = {first.pin + 1};
  // IRQ_STATUS still holds IRQ_RECOVERABLE, so IRQ_FATAL does not raise irq_o again
  check.expect(rises == want_rises, slice + ": irq_o rose in " + cycles_text(rises) + ", expected " +
                                        cycles_text(want_rises));
  check.expect(h.irq(), slice + ": irq_o low after the fatal miss");
  uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
  check.expect(cause == second.cause, slice + ": FAULT_CAUSE " + std::to_string(cause) + ", expected " +
                                          std::to_string(second.cause) + " (CAUSE_SELFTEST)");
  uint32_t irq_status = h.read_reg(reg::IRQ_STATUS);
  check.expect((irq_status & (IRQ_RECOVERABLE | IRQ_FATAL)) == (IRQ_RECOVERABLE | IRQ_FATAL),
               slice + ": IRQ_STATUS " + std::to_string(irq_status));
  uint32_t now_mismatch = counter(h, reg::CNT_MISMATCH);
  uint32_t now_rollback = counter(h, reg::CNT_ROLLBACK);
  check.expect(now_mismatch == mismatches, slice + ": CNT_MISMATCH went from " + std::to_string(mismatches) +
                                               " to " + std::to_string(now_mismatch));
  check.expect(now_rollback == rollbacks + first.cnt_rollback + second.cnt_rollback,
               slice + ": CNT_ROLLBACK went from " + std::to_string(rollbacks) + " to " + std::to_string(now_rollback));
  result.detail = slice + " bit " + std::to_string(w.cycles[snap].passed % SelftestModel::width(target)) +
                  ": miss in " + std::to_string(t1) + " rolled back, miss in " + std::to_string(t2) +
                  " fatal, cause " + std::to_string(cause);
  return result;
}

// FAIL-SILENT WRITE AND A MISS
// The checker flips the injected bit of the W slice in the compare of a
// write's last handshake t, which is W's injection cycle t+2. The miss is seen
// in t+4, the last cycle before the write could leave. Once with a bus write,
// once with a write to the CAN window.
SelftestResult selftest_failsilent_write(const HarnessOptions& options) {
  SelftestResult result;
  Check check{result};
  for (int window = 0; window < 2; window++) {
    std::string kind = window ? "CAN window write" : "bus write";
    Harness h(options);
    if (!check.expect(h.ok(), h.load_error())) return result;
    Watch w(h);
    if (!start_lockstep(h, check, MODE_FAIL_SILENT, 120)) return result;
    h.open_can_window(CAN_WINDOW);
    h.write_reg(reg::IRQ_ENABLE, IRQ_FATAL);
    h.write_reg(reg::IRQ_STATUS, 0x3ff);
    uint32_t mismatches = counter(h, reg::CNT_MISMATCH);

    uint64_t t = 0, inject = 0;
    size_t index = 0;
    uint64_t addr = 0;
    int bit = 0;
    w.on_cycle = [&](uint64_t c) {
      if (inject || c < 3) return;
      const Record& r = w.cycles[c - 1];
      if (!r.write_done || w.snaps.empty()) return;
      uint64_t a = w.snaps.back();
      if (c - 1 != a + 3) return;
      uint64_t write_addr = 0;
      for (uint64_t k = c - 1; k + 40 > c && k > 0; k--)
        if (w.cycles[k].aw_valid) {
          write_addr = w.cycles[k].aw_addr;
          break;
        }
      bool is_window = (write_addr >> 16) == CAN_WINDOW;
      if (is_window != bool(window)) return;
      int b = w.st.bit(ST_W);
      if (b == 0) return;  // the valid
      t = c - 1;
      inject = SelftestModel::inject_cycle(a, ST_W);
      index = r.index;
      addr = write_addr;
      bit = b;
      w.flips.push_back({inject, ST_W, b, false});
    };
    // The timer period is varied, so that snapshots fall on every phase of the program loop.
    h.fault_window = true;
    for (int n = 0; n < 400 && !inject; n++) {
      h.write_reg(reg::CKPT_TIMER, 90 + (n * 37) % 113);
      h.run_until(1500, [&] { return inject != 0; });
    }
    h.run_until(200, [&] { return inject && h.cycle() > inject + 80; });
    w.on_cycle = nullptr;
    if (!inject) {
      check.expect(false, kind + ": stimulus: no write had its last handshake 3 cycles after a snap_ack");
      take_errors(result, h);
      continue;
    }
    check.expect(w.applied.size() == 1 && inject == t + 2, kind + ": flip not applied in t+2");
    size_t commits = h.commits.size();
    h.run(400);
    check.expect(h.commits.size() == commits, kind + ": the checkpoint with the miss committed");

    // fault outputs of a fatal miss seen in t+4
    SelftestModel model = w.st;
    MissOutcome want = model.miss(ST_W, inject, false, 0, 0);
    uint64_t end = h.cycle() - 1;  // last cycle stepped
    PinModel pin;
    pin.event(want.pin, PinModel::Kind::FATAL);
    std::string pin_error = pin_check(pin, edges_between(h, t, end), end, 0);
    check.expect(pin_error.empty(), kind + ": " + pin_error);
    check.expect(h.rst_req_seen && h.rst_req_rise == want.pin,
                 kind + ": rst_req_o rose in t+" + std::to_string(int64_t(h.rst_req_rise - t)) + ", expected t+5");
    uint64_t irq_rise = 0;
    for (uint64_t c : h.irq_rises)
      if (c > t && !irq_rise) irq_rise = c;
    check.expect(irq_rise == want.pin + 1,
                 kind + ": irq_o rose in t+" + std::to_string(int64_t(irq_rise - t)) + ", expected t+6 (E+2)");
    uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
    check.expect(cause == want.cause, kind + ": FAULT_CAUSE " + std::to_string(cause) + ", expected 6");
    check.expect(counter(h, reg::CNT_MISMATCH) == mismatches, kind + ": the miss counted as a mismatch");

    // the write never leaves
    size_t bus_before = 0, window_before = 0;
    for (size_t i = 0; i < index && i < h.main_log.insns.size(); i++) {
      const Insn& insn = h.main_log.insns[i];
      if (!insn.store || in_tcm(insn.addr)) continue;
      if ((insn.addr >> 16) == CAN_WINDOW) window_before++;
      else if (in_periph(insn.addr) && !in_fifo(insn.addr)) bus_before++;
    }
    // accepted AWs, and one more when an AW still waits for the bus
    size_t bus_aws = 0;
    for (uint64_t c = 0; c < w.cycles.size(); c++)
      if (w.cycles[c].bus_aw) bus_aws++;
    for (uint64_t c = w.cycles.size(); c-- > 0;)
      if (w.cycles[c].out) {
        if (w.cycles[c].bus_aw_valid && !w.cycles[c].bus_aw) bus_aws++;
        break;
      }
    check.expect(bus_aws <= bus_before, kind + ": " + std::to_string(bus_aws) + " AWs on axi_req_o, only " +
                                            std::to_string(bus_before) + " writes came before the missed one");
    check.expect(h.device->writes.size() <= bus_before, kind + ": the bus saw the missed write or a later one");
    check.expect(h.can_reg_writes.size() <= window_before,
                 kind + ": main_can_reg_o carried " + std::to_string(h.can_reg_writes.size()) + " writes, only " +
                     std::to_string(window_before) + " came before the missed one");
    check.expect(h.chk_can_reg_accesses <= h.can_reg_writes.size() + h.can_reg_reads,
                 kind + ": chk_can_reg_o carried more accesses than the main copies");
    char text[160];
    std::snprintf(text, sizeof text, "%s %08" PRIx64 " at t=%" PRIu64 ", W bit %d", kind.c_str(), addr, t, bit);
    result.detail += (result.detail.empty() ? "" : ", ") + std::string(text);
    for (const std::string& e : h.errors) check.expect(false, kind + ": " + e);
  }
  return result;
}

// SELF-TEST MISSES THAT MEET ANOTHER FAULT
// One run from reset per case, with the TCM slice as the missed
// slice and a retire flip as the ordinary mismatch, which never falls in the
// retire slice's own injection cycle.
SelftestResult selftest_meets_fault(const HarnessOptions& options) {
  SelftestResult result;
  Check check{result};
  const int target = ST_TCM;
  const int mismatch_bit = 3;  // of the retire slice
  constexpr uint32_t CAUSE_RB_REPEAT = 8;
  std::string detail;

  // One self-tested checkpoint from cycle from on: the TCM slice's injected bit
  // flipped in its injection cycle when miss is set, and a retire flip in
  // mismatch_at cycles after the snap_ack when it is not 0.
  struct Shot {
    uint64_t snap = 0, inject = 0;
    bool applied = false;
  };
  auto shoot = [&](Harness& h, Watch& w, uint64_t from, bool miss, uint64_t mismatch_at, Shot& shot) {
    shot = Shot{};
    if (!snap_from(h, w, from, 20000, shot.snap)) return false;
    shot.inject = SelftestModel::inject_cycle(shot.snap, target);
    const int bit = int(w.cycles[shot.snap].passed % uint64_t(SelftestModel::width(target)));
    const size_t before = w.applied.size();
    if (miss) w.flips.push_back({shot.inject, target, bit, false});
    if (mismatch_at) w.flips.push_back({shot.snap + mismatch_at, ST_RETIRE, mismatch_bit, false});
    const uint64_t last = std::max(shot.inject, shot.snap + mismatch_at);
    h.run_until(last + 2 - h.cycle(), [&] { return h.cycle() > last; });
    shot.applied = w.applied.size() == before + size_t(miss) + size_t(mismatch_at != 0);
    return shot.applied;
  };
  auto first_edge = [&](Harness& h, uint64_t from) -> uint64_t {
    for (uint64_t e : h.err_edges)
      if (e > from) return e;
    return 0;
  };
  // One run from reset, with the flips in place
  struct Run {
    Harness h;
    Watch w;
    explicit Run(const HarnessOptions& o) : h(o), w(h) {}
  };
  auto begin = [&](Run& run, Mode mode, uint32_t timer) {
    if (!check.expect(run.h.ok(), run.h.load_error()) || !start_lockstep(run.h, check, mode, timer)) return false;
    run.h.fault_window = true;
    return true;
  };
  struct Counts {
    uint32_t mismatch = 0, rollback = 0;
  };
  auto counts = [&](Harness& h) { return Counts{counter(h, reg::CNT_MISMATCH), counter(h, reg::CNT_ROLLBACK)}; };

  // A recoverable event seen in S: a rollback that releases, and the counters
  auto recoverable = [&](Harness& h, const std::string& name, uint64_t s, Counts before, uint32_t mismatches) {
    const bool released = h.run_until(5000, [&] { return release_after(h, s) != 0 || h.rst_req(); });
    check.expect(released && !h.rst_req(), name + ": no release, or a reset request");
    check.expect(first_edge(h, s - 2) == s + 1, name + ": first err_o edge in S+" +
                                                    std::to_string(int64_t(first_edge(h, s - 2) - s)) + ", expected S+1");
    Counts now = counts(h);
    check.expect(now.rollback == before.rollback + 1 && now.mismatch == before.mismatch + mismatches,
                 name + ": CNT_ROLLBACK +" + std::to_string(now.rollback - before.rollback) + " and CNT_MISMATCH +" +
                     std::to_string(now.mismatch - before.mismatch) + ", expected +1 and +" +
                     std::to_string(mismatches));
    return release_after(h, s);
  };
  // A fatal event seen in E with the given cause and no rollback
  auto fatal = [&](Harness& h, const std::string& name, uint64_t e, uint32_t cause, Counts before, uint32_t rollbacks) {
    h.run(200);
    const uint32_t seen = h.read_reg(reg::FAULT_CAUSE) & 0xf;
    check.expect(h.rst_req() && h.rst_req_rise == e + 1,
                 name + ": rst_req_o rose in E+" + std::to_string(int64_t(h.rst_req_rise - e)) + ", expected E+1");
    check.expect(seen == cause, name + ": FAULT_CAUSE " + std::to_string(seen) + ", expected " + std::to_string(cause));
    Counts now = counts(h);
    check.expect(now.rollback == before.rollback + rollbacks && now.mismatch == before.mismatch,
                 name + ": CNT_ROLLBACK +" + std::to_string(now.rollback - before.rollback) + " and CNT_MISMATCH +" +
                     std::to_string(now.mismatch - before.mismatch) + ", expected +" + std::to_string(rollbacks) +
                     " and +0");
    check.expect(release_after(h, e) == 0, name + ": main released after the fatal fault");
  };

  // FIRST MISS AND A MISMATCH, THEN A SECOND MISS AND A MISMATCH
  // The first is one recoverable event. The repeat flag it sets makes the next
  // miss of the bit fatal, and the mismatch of that cycle counts nothing.
  {
    Run run(options);
    Harness& h = run.h;
    Watch& w = run.w;
    if (!begin(run, MODE_ROLLBACK, 300)) return result;
    Counts before = counts(h);
    Shot first;
    if (check.expect(shoot(h, w, h.cycle(), true, target + 3, first), "miss and mismatch: flips not applied")) {
      const uint64_t release = recoverable(h, "miss and mismatch", first.inject + 2, before, 1);
      before = counts(h);
      Shot second;
      if (release && check.expect(shoot(h, w, release, true, target + 3, second), "second miss: flips not applied")) {
        check.expect(w.cycles[second.snap].passed == w.cycles[first.snap].passed, "second miss: P moved");
        fatal(h, "second miss and mismatch", second.inject + 2, CAUSE_SELFTEST, before, 0);
      }
      detail += "miss and mismatch in " + std::to_string(first.inject) + ", second in " +
                std::to_string(second.inject) + "; ";
    }
    take_errors(result, h);
  }

  // A MISMATCH ENDS THE REPEATED SELF-TEST BEFORE THE BIT IS CHECKED
  // The flag stays set, so the miss in the self-test after that is fatal.
  {
    Run run(options);
    Harness& h = run.h;
    Watch& w = run.w;
    if (!begin(run, MODE_ROLLBACK, 300)) return result;
    Counts before = counts(h);
    Shot first, ended, third;
    if (check.expect(shoot(h, w, h.cycle(), true, 0, first), "early mismatch: first miss not applied")) {
      uint64_t release = recoverable(h, "early mismatch, first miss", first.inject + 2, before, 0);
      before = counts(h);
      // the mismatch is seen in A+5, before the TCM check in A+9
      if (release && check.expect(shoot(h, w, release, false, 3, ended), "early mismatch: flip not applied"))
        release = recoverable(h, "early mismatch", ended.snap + 5, before, 1);
      before = counts(h);
      if (release && check.expect(shoot(h, w, release, true, 0, third), "early mismatch: third miss not applied"))
        fatal(h, "miss after the early mismatch", third.inject + 2, CAUSE_SELFTEST, before, 0);
      detail += "miss again after a mismatch in A+3; ";
    }
    take_errors(result, h);
  }

  // FIRST MISS WHEN THE ROLLBACK COUNT HAS REACHED RB_LIMIT
  // RB_LIMIT 1 and one released rollback to the checkpoint: the miss starts a
  // rollback in T+2 that escalates in T+3.
  {
    Run run(options);
    Harness& h = run.h;
    Watch& w = run.w;
    if (!begin(run, MODE_ROLLBACK, 300)) return result;
    h.write_reg(reg::RB_LIMIT, 1);
    Counts before = counts(h);
    uint64_t committed = 0;
    h.run_until(5000, [&] { return h.commits.size() > 0 && (committed = h.commits.back().cycle) + 20 < h.cycle(); });
    const uint64_t d = h.cycle() + 4;
    w.flips.push_back({d, ST_RETIRE, mismatch_bit, false});
    h.run(8);
    const uint64_t release = recoverable(h, "rollback before the limit", d + 2, before, 1);
    check.expect(h.commits.empty() || h.commits.back().cycle == committed, "limit: a commit before the mismatch");
    before = counts(h);
    Shot miss;
    if (release && check.expect(shoot(h, w, release, true, 0, miss), "limit: miss not applied")) {
      h.run(200);
      const std::vector<uint64_t> edges = edges_between(h, miss.inject, miss.inject + 6);
      check.expect(edges.size() >= 2 && edges[0] == miss.inject + 3 && edges[1] == miss.inject + 4,
                   "limit: err_o edges " + cycles_text(edges) + " after T " + std::to_string(miss.inject) +
                       ", expected T+3 and T+4");
      fatal(h, "miss at the limit", miss.inject + 3, CAUSE_RB_REPEAT, before, 1);
      detail += "miss at RB_LIMIT escalates";
    }
    take_errors(result, h);
  }

  // MISS AND A MISMATCH IN ONE CYCLE, FAIL-SILENT MODE
  // Both are fatal, and CAUSE_MISMATCH comes first in the order of Fault classes.
  {
    Run run(options);
    Harness& h = run.h;
    Watch& w = run.w;
    if (!begin(run, MODE_FAIL_SILENT, 300)) return result;
    Counts before = counts(h);
    Shot miss;
    if (check.expect(shoot(h, w, h.cycle(), true, target + 3, miss), "fail-silent: flips not applied")) {
      h.run(200);
      const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
      check.expect(cause == 1, "fail-silent miss and mismatch: FAULT_CAUSE " + std::to_string(cause) +
                                   ", expected CAUSE_MISMATCH");
      check.expect(h.rst_req() && h.rst_req_rise == miss.inject + 3,
                   "fail-silent miss and mismatch: rst_req_o rose in T+" +
                       std::to_string(int64_t(h.rst_req_rise - miss.inject)) + ", expected T+3");
      Counts now = counts(h);
      check.expect(now.mismatch == before.mismatch + 1 && now.rollback == before.rollback,
                   "fail-silent miss and mismatch: CNT_MISMATCH +" + std::to_string(now.mismatch - before.mismatch) +
                       " and CNT_ROLLBACK +" + std::to_string(now.rollback - before.rollback) +
                       ", expected one mismatch event and no rollback");
      detail += "; fail-silent miss and mismatch give cause " + std::to_string(cause);
    }
    take_errors(result, h);
  }

  // MISS DURING A MODE-CHANGE CHECKPOINT
  // Rollback mode with a change to fail-silent requested: the miss rolls back,
  // the change stays pending, and the checkpoint that serves it repeats the bit.
  {
    Run run(options);
    Harness& h = run.h;
    Watch& w = run.w;
    if (!begin(run, MODE_ROLLBACK, 0)) return result;
    Counts before = counts(h);
    const uint64_t from = h.cycle();
    h.write_reg(reg::MODE, MODE_FAIL_SILENT);
    Shot miss;
    if (check.expect(shoot(h, w, from, true, 0, miss), "mode change: miss not applied")) {
      check.expect(h.pins().main_ctrl.halt, "mode change: the missed checkpoint did not halt the main");
      const uint64_t release = recoverable(h, "miss in the mode-change checkpoint", miss.inject + 2, before, 0);
      const uint32_t mode = h.read_reg(reg::MODE);
      check.expect((mode & 3) == MODE_ROLLBACK && (mode & 0x10),
                   "mode change: MODE reads " + std::to_string(mode) + " after the release, expected the change pending");
      const bool served = release && h.run_until(20000, [&] { return !w.snaps.empty() && w.snaps.back() >= release; });
      check.expect(served, "mode change: no checkpoint after the release");
      if (served) {
        const uint64_t snap = *std::lower_bound(w.snaps.begin(), w.snaps.end(), release);
        check.expect(w.cycles[snap].passed == w.cycles[miss.snap].passed,
                     "mode change: P moved before the checkpoint that serves the change");
      }
      bool changed = false;
      for (int i = 0; i < 250 && !changed; i++) {
        h.run(20);
        changed = (h.read_reg(reg::MODE) & 0x13) == MODE_FAIL_SILENT;
      }
      check.expect(changed, "mode change: fail-silent never became effective");
      h.mode = MODE_FAIL_SILENT;
      check.expect(!h.rst_req(), "mode change: reset request");
      detail += "; miss in a mode-change checkpoint rolls back";
    }
    take_errors(result, h);
  }
  result.detail = detail;
  return result;
}
