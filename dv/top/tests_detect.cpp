#include "tests_detect.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>

#include "check.h"

namespace {

constexpr uint32_t IRQ_RECOVERABLE = 1u << 0;
constexpr uint32_t IRQ_FATAL = 1u << 1;
constexpr uint32_t IRQ_CAN = 1u << 7;
constexpr uint32_t CAUSE_MISMATCH = 1;
constexpr uint32_t CAUSE_RB_MISMATCH = 2;
constexpr uint32_t CAUSE_CAN_FAILSILENT = 9;
constexpr int QUIESCE = 8;            // rb_quiesce, S to the half resets
constexpr int COMMIT_AFTER_LAST = 8;  // the commit is in L+8

using Check = ResultCheck<DetectResult>;
using Kind = PinModel::Kind;

// COMPARED FIELDS
// Bit positions in the packed port values, first struct field in the top bits
enum Port { P_AXI, P_TCM, P_RETIRE, P_STAT, P_CAN };

struct Field {
  const char* slice;
  const char* name;
  Port port;
  int lsb, width;
  int valid;  // valid of the field's AXI4 channel, -1 for the other slices
};

const Field FIELDS[] = {
    {"AW", "aw.id", P_AXI, 196, 4, 138},
    {"AW", "aw.addr", P_AXI, 164, 32, 138},
    {"AW", "aw.len", P_AXI, 156, 8, 138},
    {"AW", "aw.size", P_AXI, 153, 3, 138},
    {"AW", "aw.burst", P_AXI, 151, 2, 138},
    {"AW", "aw.lock", P_AXI, 150, 1, 138},
    {"AW", "aw.cache", P_AXI, 146, 4, 138},
    {"AW", "aw.prot", P_AXI, 143, 3, 138},
    {"AW", "aw.qos", P_AXI, 139, 4, 138},
    {"AW", "aw_valid", P_AXI, 138, 1, 138},
    {"W", "w.data", P_AXI, 74, 64, 64},
    {"W", "w.strb", P_AXI, 66, 8, 64},
    {"W", "w.last", P_AXI, 65, 1, 64},
    {"W", "w_valid", P_AXI, 64, 1, 64},
    {"READY", "b_ready", P_AXI, 63, 1, -1},
    {"AR", "ar.id", P_AXI, 59, 4, 1},
    {"AR", "ar.addr", P_AXI, 27, 32, 1},
    {"AR", "ar.len", P_AXI, 19, 8, 1},
    {"AR", "ar.size", P_AXI, 16, 3, 1},
    {"AR", "ar.burst", P_AXI, 14, 2, 1},
    {"AR", "ar.lock", P_AXI, 13, 1, 1},
    {"AR", "ar.cache", P_AXI, 9, 4, 1},
    {"AR", "ar.prot", P_AXI, 6, 3, 1},
    {"AR", "ar.qos", P_AXI, 2, 4, 1},
    {"AR", "ar_valid", P_AXI, 1, 1, 1},
    {"READY", "r_ready", P_AXI, 0, 1, -1},
    {"TCM", "tcm.valid", P_TCM, 88, 1, -1},
    {"TCM", "tcm.write", P_TCM, 87, 1, -1},
    {"TCM", "tcm.addr", P_TCM, 72, 15, -1},
    {"TCM", "tcm.wdata", P_TCM, 8, 64, -1},
    {"TCM", "tcm.strb", P_TCM, 0, 8, -1},
    {"RETIRE", "retire.valid", P_RETIRE, 134, 1, -1},
    {"RETIRE", "retire.pc", P_RETIRE, 70, 64, -1},
    {"RETIRE", "retire.rd", P_RETIRE, 65, 5, -1},
    {"RETIRE", "retire.rd_we", P_RETIRE, 64, 1, -1},
    {"RETIRE", "retire.rd_wdata", P_RETIRE, 0, 64, -1},
    {"CAN", "can_tx", P_CAN, 0, 4, -1},
    {"CKPT", "halt_ack", P_STAT, 68, 1, -1},
    {"CKPT", "snap_ack", P_STAT, 67, 1, -1},
    {"CKPT", "ckpt_valid", P_STAT, 66, 1, -1},
    {"CKPT", "ckpt_last", P_STAT, 65, 1, -1},
    {"CKPT", "ckpt_data", P_STAT, 1, 64, -1},
    {"CKPT", "restore_ready", P_STAT, 0, 1, -1},
};

// a few single bits used by the timed cases
constexpr int RETIRE_PC2 = 72;
constexpr int RETIRE_VALID = 134;
constexpr int TCM_ADDR3 = 75;
constexpr int AW_ADDR3 = 167;
constexpr int W_DATA63 = 137;
constexpr int AR_LEN0 = 19;
constexpr int B_READY = 63;
constexpr int R_READY = 0;
constexpr int STAT_SNAP_ACK = 67;
constexpr int STAT_CKPT_LAST = 65;
constexpr int STAT_DATA10 = 11;
constexpr int STAT_DATA63 = 64;

std::string field_bit(const Field& f, int bit) {
  return std::string(f.slice) + " " + f.name + (f.width > 1 ? "[" + std::to_string(bit) + "]" : "");
}

// BENCH
// Flips bits of either half's packed outputs through the harness's port hook
// and records the main's side of every cycle through its cycle hook.
struct Flip {
  bool main = false;
  Port port = P_RETIRE;
  int bit = 0;
  uint64_t at = 0;  // the cycle of the flip, or the first one it may take with a condition
  std::function<uint64_t()> anchor;  // when set, at is offset cycles after it once it is known
  int64_t offset = 0;
  bool exact = true;    // only in cycle at
  int cycles = 1;       // consecutive cycles flipped
  int idle_valid = -1;  // wait for this bit of the port at 0
  std::function<bool(uint64_t)> when;
  bool event = true;  // a new fault for the harness's unanswered-load rule
  uint64_t first = 0;  // cycle of the first flip, 0 while pending
  int done = 0;
  bool late = false;  // its cycle passed without the flip
  uint64_t d() const { return first + (main ? STAGGER : 0); }
};

struct MainCycle {
  AxiReq axi;
  AxiRsp rsp;
  TcmReq tcm;
  TcmRsp tcm_rsp;
  CoreStat stat;
  CoreCtrl ctrl;
  bool rst_n = false;
};

class Bench {
 public:
  explicit Bench(Harness& h) : h_(h) {
    h.port_hook = [this](bool main, BitVec& axi, BitVec& tcm, BitVec& retire, BitVec& stat, BitVec& can) {
      apply(main, axi, tcm, retire, stat, can);
    };
    h.cycle_hook = [this](uint64_t cycle, const BlockIn& in, const BlockOut& out) { sample(cycle, in, out); };
  }
  ~Bench() {
    h_.port_hook = nullptr;
    h_.cycle_hook = nullptr;
  }

  size_t add(const Flip& f) {
    flips.push_back(f);
    return flips.size() - 1;
  }
  const MainCycle* at(uint64_t cycle) const {
    auto it = history.find(cycle);
    return it == history.end() ? nullptr : &it->second;
  }

  std::vector<Flip> flips;
  std::map<uint64_t, MainCycle> history;  // the last 16 cycles
  std::vector<uint64_t> rst_falls, rst_rises, halt_rises, halt_falls, snap_acks, stream_words, last_words;
  std::vector<bool> last_halted;  // the main's halt in the cycle of each last word

 private:
  void apply(bool main, BitVec& axi, BitVec& tcm, BitVec& retire, BitVec& stat, BitVec& can) {
    const uint64_t c = h_.cycle();
    for (Flip& f : flips) {
      if (f.main != main) continue;
      BitVec* bits = f.port == P_AXI ? &axi : f.port == P_TCM ? &tcm : f.port == P_RETIRE ? &retire
                     : f.port == P_STAT ? &stat : &can;
      if (f.first) {
        if (f.done < f.cycles && c == f.first + uint64_t(f.done)) {
          bits->flip(f.bit);
          f.done++;
        }
        continue;
      }
      if (f.anchor && !f.at) {
        uint64_t a = f.anchor();
        if (!a) continue;
        f.at = uint64_t(int64_t(a) + f.offset);
        if (f.at < c) f.late = true;
      }
      if (f.late || !f.at || c < f.at) continue;
      if (f.exact && c > f.at) {
        f.late = true;
        continue;
      }
      if (f.idle_valid >= 0 && bits->get(f.idle_valid, 1)) continue;
      if (f.when && !f.when(c)) continue;
      bits->flip(f.bit);
      f.first = c;
      f.done = 1;
      if (f.event) {
        FaultRecord record;
        record.inject_cycle = c;
        record.diverge_cycle = f.d();
        record.injected = true;
        record.plan.main = main;
        h_.faults.push_back(record);
      }
    }
  }

  void sample(uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    MainCycle m{in.main_axi, out.main_axi, in.main_tcm, out.main_tcm, in.main_stat, out.main_ctrl, out.main_rst_n};
    history[cycle] = m;
    while (!history.empty() && history.begin()->first + 16 < cycle) history.erase(history.begin());
    if (last_.rst_n && !out.main_rst_n) rst_falls.push_back(cycle);
    if (!last_.rst_n && out.main_rst_n) rst_rises.push_back(cycle);
    if (!last_.ctrl.halt && out.main_ctrl.halt) halt_rises.push_back(cycle);
    if (last_.ctrl.halt && !out.main_ctrl.halt) halt_falls.push_back(cycle);
    if (out.main_rst_n && in.main_stat.snap_ack) snap_acks.push_back(cycle);
    if (out.main_rst_n && in.main_stat.ckpt_valid && out.main_ctrl.ckpt_ready) {
      stream_words.push_back(cycle);
      if (in.main_stat.ckpt_last) {
        last_words.push_back(cycle);
        last_halted.push_back(out.main_ctrl.halt);
      }
    }
    last_ = m;
  }

  Harness& h_;
  MainCycle last_;
};

// HELPERS
uint64_t first_from(const std::vector<uint64_t>& list, uint64_t cycle) {
  for (uint64_t c : list)
    if (c >= cycle) return c;
  return 0;
}

std::vector<uint64_t> edges_in(const Harness& h, uint64_t from, uint64_t to) {
  std::vector<uint64_t> seen;
  for (uint64_t e : h.err_edges)
    if (e >= from && e <= to) seen.push_back(e);
  return seen;
}

std::string cycles_text(const std::vector<uint64_t>& list, uint64_t base) {
  if (list.size() == 1 && list[0] == 0) return "none";
  std::string text = "{";
  for (size_t i = 0; i < list.size() && i < 16; i++)
    text += (i ? " " : "") + std::string("D") + (list[i] >= base ? "+" : "-") +
            std::to_string(list[i] >= base ? list[i] - base : base - list[i]);
  if (list.size() > 16) text += " ... (" + std::to_string(list.size()) + ")";
  return text + "}";
}

uint32_t counter(Harness& h, uint32_t addr) { return h.read_reg(addr) & 0xffff; }

struct Latency {
  int min = 1 << 30, max = -1, count = 0;
  void add(int value) {
    min = std::min(min, value);
    max = std::max(max, value);
    count++;
  }
  void print(const char* what) const {
    if (count)
      std::printf("mismatch-to-pin latency: min %d max %d cycles over %d faults (%s)\n", min, max, count, what);
    else
      std::printf("mismatch-to-pin latency: no fault reached the pin (%s)\n", what);
  }
};

// EXPECTED OUTCOME
// The fault events of one run in order, each with the D of its first
// divergence. A recoverable event is released at the first fall of the main's
// halt after it.
struct Event {
  uint64_t d;
  Kind kind;
  uint32_t cause;  // fatal events
};

struct Counts {
  uint32_t mismatch = 0, rollback = 0;
};

Counts read_counts(Harness& h) {
  Counts n;
  n.mismatch = counter(h, reg::CNT_MISMATCH);
  n.rollback = counter(h, reg::CNT_ROLLBACK);
  return n;
}

// Runs until every recoverable event is released and its pattern has ended,
// or a fatal fault has shown a few periods, then checks the pin, the half
// resets, the reset request, irq_o and the registers against the events.
// from is the first cycle of the case, before any divergence.
void expect_events(Harness& h, Bench& b, Check& c, const std::string& name, const std::vector<Event>& events,
                   uint64_t from, const Counts& before, bool irq_checked, Latency* latency) {
  bool fatal = false;
  for (const Event& e : events) fatal |= e.kind == Kind::FATAL;
  if (events.empty()) {
    h.run(200);
  } else if (fatal) {
    h.run_until(100, [&] { return h.cycle() > events.back().d + 30; });
  } else {
    uint64_t last = events.back().d + 2 + QUIESCE;
    h.run_until(8000, [&] { return first_from(b.halt_falls, last) || h.rst_req(); });
    uint64_t release = first_from(b.halt_falls, last);
    h.run_until(400, [&] { return release && h.cycle() > release + 40 && h.cycle() > last + 40 && !h.err(); });
    c.expect(release != 0, name + ": the rollback was not released");
  }

  // PIN
  PinModel pin;
  uint64_t release = 0;
  for (size_t i = 0; i < events.size(); i++) {
    const Event& e = events[i];
    pin.event(e.d + PIN_LATENCY, e.kind);
    if (e.kind == Kind::RECOVERABLE) {
      release = first_from(b.halt_falls, e.d + 2 + QUIESCE);
      uint64_t next = i + 1 < events.size() ? events[i + 1].d + PIN_LATENCY : ~0ull;
      if (release && release < next) pin.released(release);
    }
  }
  const uint64_t until = h.cycle() - 1;
  const std::vector<uint64_t> seen = edges_in(h, from, until);
  const std::vector<uint64_t> want = pin.edges(until, release, false);
  const uint64_t base = events.empty() ? from : events.front().d;
  c.expect(seen == want || seen == pin.edges(until, release, true),
           name + ": err_o edges " + cycles_text(seen, base) + ", expected " + cycles_text(want, base));
  // The pattern of an earlier event can invert the pin between a later D and its D+3.
  for (size_t i = 0; i < events.size(); i++) {
    const Event& e = events[i];
    uint64_t edge = 0;
    for (uint64_t s : seen)
      if (s > e.d && !edge && (i == 0 || s == e.d + PIN_LATENCY)) edge = s;
    if (!edge)
      for (uint64_t s : seen)
        if (s > e.d && !edge) edge = s;
    if (latency && edge) latency->add(int(edge - e.d));
    c.expect(edge == e.d + PIN_LATENCY, name + ": err_o edge of the event's D at " + cycles_text({edge}, e.d));
  }

  // HALT, HALF RESETS AND RESET REQUEST
  bool fatal_seen = false;
  for (const Event& e : events) {
    if (e.kind == Kind::RECOVERABLE) {
      uint64_t fall = first_from(b.rst_falls, e.d);
      c.expect(fall == e.d + 2 + QUIESCE, name + ": half resets asserted at " + cycles_text({fall}, e.d) +
                                             ", expected S+8 = D+10");
      continue;
    }
    if (fatal_seen) continue;
    fatal_seen = true;
    c.expect(h.rst_req_seen && h.rst_req_rise == e.d + PIN_LATENCY,
             name + ": rst_req_o rose at " + (h.rst_req_seen ? cycles_text({h.rst_req_rise}, e.d) : "never") +
                 ", expected D+3");
    bool halted = b.history.count(h.cycle() - 1) && b.history.at(h.cycle() - 1).ctrl.halt;
    uint64_t halt_rise = first_from(b.halt_rises, e.d);
    c.expect(halted && (halt_rise == 0 || halt_rise <= e.d + PIN_LATENCY),
             name + ": the main's halt is not 1 from E+1 = D+3 (rise at " + cycles_text({halt_rise}, e.d) + ")");
    uint64_t fall = first_from(b.rst_falls, e.d);
    uint64_t earlier = 0;
    for (uint64_t f : b.rst_falls)
      if (f < e.d) earlier = f;
    bool held = earlier && (b.rst_rises.empty() || b.rst_rises.back() < earlier);
    c.expect(held || fall == e.d + PIN_LATENCY + 1,
             name + ": half resets asserted at " + cycles_text({fall}, e.d) + ", expected E+2 = D+4");
  }
  if (!fatal) c.expect(!h.rst_req(), name + ": rst_req_o raised");
  if (!events.empty() && irq_checked) {
    uint64_t rise = first_from(h.irq_rises, events.front().d);
    c.expect(rise == events.front().d + PIN_LATENCY + 1,
             name + ": irq_o rose at " + cycles_text({rise}, events.front().d) + ", expected D+4");
  }

  // REGISTERS
  uint32_t cause = 0;
  uint32_t rollbacks = 0;
  for (const Event& e : events) {
    if (e.kind == Kind::FATAL && !cause) cause = e.cause;
    if (e.kind == Kind::RECOVERABLE) rollbacks++;
  }
  Counts now = read_counts(h);
  uint32_t read_cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
  uint32_t status = h.read_reg(reg::IRQ_STATUS);
  c.expect(read_cause == cause, name + ": FAULT_CAUSE " + num(read_cause) + ", expected " + num(cause));
  c.expect(now.mismatch == before.mismatch + events.size(),
           name + ": CNT_MISMATCH rose by " + num(now.mismatch - before.mismatch) + ", expected " + num(events.size()));
  c.expect(now.rollback == before.rollback + rollbacks,
           name + ": CNT_ROLLBACK rose by " + num(now.rollback - before.rollback) + ", expected " + num(rollbacks));
  if (rollbacks) c.expect(status & IRQ_RECOVERABLE, name + ": IRQ_RECOVERABLE not set");
  if (fatal) c.expect(status & IRQ_FATAL, name + ": IRQ_FATAL not set");
}

// Reset, configuration and a running pair in the given mode. Every run of a
// case goes through exactly the same steps, so that cycles recorded in one run
// hold in the next.
bool prepare(Harness& h, Check& c, Mode mode, uint32_t timer, bool windows = true) {
  if (!c.expect(h.ok(), h.load_error())) return false;
  reset_block(h);
  if (windows) h.configure_windows();
  else h.write_reg(reg::KEY, reg::KEY_OPEN_VALUE);
  h.write_reg(reg::CKPT_TIMER, timer);
  if (mode != MODE_FAIL_SILENT && !c.expect(h.set_mode(mode, 50000), "mode " + num(mode) + " entered")) return false;
  if (!c.expect(wait_running(h), "main half runs")) return false;
  h.write_reg(reg::IRQ_ENABLE, IRQ_RECOVERABLE | IRQ_FATAL);
  h.run(300);
  return true;
}

void take_errors(Check& c, Harness& h, const std::string& name) { c.take(h.errors, name + ": "); }

}  // namespace

// EVERY COMPARED BIT, ROLLBACK MODE
DetectResult detect_every_bit(const HarnessOptions& options) {
  Check c;
  Harness h(options);
  Bench b(h);
  if (!prepare(h, c, MODE_ROLLBACK, 400)) return c.result;
  // Rollbacks follow one another without a commit between them.
  h.write_reg(reg::RB_LIMIT, 0);

  struct Row {
    std::string name;
    bool main;
    Port port;
    int bit, idle;
    bool can;
  };
  std::vector<Row> rows;
  for (const Field& f : FIELDS)
    for (int i = 0; i < f.width; i++)
      rows.push_back({"checker " + field_bit(f, i), false, f.port, f.lsb + i, f.valid, f.port == P_CAN});
  // The main's requests act on the system, so only fields without a valid of their
  // own are flipped there, while the channel is idle, and the retire trace.
  for (const Field& f : FIELDS) {
    int idle = f.port == P_TCM ? 88 : f.valid;
    bool request = (f.port == P_AXI && f.valid >= 0 && f.lsb != f.valid) || (f.port == P_TCM && f.lsb != 88);
    if (f.port != P_RETIRE && !request) continue;
    rows.push_back({"main " + field_bit(f, 0), true, f.port, f.lsb, idle, false});
    if (f.width > 1) rows.push_back({"main " + field_bit(f, f.width - 1), true, f.port, f.lsb + f.width - 1, idle, false});
  }

  Latency latency;
  size_t done = 0;
  for (const Row& row : rows) {
    const uint64_t from = h.cycle();
    h.write_reg(reg::IRQ_STATUS, 0x3ff);
    Counts before = read_counts(h);
    Flip f;
    f.main = row.main;
    f.port = row.port;
    f.bit = row.bit;
    f.at = h.cycle() + 1;
    f.exact = false;
    f.idle_valid = row.idle;
    size_t k = b.add(f);
    h.run_until(4000, [&] { return b.flips[k].first != 0; });
    if (!c.expect(b.flips[k].first != 0, row.name + ": the channel never went idle (stimulus)")) {
      b.flips[k].late = true;
      continue;
    }
    Check one;
    expect_events(h, b, one, row.name, {{b.flips[k].d(), Kind::RECOVERABLE, 0}}, from, before, true, &latency);
    if (row.can) one.expect(h.read_reg(reg::IRQ_STATUS) & IRQ_CAN, row.name + ": IRQ_CAN not set");
    for (const std::string& text : one.result.failures) c.result.failures.push_back(text);
    done++;
    if (h.rst_req()) {
      c.expect(false, row.name + ": the sweep stopped at a fatal fault");
      break;
    }
    // a CAN disagreement keeps its channel out of the compare until the guardian re-arms
    h.run(row.can ? 1500 : 20);
  }
  latency.print("every compared bit, rollback mode");
  take_errors(c, h, "sweep");
  c.result.detail = num(done) + " of " + num(rows.size()) + " bits, latency " + num(uint64_t(latency.min)) + " to " +
                    num(uint64_t(latency.max));
  return c.result;
}

// EVERY FIELD, FAIL-SILENT MODE
DetectResult detect_fields_failsilent(const HarnessOptions& options) {
  Check c;
  Latency latency;
  int runs = 0;
  for (const Field& f : FIELDS) {
    std::vector<int> bits = {0};
    if (f.port == P_CAN) bits = {0, 1, 2, 3};
    else if (f.width > 1) bits.push_back(f.width - 1);
    for (int bit : bits) {
      const std::string name = "checker " + field_bit(f, bit);
      Harness h(options);
      Bench b(h);
      if (!prepare(h, c, MODE_FAIL_SILENT, 400)) return c.result;
      // After reset a guardian channel is Held until the first bus idle, and only an Armed one compares.
      if (f.port == P_CAN) {
        bool armed = h.run_until(3000, [&] { return ((h.read_reg(reg::STATUS) >> 12) & 0xf) == 0xf; });
        c.expect(armed, name + ": the guardians were not Armed (stimulus)");
      }
      const uint64_t from = h.cycle();
      Counts before = read_counts(h);
      h.write_reg(reg::IRQ_ENABLE, IRQ_RECOVERABLE | IRQ_FATAL | IRQ_CAN);
      Flip flip;
      flip.port = f.port;
      flip.bit = f.lsb + bit;
      flip.at = h.cycle() + 1 + uint64_t(runs % 7);
      flip.exact = false;
      flip.idle_valid = f.valid;
      size_t k = b.add(flip);
      h.run_until(4000, [&] { return b.flips[k].first != 0; });
      if (!c.expect(b.flips[k].first != 0, name + ": the channel never went idle (stimulus)")) continue;
      // A CAN disagreement is the guardian's fault in the same cycle, which takes the cause.
      uint32_t cause = f.port == P_CAN ? CAUSE_CAN_FAILSILENT : CAUSE_MISMATCH;
      expect_events(h, b, c, name, {{b.flips[k].d(), Kind::FATAL, cause}}, from, before, true, &latency);
      if (f.port == P_CAN) c.expect(h.read_reg(reg::IRQ_STATUS) & IRQ_CAN, name + ": IRQ_CAN not set");
      take_errors(c, h, name);
      runs++;
    }
  }
  latency.print("low and high bit of every field, fail-silent mode");
  c.result.detail = num(uint64_t(runs)) + " fields and bits, latency " + num(uint64_t(latency.min)) + " to " +
                    num(uint64_t(latency.max));
  return c.result;
}

// TIMED CASES
namespace {

enum class Anchor {
  RUN,        // a cycle of the running pair
  RESET,      // the rise of chk_rst_no after a block reset
  FIRST,      // D of a first mismatch in the same run
  REARM,      // the rise of chk_rst_no at the end of the first mismatch's half reset
  RELEASE,    // the fall of the main's halt at the release of the first mismatch's rollback
  SNAP_ACK,   // the main's snap_ack
  STREAM,     // the main's 41st checkpoint word
  LAST_WORD,  // L, the main's last checkpoint word
  COMMIT,     // the commit, L+8
  MODE,       // the commit of the mode-change checkpoint
  MODE_REARM,  // the rise of chk_rst_no after a rollback begun in that commit cycle
  MODE_RELEASE,  // the fall of the main's halt at the release of that rollback
  ENTRY,      // the rise of chk_rst_no of a lockstep entry from split mode
  ENTERED,    // the fall of the main's halt at the release of an entry or mode change
  STALL,      // the main was held up in D-2
};

enum class Want { RECOVERABLE, FATAL, NONE };

enum class Stall { NONE, AW, W, AR, B, R, TCM };

struct Case {
  const char* name;
  Mode mode;
  Anchor anchor;
  int offset;  // D from the anchor
  bool main;
  Port port;
  int bit;
  Want want;
  uint32_t cause = 0;
  int cycles = 1;
  Stall stall = Stall::NONE;
  Mode target = MODE_FAIL_SILENT;  // of a mode change
};

const Case CASES[] = {
    // duration and repeats
    {"two cycles", MODE_ROLLBACK, Anchor::RUN, 0, false, P_RETIRE, RETIRE_PC2, Want::RECOVERABLE, 0, 2},
    {"three cycles", MODE_ROLLBACK, Anchor::RUN, 0, false, P_RETIRE, RETIRE_PC2, Want::RECOVERABLE, 0, 3},
    {"ten cycles, up to S+7", MODE_ROLLBACK, Anchor::RUN, 0, false, P_RETIRE, RETIRE_PC2, Want::RECOVERABLE, 0, 10},
    {"four cycles, fail-silent", MODE_FAIL_SILENT, Anchor::RUN, 0, false, P_RETIRE, RETIRE_PC2, Want::FATAL,
     CAUSE_MISMATCH, 4},
    {"second slice in D", MODE_ROLLBACK, Anchor::FIRST, 0, false, P_TCM, TCM_ADDR3, Want::NONE},
    {"second mismatch in D+1", MODE_ROLLBACK, Anchor::FIRST, 1, false, P_RETIRE, RETIRE_VALID, Want::NONE},
    {"second mismatch in D+2 = S", MODE_ROLLBACK, Anchor::FIRST, 2, false, P_TCM, TCM_ADDR3, Want::NONE},
    {"second mismatch in S+3", MODE_ROLLBACK, Anchor::FIRST, 5, false, P_RETIRE, RETIRE_VALID, Want::NONE},
    {"second mismatch in S+7", MODE_ROLLBACK, Anchor::FIRST, 9, false, P_RETIRE, RETIRE_VALID, Want::NONE},
    {"second mismatch in D+1, fail-silent", MODE_FAIL_SILENT, Anchor::FIRST, 1, false, P_TCM, TCM_ADDR3,
     Want::NONE},
    {"second mismatch in D+3, fail-silent", MODE_FAIL_SILENT, Anchor::FIRST, 3, false, P_RETIRE, RETIRE_VALID,
     Want::NONE},
    // after the re-arm and around the release
    {"chk_rst_no rise of the half reset", MODE_ROLLBACK, Anchor::REARM, 0, false, P_RETIRE, RETIRE_VALID,
     Want::FATAL, CAUSE_RB_MISMATCH},
    {"cycle after the chk_rst_no rise of the half reset", MODE_ROLLBACK, Anchor::REARM, 1, false, P_STAT, STAT_SNAP_ACK,
     Want::FATAL, CAUSE_RB_MISMATCH},
    {"restore stream, checker", MODE_ROLLBACK, Anchor::REARM, 20, false, P_TCM, TCM_ADDR3, Want::FATAL,
     CAUSE_RB_MISMATCH},
    {"main's second cycle out of its half reset", MODE_ROLLBACK, Anchor::REARM, 1, true, P_RETIRE, RETIRE_VALID,
     Want::FATAL, CAUSE_RB_MISMATCH},
    {"E ten cycles before the release", MODE_ROLLBACK, Anchor::RELEASE, -12, false, P_RETIRE, RETIRE_PC2, Want::FATAL,
     CAUSE_RB_MISMATCH},
    {"E in the cycle before the release", MODE_ROLLBACK, Anchor::RELEASE, -3, false, P_RETIRE, RETIRE_PC2,
     Want::FATAL, CAUSE_RB_MISMATCH},
    {"E in the release cycle", MODE_ROLLBACK, Anchor::RELEASE, -2, false, P_RETIRE, RETIRE_PC2, Want::FATAL,
     CAUSE_RB_MISMATCH},
    {"E in the cycle after the release", MODE_ROLLBACK, Anchor::RELEASE, -1, false, P_RETIRE, RETIRE_PC2,
     Want::RECOVERABLE},
    {"D in the release cycle", MODE_ROLLBACK, Anchor::RELEASE, 0, false, P_RETIRE, RETIRE_PC2, Want::RECOVERABLE},
    {"D five cycles after the release", MODE_ROLLBACK, Anchor::RELEASE, 5, false, P_RETIRE, RETIRE_PC2,
     Want::RECOVERABLE},
    // reset release
    {"chk_rst_no rise of a block reset", MODE_FAIL_SILENT, Anchor::RESET, 0, false, P_RETIRE, RETIRE_VALID,
     Want::FATAL, CAUSE_MISMATCH},
    {"cycle after the chk_rst_no rise of a block reset", MODE_FAIL_SILENT, Anchor::RESET, 1, false, P_TCM, TCM_ADDR3,
     Want::FATAL, CAUSE_MISMATCH},
    {"fifth cycle after the chk_rst_no rise of a block reset", MODE_FAIL_SILENT, Anchor::RESET, 5, false, P_STAT, STAT_SNAP_ACK,
     Want::FATAL, CAUSE_MISMATCH},
    {"main's second cycle after a block reset", MODE_FAIL_SILENT, Anchor::RESET, 1, true, P_RETIRE, RETIRE_VALID,
     Want::FATAL, CAUSE_MISMATCH},
    // The guardians are Held until the first bus idle after reset, so only the CAN slice sees this.
    {"CAN TX while the guardians are Held after reset", MODE_FAIL_SILENT, Anchor::RESET, 20, false, P_CAN, 2,
     Want::FATAL, CAUSE_MISMATCH},
    // checkpoints
    {"checker's snap_ack, fail-silent", MODE_FAIL_SILENT, Anchor::SNAP_ACK, 0, false, P_STAT, STAT_SNAP_ACK,
     Want::FATAL, CAUSE_MISMATCH},
    {"stream word, fail-silent", MODE_FAIL_SILENT, Anchor::STREAM, 0, false, P_STAT, STAT_DATA10, Want::FATAL,
     CAUSE_MISMATCH},
    {"last word, fail-silent", MODE_FAIL_SILENT, Anchor::LAST_WORD, 0, false, P_STAT, STAT_CKPT_LAST, Want::FATAL,
     CAUSE_MISMATCH},
    {"E in the commit cycle, fail-silent", MODE_FAIL_SILENT, Anchor::COMMIT, -2, false, P_RETIRE, RETIRE_PC2,
     Want::FATAL, CAUSE_MISMATCH},
    {"checker's snap_ack, rollback", MODE_ROLLBACK, Anchor::SNAP_ACK, 0, false, P_STAT, STAT_SNAP_ACK,
     Want::RECOVERABLE},
    {"stream word, rollback", MODE_ROLLBACK, Anchor::STREAM, 0, false, P_STAT, STAT_DATA63, Want::RECOVERABLE},
    {"last word, rollback", MODE_ROLLBACK, Anchor::LAST_WORD, 0, false, P_STAT, STAT_CKPT_LAST, Want::RECOVERABLE},
    {"main's stream word, rollback", MODE_ROLLBACK, Anchor::STREAM, 1, true, P_STAT, STAT_DATA10, Want::RECOVERABLE},
    {"main's stream word, fail-silent", MODE_FAIL_SILENT, Anchor::STREAM, 1, true, P_STAT, STAT_DATA63, Want::FATAL,
     CAUSE_MISMATCH},
    // self-test injections, A+3+k for slice k, with a mismatch on another slice
    {"AW self-test injection, retire mismatch", MODE_ROLLBACK, Anchor::SNAP_ACK, 1, false, P_RETIRE, RETIRE_PC2,
     Want::RECOVERABLE},
    {"RETIRE self-test injection, TCM mismatch", MODE_ROLLBACK, Anchor::SNAP_ACK, 6, false, P_TCM, TCM_ADDR3,
     Want::RECOVERABLE},
    {"CKPT self-test injection, b_ready mismatch", MODE_ROLLBACK, Anchor::SNAP_ACK, 8, false, P_AXI, B_READY,
     Want::RECOVERABLE},
    {"TCM self-test injection, retire mismatch, fail-silent", MODE_FAIL_SILENT, Anchor::SNAP_ACK, 5, false, P_RETIRE,
     RETIRE_PC2, Want::FATAL, CAUSE_MISMATCH},
    // lockstep entry from split mode
    {"chk_rst_no rise of a lockstep entry", MODE_SPLIT, Anchor::ENTRY, 0, false, P_RETIRE, RETIRE_VALID, Want::FATAL,
     CAUSE_MISMATCH, 1, Stall::NONE, MODE_FAIL_SILENT},
    {"cycle after the chk_rst_no rise of a lockstep entry", MODE_SPLIT, Anchor::ENTRY, 1, false, P_STAT,
     STAT_SNAP_ACK, Want::FATAL, CAUSE_MISMATCH, 1, Stall::NONE, MODE_FAIL_SILENT},
    {"restore stream of a lockstep entry", MODE_SPLIT, Anchor::ENTRY, 20, false, P_TCM, TCM_ADDR3, Want::FATAL,
     CAUSE_MISMATCH, 1, Stall::NONE, MODE_FAIL_SILENT},
    {"cycle after the release of a lockstep entry", MODE_SPLIT, Anchor::ENTERED, 1, false, P_RETIRE, RETIRE_VALID, Want::FATAL,
     CAUSE_MISMATCH, 1, Stall::NONE, MODE_FAIL_SILENT},
    {"five cycles after the release of a lockstep entry", MODE_SPLIT, Anchor::ENTERED, 5, false, P_RETIRE,
     RETIRE_VALID, Want::FATAL, CAUSE_MISMATCH, 1, Stall::NONE, MODE_FAIL_SILENT},
    {"five cycles after the release of a lockstep entry into rollback mode", MODE_SPLIT, Anchor::ENTERED, 5, false,
     P_RETIRE, RETIRE_PC2, Want::RECOVERABLE, 0, 1, Stall::NONE, MODE_ROLLBACK},
    // mode changes, halves halted
    {"fail-silent to rollback, E before the commit", MODE_FAIL_SILENT, Anchor::MODE, -3, false, P_RETIRE, RETIRE_PC2,
     Want::FATAL, CAUSE_MISMATCH, 1, Stall::NONE, MODE_ROLLBACK},
    {"fail-silent to rollback, E in the commit cycle", MODE_FAIL_SILENT, Anchor::MODE, -2, false, P_RETIRE,
     RETIRE_PC2, Want::FATAL, CAUSE_MISMATCH, 1, Stall::NONE, MODE_ROLLBACK},
    {"fail-silent to rollback, E after the commit", MODE_FAIL_SILENT, Anchor::MODE, -1, false, P_RETIRE, RETIRE_PC2,
     Want::RECOVERABLE, 0, 1, Stall::NONE, MODE_ROLLBACK},
    {"rollback to fail-silent, E before the commit", MODE_ROLLBACK, Anchor::MODE, -3, false, P_RETIRE, RETIRE_PC2,
     Want::RECOVERABLE, 0, 1, Stall::NONE, MODE_FAIL_SILENT},
    {"rollback to fail-silent, E in the commit cycle", MODE_ROLLBACK, Anchor::MODE, -2, false, P_RETIRE, RETIRE_PC2,
     Want::RECOVERABLE, 0, 1, Stall::NONE, MODE_FAIL_SILENT},
    {"rollback to fail-silent, E in the commit cycle, then after the re-arm", MODE_ROLLBACK, Anchor::MODE_REARM, 1,
     false, P_TCM, TCM_ADDR3, Want::FATAL, CAUSE_RB_MISMATCH, 1, Stall::NONE, MODE_FAIL_SILENT},
    {"rollback to fail-silent, E in the commit cycle, then after the release", MODE_ROLLBACK, Anchor::MODE_RELEASE,
     5, false, P_RETIRE, RETIRE_VALID, Want::FATAL, CAUSE_MISMATCH, 1, Stall::NONE, MODE_FAIL_SILENT},
    {"rollback to fail-silent, E after the commit", MODE_ROLLBACK, Anchor::MODE, -1, false, P_RETIRE, RETIRE_PC2,
     Want::FATAL, CAUSE_MISMATCH, 1, Stall::NONE, MODE_FAIL_SILENT},
    {"fail-silent to split, E before the commit", MODE_FAIL_SILENT, Anchor::MODE, -3, false, P_RETIRE, RETIRE_PC2,
     Want::FATAL, CAUSE_MISMATCH, 1, Stall::NONE, MODE_SPLIT},
    {"rollback to split, E before the commit", MODE_ROLLBACK, Anchor::MODE, -3, false, P_RETIRE, RETIRE_PC2,
     Want::RECOVERABLE, 0, 1, Stall::NONE, MODE_SPLIT},
    {"fail-silent to split, five cycles after the release", MODE_FAIL_SILENT, Anchor::ENTERED, 5, false, P_RETIRE,
     RETIRE_PC2, Want::NONE, 0, 1, Stall::NONE, MODE_SPLIT},
    {"split to fail-silent, E before the commit", MODE_SPLIT, Anchor::MODE, -3, false, P_RETIRE, RETIRE_PC2,
     Want::NONE, 0, 1, Stall::NONE, MODE_FAIL_SILENT},
    // the main held up two cycles before
    {"AW waiting", MODE_ROLLBACK, Anchor::STALL, 0, false, P_AXI, AW_ADDR3, Want::RECOVERABLE, 0, 1, Stall::AW},
    {"W waiting", MODE_ROLLBACK, Anchor::STALL, 0, false, P_AXI, W_DATA63, Want::RECOVERABLE, 0, 1, Stall::W},
    {"AR waiting", MODE_ROLLBACK, Anchor::STALL, 0, false, P_AXI, AR_LEN0, Want::RECOVERABLE, 0, 1, Stall::AR},
    {"B held by the core", MODE_ROLLBACK, Anchor::STALL, 0, false, P_AXI, B_READY, Want::RECOVERABLE, 0, 1,
     Stall::B},
    {"R held by the core", MODE_ROLLBACK, Anchor::STALL, 0, false, P_AXI, R_READY, Want::RECOVERABLE, 0, 1,
     Stall::R},
    {"TCM request waiting on a full log", MODE_ROLLBACK, Anchor::STALL, 0, false, P_TCM, TCM_ADDR3, Want::RECOVERABLE,
     0, 1, Stall::TCM},
    {"AW waiting, fail-silent", MODE_FAIL_SILENT, Anchor::STALL, 0, false, P_AXI, AW_ADDR3, Want::FATAL,
     CAUSE_MISMATCH, 1, Stall::AW},
    {"R held by the core, fail-silent", MODE_FAIL_SILENT, Anchor::STALL, 0, false, P_AXI, R_READY, Want::FATAL,
     CAUSE_MISMATCH, 1, Stall::R},
    // split mode
    {"split mode", MODE_SPLIT, Anchor::RUN, 0, false, P_RETIRE, RETIRE_VALID, Want::NONE},
};

bool stalled(const MainCycle& m, Stall stall) {
  if (!m.rst_n) return false;
  switch (stall) {
    case Stall::AW: return m.axi.aw_valid && !m.rsp.aw_ready;
    case Stall::W: return m.axi.w_valid && !m.rsp.w_ready;
    case Stall::AR: return m.axi.ar_valid && !m.rsp.ar_ready;
    case Stall::B: return m.rsp.b_valid && !m.axi.b_ready;
    case Stall::R: return m.rsp.r_valid && !m.axi.r_ready;
    case Stall::TCM: return m.tcm.valid && !m.tcm_rsp.ready;
    default: return false;
  }
}

const int FIRST_FLIP_GAP = 400;  // cycles from the end of the preparation to a first mismatch

// The commit of the mode-change checkpoint, the one streamed with the halves
// halted, once its last word is in
uint64_t mode_commit(const Bench* bench, uint64_t mark) {
  for (size_t i = 0; i < bench->last_words.size(); i++)
    if (bench->last_words[i] >= mark && bench->last_halted[i]) return bench->last_words[i] + COMMIT_AFTER_LAST;
  return 0;
}

struct CaseRun {
  std::unique_ptr<Harness> h;
  std::unique_ptr<Bench> b;
  uint64_t from = 0;
  Counts before;
  uint64_t first_d = 0;  // the first mismatch of a two-fault case
  size_t first_index = 0;  // its flip, when its cycle is found only during the run
  bool first_anchored = false;
  bool ok = false;
};

// A case run up to its first mismatch, or to its mode change, the same in every run of a case
CaseRun start_case(const HarnessOptions& options, const Case& k, Check& c) {
  CaseRun run;
  run.h = std::make_unique<Harness>(options);
  Harness& h = *run.h;
  run.b = std::make_unique<Bench>(h);
  Bench& b = *run.b;
  if (k.anchor == Anchor::RESET) {
    if (!c.expect(h.ok(), h.load_error())) return run;
    run.from = h.cycle();
    run.ok = true;
    return run;
  }
  if (k.stall != Stall::NONE) {
    for (CoreHalf* half : {h.main.get(), h.chk.get()}) {
      half->set_read_ahead(4);
      half->set_burst_writes(4);
      half->set_ready_low(30, 30);
    }
  }
  const bool after_commit = k.anchor == Anchor::MODE_REARM || k.anchor == Anchor::MODE_RELEASE;
  const bool change = k.anchor == Anchor::MODE || after_commit || k.anchor == Anchor::ENTRY ||
                      k.anchor == Anchor::ENTERED;
  const bool fill = k.stall == Stall::TCM;
  if (!prepare(h, c, k.mode, change || fill ? 0 : 400, !change)) return run;
  // Slow streams keep the high-water checkpoint open, so the stores fill the log.
  if (fill) {
    h.main->set_stream_delay(600);
    h.chk->set_stream_delay(600);
  }
  run.before = read_counts(h);
  run.from = h.cycle();
  if (k.anchor == Anchor::FIRST || k.anchor == Anchor::REARM || k.anchor == Anchor::RELEASE) {
    Flip first;
    first.port = P_RETIRE;
    first.bit = RETIRE_PC2 + 1;
    first.at = h.cycle() + FIRST_FLIP_GAP;
    run.first_d = first.at;
    b.add(first);
  }
  if (change) {
    h.write_reg(reg::MODE, uint32_t(k.target));
    run.from = h.cycle();
  }
  if (after_commit) {
    Flip first;
    first.port = P_RETIRE;
    first.bit = RETIRE_PC2 + 1;
    const uint64_t mark = run.from;
    const Bench* bench = &b;
    first.anchor = [bench, mark] { return mode_commit(bench, mark); };
    first.offset = -2;
    run.first_index = b.add(first);
    run.first_anchored = true;
  }
  run.ok = true;
  return run;
}

}  // namespace

DetectResult detect_cycles(const std::function<HarnessOptions(const std::string&)>& options_for) {
  Check c;
  Latency latency;
  // The release of the first rollback, recorded once for the release cases
  uint64_t release = 0;
  int cases = 0;
  for (const Case& k : CASES) {
    const std::string name = k.name;
    const char* program = k.stall == Stall::AW    ? "writes33"
                          : k.stall == Stall::TCM ? "fill"
                          : k.stall != Stall::NONE ? "ports"
                                                   : "basic";
    const HarnessOptions options = options_for(program);
    if (k.anchor == Anchor::RELEASE && !release) {
      CaseRun record = start_case(options, k, c);
      if (!record.ok) break;
      Harness& h = *record.h;
      const uint64_t reset = record.first_d + 2 + QUIESCE;
      h.run_until(8000, [&] { return first_from(record.b->halt_falls, reset) || h.rst_req(); });
      release = first_from(record.b->halt_falls, reset);
      if (!c.expect(release != 0, name + ": the recorded rollback was not released")) break;
      std::printf("  recorded run: D %" PRIu64 ", half resets %" PRIu64 ", release %" PRIu64 "\n", record.first_d,
                  first_from(record.b->rst_falls, record.first_d), release);
    }

    CaseRun run = start_case(options, k, c);
    if (!run.ok) break;
    Harness& h = *run.h;
    Bench& b = *run.b;
    Flip f;
    f.main = k.main;
    f.port = k.port;
    f.bit = k.bit;
    f.cycles = k.cycles;
    // the flip of the main is two cycles ahead of its D
    const int64_t shift = int64_t(k.offset) - (k.main ? STAGGER : 0);
    f.offset = shift;
    f.event = k.anchor != Anchor::FIRST && k.anchor != Anchor::REARM && k.anchor != Anchor::RELEASE &&
              k.anchor != Anchor::MODE_REARM && k.anchor != Anchor::MODE_RELEASE;
    Bench* bench = &b;
    const uint64_t mark = h.cycle();
    const uint64_t first_d = run.first_d;
    switch (k.anchor) {
      case Anchor::RUN: f.at = h.cycle() + 5 + uint64_t(shift); break;
      case Anchor::RESET:
        f.anchor = [&h] { return h.main_rst_rise ? h.main_rst_rise + STAGGER : 0; };
        break;
      case Anchor::FIRST: f.at = uint64_t(int64_t(first_d) + shift); break;
      case Anchor::REARM:
        f.anchor = [bench, first_d] {
          uint64_t rise = first_from(bench->rst_rises, first_d);
          return rise ? rise + STAGGER : 0;
        };
        break;
      case Anchor::RELEASE: f.at = uint64_t(int64_t(release) + shift); break;
      case Anchor::SNAP_ACK:
        f.anchor = [bench, mark] { return first_from(bench->snap_acks, mark) ? first_from(bench->snap_acks, mark) + STAGGER : 0; };
        break;
      case Anchor::STREAM:
        f.anchor = [bench, mark] {
          size_t n = 0;
          for (uint64_t w : bench->stream_words)
            if (w >= mark && ++n == 41) return w + STAGGER;
          return uint64_t(0);
        };
        break;
      case Anchor::LAST_WORD:
        f.anchor = [bench, mark] { return first_from(bench->last_words, mark) ? first_from(bench->last_words, mark) + STAGGER : 0; };
        break;
      case Anchor::COMMIT:
        f.anchor = [bench, mark] { return first_from(bench->last_words, mark) ? first_from(bench->last_words, mark) + COMMIT_AFTER_LAST : 0; };
        break;
      case Anchor::MODE: f.anchor = [bench, mark] { return mode_commit(bench, mark); }; break;
      case Anchor::MODE_REARM:
        f.anchor = [bench, &run] {
          const Flip& first = bench->flips[run.first_index];
          uint64_t rise = first.first ? first_from(bench->rst_rises, first.d()) : 0;
          return rise ? rise + STAGGER : 0;
        };
        break;
      case Anchor::MODE_RELEASE:
        f.anchor = [bench, &run] {
          const Flip& first = bench->flips[run.first_index];
          return first.first ? first_from(bench->halt_falls, first.d() + 2 + QUIESCE) : 0;
        };
        break;
      case Anchor::ENTRY:
        f.anchor = [bench, mark] { return first_from(bench->rst_rises, mark) ? first_from(bench->rst_rises, mark) + STAGGER : 0; };
        break;
      case Anchor::ENTERED:
        f.anchor = [bench, mark] { return first_from(bench->halt_falls, mark); };
        break;
      case Anchor::STALL:
        f.at = h.cycle() + 200;
        f.exact = false;
        f.when = [bench, &k](uint64_t t) {
          const MainCycle* m = bench->at(t - STAGGER);
          return m && stalled(*m, k.stall);
        };
        break;
    }
    if (k.anchor == Anchor::RESET) {
      reset_block(h);
      run.before = Counts{};
    }
    const size_t index = b.add(f);
    h.run_until(30000, [&] { return b.flips[index].first != 0 || b.flips[index].late || h.rst_req(); });
    const Flip& flip = b.flips[index];
    if (!c.expect(flip.first != 0 && !flip.late, name + ": the flip was not made in its cycle (stimulus)")) {
      take_errors(c, h, name);
      continue;
    }
    cases++;
    const uint64_t d = flip.d();
    const uint64_t before_d = run.first_anchored ? b.flips[run.first_index].d() : first_d;
    const uint64_t d1 = before_d ? before_d : d;
    const bool irq = k.anchor != Anchor::REARM && k.anchor != Anchor::RELEASE && k.anchor != Anchor::RESET;

    std::vector<Event> events;
    if (before_d) events.push_back({before_d, Kind::RECOVERABLE, 0});
    if (k.anchor == Anchor::FIRST && k.mode == MODE_FAIL_SILENT) events.back() = {first_d, Kind::FATAL, CAUSE_MISMATCH};
    const Want want = k.want;
    if (want == Want::RECOVERABLE) events.push_back({d, Kind::RECOVERABLE, 0});
    if (want == Want::FATAL) events.push_back({d, Kind::FATAL, k.cause});
    if (k.mode == MODE_SPLIT && k.anchor == Anchor::RUN) events.clear();
    const uint64_t from = k.anchor == Anchor::RESET ? h.release_cycle : run.from;
    expect_events(h, b, c, name, events, std::min(from, d1), run.before, irq, &latency);
    if (k.anchor == Anchor::COMMIT) {
      // the commit stands when the mismatch is seen in its cycle
      bool committed = false;
      for (const CommitRecord& record : h.commits) committed |= record.cycle > d;
      c.expect(committed, name + ": the checkpoint did not commit");
    }
    if (k.anchor == Anchor::RELEASE && k.offset >= 0)
      c.expect(first_from(b.halt_falls, first_d + 2 + QUIESCE) == release, name + ": the release moved from the recorded run");
    std::printf("  %s: D %" PRIu64 ", %zu events\n", name.c_str(), d, events.size());
    take_errors(c, h, name);
  }
  latency.print("timed cases");
  c.result.detail = num(uint64_t(cases)) + " cases";
  return c.result;
}
