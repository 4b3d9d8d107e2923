#include "tests_held.h"

#include <algorithm>
#include <cstdio>
#include <map>

#include "check.h"

namespace {

constexpr uint32_t IRQ_FATAL = 1u << 1;
constexpr uint32_t IRQ_CORRECTED = 1u << 3;
constexpr uint32_t CAN_WINDOW = 0x5000;

// release stages on an idle bus: command taken in R, beat i read in R+2+i, AW
// in R+AWLEN+6
constexpr uint64_t IDLE_AW = 6;
constexpr uint64_t LIMIT_FIRST = 8;   // P <= R + AWLEN + 8
constexpr uint64_t LIMIT_BEHIND = 2;  // P <= P(v) + max(AWLEN) + 2
constexpr uint64_t COMMAND_SEEN = 2;  // E of a command taken in T is T+2

// COMMAND WORD
constexpr int CMD_LEN = 17;
constexpr int CMD_ADDR = 25;
constexpr int CMD_INTERVAL = 61;
constexpr int CMD_CAN = 62;
constexpr int CMD_ERROR = 63;
constexpr int CMD_BASE = 64;
constexpr int CMD_RESERVED = 71;
constexpr int CMD_CHECK = 72;

// Field groups of the command word. A single upset flips the first bit, a
// double upset both. Fields of one bit pair up with a check bit.
struct Group {
  const char* name;
  int first, second;
};
const Group GROUPS[] = {
    {"qos", 0, 3},
    {"prot", 4, 6},
    {"cache", 7, 10},
    {"lock", 11, CMD_CHECK + 1},
    {"burst", 12, 13},
    {"size", 14, 16},
    {"len", CMD_LEN + 2, CMD_LEN + 7},
    {"addr", CMD_ADDR + 3, CMD_ADDR + 30},
    {"id", 57, 60},
    {"interval", CMD_INTERVAL, CMD_CHECK + 4},
    {"CAN target", CMD_CAN, CMD_CHECK + 2},
    {"error burst", CMD_ERROR, CMD_CHECK + 6},
    {"beat base", CMD_BASE + 1, CMD_BASE + 6},
    {"reserved", CMD_RESERVED, CMD_CHECK + 3},
    {"check", CMD_CHECK + 0, CMD_CHECK + 5},
};
constexpr int NUM_GROUPS = int(sizeof GROUPS / sizeof GROUPS[0]);

int group_index(const char* name) {
  for (int g = 0; g < NUM_GROUPS; g++)
    if (std::string(GROUPS[g].name) == name) return g;
  return 0;
}

// writes of one round of the program beats, and their beats
constexpr int ROUND_WRITES = 6;
constexpr int ROUND_BEATS[ROUND_WRITES] = {4, 1, 8, 1, 16, 3};
constexpr int BEAT_DATA = 0;
constexpr int BEAT_CHECK = HeldBeatModel::CHECK_BIT;

using Check = ResultCheck<HeldResult>;

void take_errors(Check& check, Harness& h, const std::string& when) {
  for (size_t i = 0; i < h.errors.size() && i < 5; i++) check.expect(false, h.errors[i] + " (" + when + ")");
  h.errors.clear();
}

}  // namespace

// RELEASE MONITOR

ReleaseMonitor::ReleaseMonitor(Harness& harness) : h_(harness) {
  h_.cycle_hook = [this](uint64_t cycle, const BlockIn& in, const BlockOut& out) { sample(cycle, in, out); };
}

ReleaseMonitor::~ReleaseMonitor() { h_.cycle_hook = nullptr; }

void ReleaseMonitor::clear() {
  writes_.clear();
  snaps_.clear();
  stream_ends_.clear();
  stalls_.clear();
  holds_.clear();
  window_reads_.clear();
  read_accesses_ = 0;
  aw_waiting_ = rst_req_ = false;
  next_wlast_ = next_bus_ = next_bus_beats_ = next_window_ = 0;
  last_aw_ = ~size_t(0);
  unmatched_ = checker_writes_ = main_window_writes_ = 0;
  rst_req_rises_.clear();
}

void ReleaseMonitor::drop(size_t first, size_t last) {
  for (size_t k = first; k < last && k < writes_.size(); k++) writes_[k].dropped = true;
}

void ReleaseMonitor::sample(uint64_t cycle, const BlockIn& in, const BlockOut& out) {
  if (out.rst_req && !rst_req_) rst_req_rises_.push_back(cycle);
  rst_req_ = out.rst_req;
  if (!in.rst_n) return;

  // MAIN PORT
  const AxiReq& main = in.main_axi;
  if (main.aw_valid && out.main_axi.aw_ready) {
    Write w;
    w.accepted = cycle;
    w.ax = main.aw;
    w.mode = h_.mode;
    w.window = h_.can_window != 0 && (main.aw.addr >> 16) == h_.can_window;
    w.error = main.aw.len > 15;
    w.measured = measuring_;
    writes_.push_back(w);
  }
  if (main.w_valid && out.main_axi.w_ready) {
    while (next_wlast_ < writes_.size() && writes_[next_wlast_].wlast) next_wlast_++;
    if (next_wlast_ < writes_.size()) {
      Write& w = writes_[next_wlast_];
      if (!w.error) w.main_beats.push_back({main.w_data, main.w_strb, main.w_last});
      if (main.w_last) w.wlast = cycle;
    }
  }
  if (main.ar_valid && out.main_axi.ar_ready && h_.can_window != 0 && (main.ar.addr >> 16) == h_.can_window)
    window_reads_.push_back(int(main.ar.len) + 1);
  if (in.main_stat.snap_ack) snaps_.push_back(cycle);
  if (in.main_stat.ckpt_valid && in.main_stat.ckpt_last && out.main_ctrl.ckpt_ready) stream_ends_.push_back(cycle);

  // SYSTEM MASTER
  const AxiReq& bus = out.axi;
  auto next_of = [this](size_t& index, bool window) {
    while (index < writes_.size() &&
           (writes_[index].error || writes_[index].dropped || writes_[index].window != window))
      index++;
    return index < writes_.size();
  };
  if (bus.aw_valid && !aw_waiting_) {
    if (next_of(next_bus_, false)) {
      writes_[next_bus_].presented = cycle;
      writes_[next_bus_].bus_ax = bus.aw;
      last_aw_ = next_bus_;
      next_bus_++;
    } else {
      unmatched_++;
    }
  }
  aw_waiting_ = bus.aw_valid && !in.axi_rsp.aw_ready;
  if (bus.aw_valid && in.axi_rsp.aw_ready && last_aw_ < writes_.size()) writes_[last_aw_].aw_taken = cycle;
  if (bus.w_valid && in.axi_rsp.w_ready && next_of(next_bus_beats_, false)) {
    Write& w = writes_[next_bus_beats_];
    w.out_beats.push_back({bus.w_data, bus.w_strb, bus.w_last});
    if (int(w.out_beats.size()) == w.beats()) {
      w.done = cycle;
      next_bus_beats_++;
    }
  }
  if ((bus.aw_valid && !in.axi_rsp.aw_ready) || (bus.w_valid && !in.axi_rsp.w_ready)) stalls_.push_back(cycle);

  // CAN REGISTER PORT
  CanReg access = unpack_can_reg(out.main_can_reg);
  if (access.valid && access.write) {
    main_window_writes_++;
    if (next_of(next_window_, true)) {
      Write& w = writes_[next_window_];
      if (w.out_beats.empty()) w.presented = cycle;
      w.out_beats.push_back({access.wdata, access.strb, false});
      w.window_addr.push_back(access.addr);
      if (int(w.out_beats.size()) == w.beats()) {
        w.done = cycle;
        next_window_++;
      }
    } else {
      unmatched_++;
    }
  }
  if (access.valid && !access.write) {
    if (read_accesses_ == 0) {
      holds_.push_back({cycle, cycle});
      read_accesses_ = window_reads_.empty() ? 1 : window_reads_.front();
      if (!window_reads_.empty()) window_reads_.pop_front();
    }
    holds_.back().last = cycle;
    read_accesses_--;
  }
  CanReg checker = unpack_can_reg(out.chk_can_reg);
  if (checker.valid && checker.write) checker_writes_++;

  if (before_sample) before_sample(cycle, in, out);
}

uint64_t ReleaseMonitor::release_cycle(size_t index) const {
  const Write& w = writes_[index];
  if (w.mode == MODE_FAIL_SILENT) return w.wlast ? w.wlast + 5 : 0;
  if (w.mode != MODE_ROLLBACK) return 0;
  // the interval closes at the first snap_ack from the acceptance on, and
  // commits in L+8 after the main's last stream word
  auto snap = std::lower_bound(snaps_.begin(), snaps_.end(), w.accepted);
  if (snap == snaps_.end()) return 0;
  auto last = std::upper_bound(stream_ends_.begin(), stream_ends_.end(), *snap);
  if (last == stream_ends_.end()) return 0;
  return HeldBeatModel::rollback_release(*last);
}

uint64_t ReleaseMonitor::stalls_between(uint64_t from, uint64_t to) const {
  auto a = std::upper_bound(stalls_.begin(), stalls_.end(), from);
  auto b = std::lower_bound(stalls_.begin(), stalls_.end(), to);
  return b > a ? uint64_t(b - a) : 0;
}

uint64_t ReleaseMonitor::holds_between(uint64_t from, uint64_t to) const {
  uint64_t cycles = 0;
  for (const Hold& hold : holds_) {
    uint64_t a = std::max(hold.first, from);
    uint64_t b = std::min(hold.last + 1, to);
    if (b > a) cycles += b - a;
  }
  return cycles;
}

ReleaseMonitor::Bound ReleaseMonitor::bound(size_t index) const {
  Bound b;
  const Write& w = writes_[index];
  b.release = release_cycle(index);
  if (!b.release || w.error || w.dropped) return b;
  uint64_t len = w.ax.len;
  uint64_t first = b.release + len + LIMIT_FIRST;
  uint64_t from = b.release;
  uint64_t limit = first;

  // the bus or window write before it, and the error bursts in between
  size_t v = index;
  while (v > 0) {
    v--;
    if (writes_[v].dropped) continue;
    if (!writes_[v].error) break;
    b.errors++;
  }
  if (v < index && !writes_[v].error && !writes_[v].dropped) {
    uint64_t before = writes_[v].presented;
    if (!before) before = bound(v).limit;
    if (!before) return Bound();
    uint64_t second = before + std::max<uint64_t>(writes_[v].ax.len, len) + LIMIT_BEHIND;
    b.behind = second > first;
    limit = std::max(first, second);
    from = std::min(from, before);
  }

  uint64_t to = w.presented ? w.presented : h_.cycle();
  b.stalls = int(stalls_between(from, to));
  if (w.window) b.window_reads = int(holds_between(from, to));
  b.limit = limit + uint64_t(b.errors + b.stalls + b.window_reads);
  return b;
}

std::string ReleaseMonitor::Stats::line(const std::string& name) const {
  char text[400];
  std::snprintf(text, sizeof text,
                "release bound, %s: worst margin %d cycles, longest P-R %" PRIu64 " cycles against a limit of %" PRIu64
                ", %zu writes, %zu over the limit, %zu of %zu first writes on an idle port not at R+AWLEN+6",
                name.c_str(), writes ? worst_margin : 0, worst_delay, worst_limit, writes, over_limit, idle_late, idle);
  return text;
}

ReleaseMonitor::Stats ReleaseMonitor::check(std::vector<std::string>& failures) {
  Stats stats;
  for (size_t i = 0; i < writes_.size(); i++) {
    const Write& w = writes_[i];
    if (!w.measured || w.error || w.dropped) continue;
    Bound b = bound(i);
    std::string name = std::string(w.window ? "window" : "bus") + " write " + num(i) + " (AWLEN " + num(w.ax.len) +
                       ", accepted in " + num(w.accepted) + ")";
    if (!b.release) {
      if (w.presented) failures.push_back(name + " presented in " + num(w.presented) + " before its R is known");
      continue;
    }
    if (!w.presented) {
      if (b.limit && h_.cycle() > b.limit)
        failures.push_back(name + " not presented by its limit " + num(b.limit) + " (R " + num(b.release) + ")");
      continue;
    }
    if (w.presented < b.release)
      failures.push_back(name + " presented in " + num(w.presented) + ", before its R " + num(b.release));
    if (w.presented > b.limit) stats.over_limit++;
    if (w.presented > b.limit)
      failures.push_back(name + " presented " + num(w.presented - b.release) + " cycles after R, limit " +
                         num(b.limit - b.release) + " (" + num(b.errors) + " error bursts, " + num(b.stalls) +
                         " stall cycles, " + num(b.window_reads) + " window read cycles" +
                         (b.behind ? ", behind the write before it)" : ")"));
    stats.writes++;
    int margin = int(int64_t(b.limit) - int64_t(w.presented));
    if (margin < stats.worst_margin) stats.worst_margin = margin;
    if (w.presented - b.release > stats.worst_delay) {
      stats.worst_delay = w.presented - b.release;
      stats.worst_limit = b.limit - b.release;
    }

    // every older write gone before R: the stages give R+AWLEN+6 exactly
    bool idle = !w.window || holds_between(b.release, b.release + w.ax.len + IDLE_AW + 1) == 0;
    for (size_t k = 0; k < i && idle; k++)
      idle = writes_[k].dropped ? true
             : writes_[k].error ? release_cycle(k) && release_cycle(k) < b.release
                              : writes_[k].done && writes_[k].done < b.release;
    if (idle) {
      stats.idle++;
      if (w.presented != b.release + w.ax.len + IDLE_AW) stats.idle_late++;
      if (w.presented != b.release + w.ax.len + IDLE_AW)
        failures.push_back(name + " presented " + num(w.presented - b.release) +
                           " cycles after R with every older write gone, expected AWLEN+6 = " +
                           num(w.ax.len + IDLE_AW));
    }
  }
  return stats;
}

uint64_t ReleaseMonitor::drain_deadline() const {
  uint64_t deadline = 0, previous = 0;
  uint64_t first_release = 0;
  for (size_t i = 0; i < writes_.size(); i++) {
    const Write& w = writes_[i];
    if (w.error || w.dropped || w.done) continue;
    Bound b = bound(i);
    if (!b.release) continue;
    if (!first_release) first_release = b.release;
    uint64_t start = w.presented ? w.presented : b.limit;
    // beats follow in order, one per cycle from the cycle after the AW
    uint64_t end = std::max(start, previous) + uint64_t(w.beats());
    previous = end;
    deadline = std::max(deadline, end);
  }
  if (!deadline) return 0;
  return deadline + stalls_between(first_release, h_.cycle() + 1);
}

// RELEASE BOUND

namespace {

struct BoundCase {
  const char* name;
  Mode mode;
  int ready_percent;
};

// One harness per program, reset for every case
void run_bound_cases(Check& check, Harness& h, const std::vector<BoundCase>& cases, bool window, uint64_t cycles,
                     std::string& detail) {
  ReleaseMonitor monitor(h);
  for (const BoundCase& c : cases) {
    h.set_reset(true);
    h.run(8);
    h.set_reset(false);
    h.restart_program();
    h.mode = MODE_FAIL_SILENT;
    h.can_window = 0;
    monitor.pause();
    monitor.clear();
    h.device->set_latency(8, 70);
    h.configure_windows();
    h.write_reg(reg::CKPT_TIMER, 700);
    if (window) h.open_can_window(CAN_WINDOW);
    if (!enter_mode(check, h, c.mode, "(" + std::string(c.name) + ")")) continue;
    h.run(100);
    h.device->set_latency(8, c.ready_percent);
    size_t edges = h.err_edges.size();
    monitor.measure();
    h.run(cycles);
    // a last checkpoint, then every write that may leave is given its limit
    monitor.pause();
    h.write_reg(reg::CKPT_REQ, 1);
    h.run(2000);
    h.run_until(20000, [&] {
      uint64_t deadline = monitor.drain_deadline();
      return !deadline || h.cycle() > deadline;
    });

    std::vector<std::string> failures;
    ReleaseMonitor::Stats stats = monitor.check(failures);
    for (size_t i = 0; i < failures.size() && i < 6; i++) check.expect(false, std::string(c.name) + ": " + failures[i]);
    if (failures.size() > 6) check.expect(false, std::string(c.name) + ": " + num(failures.size() - 6) + " further");
    check.expect(stats.writes >= 30, std::string(c.name) + ": only " + num(stats.writes) + " writes measured");
    check.expect(monitor.unmatched() == 0,
                 std::string(c.name) + ": " + num(monitor.unmatched()) + " presentations without an accepted write");
    check.expect(h.err_edges.size() == edges, std::string(c.name) + ": err_o moved");
    std::string e = h.model->check_device_writes(h.device->writes, 0, false);
    check.expect(e.empty(), std::string(c.name) + ": " + e);
    take_errors(check, h, c.name);
    std::printf("%s\n", stats.line(c.name).c_str());
    if (!detail.empty()) detail += ", ";
    detail += c.name + std::string(" ") + num(stats.writes);
  }
}

}  // namespace

HeldResult release_bound(const HarnessOptions& beats, const HarnessOptions& window) {
  Check check;
  std::string detail;
  {
    Harness h(beats);
    if (!check.expect(h.ok(), h.load_error())) return check.result;
    h.main->set_burst_writes(HeldBeatModel::MAX_BURST);
    h.chk->set_burst_writes(HeldBeatModel::MAX_BURST);
    run_bound_cases(check, h,
                    {{"rollback, ready bus", MODE_ROLLBACK, 100},
                     {"rollback, backpressure", MODE_ROLLBACK, 35},
                     {"fail-silent, ready bus", MODE_FAIL_SILENT, 100},
                     {"fail-silent, backpressure", MODE_FAIL_SILENT, 35}},
                    false, 36000, detail);
  }
  {
    Harness h(window);
    if (!check.expect(h.ok(), h.load_error())) return check.result;
    run_bound_cases(check, h,
                    {{"window, rollback, ready bus", MODE_ROLLBACK, 100},
                     {"window, fail-silent, backpressure", MODE_FAIL_SILENT, 35}},
                    true, 8000, detail);
  }
  check.result.detail = detail + " writes";
  return check.result;
}

// HELD COMMAND UPSETS

namespace {

// One harness for every case of a program, reset between cases
struct Bench {
  Harness& h;
  Check& check;
  ReleaseMonitor monitor;
  HeldCommandModel model;
  HeldBeatModel beat_words;
  RamView store, beat_ram;
  uint64_t start_cycle = 0;
  uint32_t corrected_base = 0;
  std::string when;

  Bench(Harness& harness, Check& c, int max_burst)
      : h(harness), check(c), monitor(harness), beat_words(program_writes(harness.main_log, max_burst)) {}

  bool attach(const std::string& path) {
    if (path.empty()) {
      check.expect(false, "the command store is not named (TOP_CMD in dv/top/top.mk), so no command can be flipped");
      return false;
    }
    if (!store.attach(path) && !store.attach("TOP.flm_top." + path)) {
      check.expect(false, "command store " + path + " not found, or not readable through VPI (dv/top/top.vlt)");
      return false;
    }
    uint64_t low = 0, high = 0;
    bool readable = store.read(HeldCommandModel::ENTRIES - 1, low, high);
    check.expect(readable, "command store " + path + " has no entry " + num(HeldCommandModel::ENTRIES - 1));
    std::printf("  command store %s\n", store.path().c_str());
    return readable;
  }

  bool attach_beats() {
    std::vector<std::string> found;
    for (const RamInfo& ram : find_rams())
      if (ram.depth == HeldBeatModel::WORDS && ram.width == HeldBeatModel::WORD_BITS) found.push_back(ram.path);
    check.expect(found.size() == 1, num(found.size()) + " RAM arrays of 128 words of 80 bits, expected the beat RAM alone");
    return found.size() == 1 && beat_ram.attach(found.front());
  }

  const std::vector<ProgramWrite>& writes() const { return beat_words.writes(); }
  std::vector<int> beat_counts() const {
    std::vector<int> counts;
    for (const ProgramWrite& w : writes()) counts.push_back(w.beats);
    return counts;
  }
  HeldCommandModel::Release predict(const std::vector<int>& counts, size_t first, size_t last) {
    HeldCommandModel::Release outcome = model.release(counts, first, last);
    check.expect(outcome.unspecified.empty(), "model: " + outcome.unspecified + " " + when);
    return outcome;
  }

  bool begin(Mode mode, uint32_t irq_enable, const std::string& name, bool window = false) {
    when = "(" + name + ")";
    h.set_reset(true);
    h.run(8);
    h.set_reset(false);
    h.restart_program();
    monitor.before_sample = nullptr;
    monitor.clear();
    model.clear();
    h.mode = MODE_FAIL_SILENT;
    h.can_window = 0;
    h.can_reg_writes.clear();
    h.device->set_latency(8, 70);
    h.configure_windows();
    if (window) h.open_can_window(CAN_WINDOW);
    if (!enter_mode(check, h, mode, when)) return false;
    h.run(200);
    h.write_reg(reg::IRQ_STATUS, 0x3ff);
    h.write_reg(reg::IRQ_ENABLE, irq_enable);
    corrected_base = h.read_reg(reg::CNT_CORRECTED) & 0xffff;
    start_cycle = h.cycle();
    bool quiet_start = window || monitor.writes().empty();
    check.expect(quiet_start, "the program wrote before the mode was set, so entries are unknown " + when);
    return quiet_start;
  }

  // The main posted its writes up to and including those of round.
  bool wait_round(int round) {
    size_t count = size_t(ROUND_WRITES * (round + 1));
    bool done = h.run_until(20000, [&] {
      const auto& w = monitor.writes();
      return w.size() >= count && w[count - 1].wlast != 0;
    });
    check.expect(done, "round " + num(round) + ": the main did not post its writes " + when);
    h.run(10);
    return done;
  }

  // entry of a write numbered from reset, with no drop since
  static int entry(size_t write) { return HeldCommandModel::entry(write); }

  void flip_command(size_t write, int bit) {
    check.expect(store.flip(entry(write), bit), "command entry " + num(entry(write)) + " not flipped " + when);
    model.flip_command(write, bit);
  }
  void flip_group(size_t write, int group, bool twice) {
    flip_command(write, GROUPS[group].first);
    if (twice) flip_command(write, GROUPS[group].second);
  }
  void flip_beat(size_t write, int beat, int bit) {
    int word = beat_words.word(write, beat);
    check.expect(word >= 0 && beat_ram.flip(word, bit), "beat RAM word of write " + num(write) + " not flipped " + when);
    model.flip_beat(write, beat, bit);
  }

  // R of the interval closed by a software checkpoint
  uint64_t commit() {
    size_t stream_ends = 0;
    uint64_t last = 0;
    monitor.before_sample = [&](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
      if (in.main_stat.ckpt_valid && in.main_stat.ckpt_last && out.main_ctrl.ckpt_ready) {
        stream_ends++;
        last = cycle;
      }
    };
    h.write_reg(reg::CKPT_REQ, 1);
    bool done = h.run_until(5000, [&] { return stream_ends > 0; });
    monitor.before_sample = nullptr;
    check.expect(done, "no checkpoint stream after CKPT_REQ " + when);
    return done ? HeldBeatModel::rollback_release(last) : 0;
  }

  // writes first to count - 1 have left, then nothing more comes
  void drain(size_t count) {
    h.run_until(20000, [&] {
      const auto& w = monitor.writes();
      for (size_t k = 0; k < count && k < w.size(); k++)
        if (!w[k].error && !w[k].done) return false;
      return true;
    });
    h.run(600);
  }

  // Writes from first up to leave leave in full and unchanged. After a stop
  // no later write is presented.
  void expect_release(size_t first, size_t leave, bool stopped) {
    const auto& w = monitor.writes();
    bool late = false;
    for (size_t k = first; k < w.size(); k++) {
      const ReleaseMonitor::Write& write = w[k];
      std::string name = "write " + num(k) + " " + when;
      if (write.error) continue;
      if (k >= leave) {
        if (stopped && !late && (write.presented || !write.out_beats.empty())) {
          check.expect(false, name + " was presented after the release had to stop");
          late = true;
        }
        continue;
      }
      check.expect(write.done != 0, name + " did not leave in full (" + num(write.out_beats.size()) + " of " +
                                        num(write.beats()) + " beats)");
      if (!write.window && write.presented)
        check.expect(same_ax(write.bus_ax, write.ax),
                     name + ": AW " + ax_text(write.bus_ax) + " on axi_req_o, the main sent " + ax_text(write.ax));
      for (size_t b = 0; b < write.out_beats.size() && b < write.main_beats.size(); b++) {
        const ReleaseMonitor::Beat& a = write.out_beats[b];
        const ReleaseMonitor::Beat& m = write.main_beats[b];
        bool last_ok = write.window || a.last == m.last;
        if (a.data != m.data || a.strb != m.strb || !last_ok) {
          check.expect(false, name + " beat " + num(b) + " left as " + hex(a.strb) + "/" + hex(a.data) +
                                  ", the main wrote " + hex(m.strb) + "/" + hex(m.data));
          break;
        }
      }
      if (write.window && !write.window_addr.empty())
        check.expect(write.window_addr.front() == (write.ax.addr & 0xfff),
                     name + " first window access at " + hex(write.window_addr.front()) + ", AWADDR " +
                         hex(write.ax.addr));
    }
    check.expect(monitor.unmatched() == 0, num(monitor.unmatched()) + " presentations without an accepted write " + when);
    if (h.can_window) {
      // the checker copies get exactly the main copies' accesses
      h.run(STAGGER + 1);
      check.expect(monitor.checker_writes() == monitor.main_window_writes(),
                   "chk_can_reg_o carried " + num(monitor.checker_writes()) + " write accesses, main_can_reg_o " +
                       num(monitor.main_window_writes()) + " " + when);
    }
  }

  void expect_corrected(int total) {
    uint32_t count = h.read_reg(reg::CNT_CORRECTED) & 0xffff;
    check.expect(count == corrected_base + uint32_t(total),
                 "CNT_CORRECTED rose by " + num(count - corrected_base) + " " + when + ", expected " + num(total));
  }

  std::vector<uint64_t> err_edges() const { return h.err_edges_from(start_cycle); }
  uint64_t first_irq(uint64_t from) const {
    for (uint64_t c : h.irq_rises)
      if (c >= from) return c;
    return 0;
  }

  void expect_quiet() {
    check.expect(err_edges().empty(), "err_o moved " + when);
    check.expect(monitor.rst_req_rises().empty(), "rst_req_o raised " + when);
    uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
    check.expect(cause == 0, "FAULT_CAUSE is " + num(cause) + " " + when);
  }

  void expect_fatal(uint64_t seen) {
    expect_fatal_event(check, h, seen, err_edges(), monitor.rst_req_rises(), first_irq(start_cycle), when);
  }

  // The release stops at an uncorrectable word with the writes before it gone.
  void expect_stop(const HeldCommandModel::Release& outcome, int corrected) {
    drain(outcome.leave);
    expect_release(0, outcome.leave, true);
    expect_fatal(0);
    expect_corrected(corrected);
  }

  void finish() { take_errors(check, h, when); }
};

// Upsets of one case: write within the round, field group, single or double
struct Upset {
  int write;
  int group;
  bool twice;
};

}  // namespace

HeldResult held_cmd_upset(const HarnessOptions& beats, const HarnessOptions& window, const std::string& store_path) {
  Check check;
  int cases = 0, corrected_total = 0;
  {
    Harness h(beats);
    if (!check.expect(h.ok(), h.load_error())) return check.result;
    h.main->set_burst_writes(HeldBeatModel::MAX_BURST);
    h.chk->set_burst_writes(HeldBeatModel::MAX_BURST);
    Bench bench(h, check, HeldBeatModel::MAX_BURST);
    if (!bench.attach(store_path) || !bench.attach_beats()) return check.result;

    const std::vector<ProgramWrite>& writes = bench.writes();
    const int rounds = 6;
    bool planned = writes.size() >= size_t(ROUND_WRITES * rounds);
    for (size_t k = 0; planned && k < size_t(ROUND_WRITES * rounds); k++)
      planned = writes[k].beats == ROUND_BEATS[k % ROUND_WRITES];
    check.expect(planned, "the program does not post six rounds of 4, 1, 8, 1, 16 and 3 beats");
    if (!planned) return check.result;
    std::vector<int> counts = bench.beat_counts();

    // SINGLE UPSETS, ROLLBACK MODE
    // Every field group once, in six rounds, so the entries wrap from 31 to 0
    // in the last one. The first upset of a round is in its oldest write, whose
    // E is predicted. The AWLEN bit 7, error-burst and CAN target flips would
    // skip or misroute the write if a field were used before its correction.
    const std::vector<std::vector<Upset>> single = {
        {{0, group_index("addr"), false}, {1, group_index("len"), false}, {2, group_index("error burst"), false},
         {3, group_index("CAN target"), false}, {4, group_index("beat base"), false}, {5, group_index("check"), false}},
        {{0, group_index("interval"), false}, {2, group_index("id"), false}, {4, group_index("qos"), false},
         {5, group_index("reserved"), false}},
        {{0, group_index("prot"), false}, {1, group_index("cache"), false}, {3, group_index("lock"), false}},
        {{0, group_index("burst"), false}, {4, group_index("size"), false}},
        {{0, group_index("check"), false}, {5, group_index("addr"), false}},
        // writes 30 and 31 of the run sit in entries 30 and 31, write 32 in entry 0
        {{0, group_index("len"), false}, {1, group_index("beat base"), false}, {2, group_index("error burst"), false},
         {5, group_index("interval"), false}},
    };
    if (bench.begin(MODE_ROLLBACK, IRQ_CORRECTED, "single upsets")) {
      int corrected = 0;
      for (int round = 0; round < rounds; round++) {
        bench.when = "(single upsets, round " + num(round) + ")";
        if (!bench.wait_round(round)) break;
        size_t first = size_t(ROUND_WRITES * round);
        size_t last = first + ROUND_WRITES;
        check.expect(bench.monitor.writes()[first].presented == 0,
                     "round held before its commit " + bench.when);
        for (const Upset& u : single[round]) bench.flip_group(first + size_t(u.write), u.group, u.twice);
        uint64_t r = bench.commit();
        HeldCommandModel::Release outcome = bench.predict(counts, first, last);
        check.expect(!outcome.uncorrectable && outcome.leave == size_t(ROUND_WRITES), "model: round does not leave " + bench.when);
        bench.drain(last);
        bench.expect_release(first, last, false);
        const ReleaseMonitor::Write& oldest = bench.monitor.writes()[first];
        check.expect(oldest.presented == r + oldest.ax.len + IDLE_AW,
                     "oldest write presented " + num(oldest.presented - r) + " cycles after R, expected AWLEN+6 = " +
                         num(oldest.ax.len + IDLE_AW) + " " + bench.when);
        uint64_t irq = bench.first_irq(r);
        uint64_t irq_due = r + COMMAND_SEEN + 2;
        check.expect(irq == irq_due, "irq_o (IRQ_CORRECTED) rises " + (irq ? num(irq - r) : std::string("never")) +
                                         " cycles after R, expected " + num(irq_due - r) + " " + bench.when);
        corrected += outcome.corrected;
        bench.expect_corrected(corrected);
        check.expect(h.read_reg(reg::IRQ_STATUS) & IRQ_CORRECTED, "IRQ_CORRECTED not set " + bench.when);
        h.write_reg(reg::IRQ_STATUS, IRQ_CORRECTED);
      }
      bench.when = "(single upsets)";
      bench.expect_quiet();
      corrected_total += corrected;
      cases++;
    }
    bench.finish();

    // DOUBLE UPSETS, ROLLBACK MODE
    // In the oldest write of the interval, E = R+2 and nothing leaves. A single
    // upset in its beats and one in the next command are never read or counted.
    // In the youngest write, the five before it leave in full against a slower
    // bus, with single upsets in two older commands counted.
    const char* const oldest_groups[] = {"qos", "lock", "size", "addr", "interval", "error burst", "reserved", "check"};
    const char* const youngest_groups[] = {"prot", "burst", "len", "id", "CAN target", "beat base", "cache"};
    for (const char* name : oldest_groups) {
      if (!bench.begin(MODE_ROLLBACK, IRQ_FATAL, std::string("double ") + name + ", oldest write") ||
          !bench.wait_round(0))
        continue;
      bench.flip_group(0, group_index(name), true);
      bench.flip_beat(0, 2, BEAT_DATA + 17);
      bench.flip_command(1, CMD_ADDR + 9);
      uint64_t r = bench.commit();
      HeldCommandModel::Release outcome = bench.predict(counts, 0, ROUND_WRITES);
      check.expect(outcome.uncorrectable && outcome.bad_command && outcome.leave == 0, "model: nothing leaves " + bench.when);
      bench.drain(0);
      bench.expect_release(0, outcome.leave, true);
      bench.expect_fatal(r ? r + COMMAND_SEEN : 0);
      bench.expect_corrected(0);
      bench.finish();
      cases++;
    }
    for (const char* name : youngest_groups) {
      if (!bench.begin(MODE_ROLLBACK, IRQ_FATAL, std::string("double ") + name + ", youngest write") ||
          !bench.wait_round(0))
        continue;
      bench.flip_group(5, group_index(name), true);
      bench.flip_command(1, CMD_CHECK + 7);
      bench.flip_command(3, CMD_ADDR + 1);
      h.device->set_latency(8, 30);
      bench.commit();
      HeldCommandModel::Release outcome = bench.predict(counts, 0, ROUND_WRITES);
      check.expect(outcome.uncorrectable && outcome.bad_write == 5 && outcome.corrected == 2, "model: write 5 stays " + bench.when);
      bench.expect_stop(outcome, outcome.corrected);
      bench.finish();
      cases++;
    }

    // THE ENTRY BEING LOADED
    // Two bits flipped in the acceptance cycle of write 2 are overwritten by
    // the new word. One bit flipped in the cycle after the acceptance of write
    // 3 is an upset of the stored word and is counted.
    for (Mode mode : {MODE_ROLLBACK, MODE_FAIL_SILENT}) {
      std::string name = mode == MODE_ROLLBACK ? "entry being loaded, rollback" : "entry being loaded, fail-silent";
      if (!bench.begin(mode, IRQ_FATAL | IRQ_CORRECTED, name)) continue;
      size_t accepted = 0;
      uint64_t late_cycle = 0;
      bool flipped_late = false;
      bench.monitor.before_sample = [&](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
        if (late_cycle && cycle == late_cycle) {
          bench.flip_command(3, CMD_ADDR + 12);
          flipped_late = true;
        }
        if (in.main_axi.aw_valid && out.main_axi.aw_ready) {
          // overwritten at the end of this cycle, so the model sees nothing
          if (accepted == 2) {
            bench.store.flip(Bench::entry(2), GROUPS[group_index("addr")].first);
            bench.store.flip(Bench::entry(2), GROUPS[group_index("addr")].second);
          }
          if (accepted == 3) late_cycle = cycle + 1;
          accepted++;
        }
      };
      bool posted = bench.wait_round(0);
      bench.monitor.before_sample = nullptr;
      check.expect(flipped_late, "write 3 never accepted " + bench.when);
      if (!posted) continue;
      if (mode == MODE_ROLLBACK) bench.commit();
      HeldCommandModel::Release outcome = bench.predict(counts, 0, ROUND_WRITES);
      bench.drain(ROUND_WRITES);
      bench.expect_release(0, ROUND_WRITES, false);
      bench.expect_corrected(outcome.corrected);
      check.expect(outcome.corrected == 1, "model: one correction " + bench.when);
      bench.expect_quiet();
      bench.finish();
      cases++;
    }

    // UPSETS IN WRITES THAT A ROLLBACK DROPS
    // Two bits in write 1 and one in write 3, then a mismatch. The rollback
    // restores the mode-change checkpoint, the round is posted again into the
    // same entries and leaves clean, and nothing is counted or reported.
    if (bench.begin(MODE_ROLLBACK, IRQ_FATAL | IRQ_CORRECTED, "upsets in dropped writes") && bench.wait_round(0)) {
      bench.flip_group(1, group_index("addr"), true);
      bench.flip_group(3, group_index("check"), false);
      size_t restores = h.restore_cycles.size();
      h.fault_window = true;
      h.plan_fault({h.cycle(), false, S_RETIRE});
      bool restored = h.run_until(5000, [&] { return h.restore_cycles.size() > restores; });
      check.expect(restored, "no rollback after the mismatch " + bench.when);
      h.run(200);
      h.fault_window = false;
      size_t posted = bench.monitor.writes().size();
      check.expect(posted == ROUND_WRITES, num(posted) + " writes posted before the rollback " + bench.when);
      bench.monitor.drop(0, posted);
      if (restored && posted == ROUND_WRITES && bench.wait_round(1)) {
        bench.commit();
        bench.drain(2 * ROUND_WRITES);
        for (size_t k = 0; k < ROUND_WRITES; k++)
          check.expect(!bench.monitor.writes()[k].presented, "dropped write " + num(k) + " presented " + bench.when);
        bench.expect_release(ROUND_WRITES, 2 * ROUND_WRITES, false);
        bench.expect_corrected(0);
        check.expect(bench.monitor.rst_req_rises().empty(), "rst_req_o raised " + bench.when);
        uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
        check.expect(cause == 0, "FAULT_CAUSE is " + num(cause) + " " + bench.when);
        uint32_t irq = h.read_reg(reg::IRQ_STATUS);
        check.expect(!(irq & (IRQ_FATAL | IRQ_CORRECTED)), "IRQ_STATUS " + hex(irq) + " " + bench.when);
      }
      bench.finish();
      cases++;
    }

    // COMMAND AND BEAT BOTH UNCORRECTABLE
    // In one write: one event at the command's E, beats never read. Then the
    // command of write 5 and the last beat of write 4: the release stops at the
    // beat of write 4 with a single event, whichever result comes first.
    struct BothCase {
      const char* name;
      size_t command_write;
      const char* group;
      size_t beat_write;
      int beat, first_bit, second_bit;
      bool bad_command;  // the release stops at the command, otherwise at the beat
      size_t bad_write;
    };
    const BothCase both[] = {
        {"command and beat of write 2", 2, "len", 2, 1, BEAT_DATA + 3, BEAT_CHECK + 2, true, 2},
        {"command of write 5 and last beat of write 4", 5, "addr", 4, 15, BEAT_DATA + 40, BEAT_DATA + 41, false, 4},
    };
    for (const BothCase& c : both) {
      if (!bench.begin(MODE_ROLLBACK, IRQ_FATAL, c.name) || !bench.wait_round(0)) continue;
      bench.flip_group(c.command_write, group_index(c.group), true);
      bench.flip_beat(c.beat_write, c.beat, c.first_bit);
      bench.flip_beat(c.beat_write, c.beat, c.second_bit);
      bench.commit();
      HeldCommandModel::Release outcome = bench.predict(counts, 0, ROUND_WRITES);
      check.expect(outcome.uncorrectable && outcome.bad_command == c.bad_command && outcome.bad_write == c.bad_write,
                   "model: does not stop at the " + std::string(c.bad_command ? "command" : "beat") + " of write " +
                       num(c.bad_write) + " " + bench.when);
      bench.expect_stop(outcome, 0);
      bench.finish();
      cases++;
    }

    // FAIL-SILENT MODE
    // The bus takes nothing while rounds 0 and 1 are posted, so at most 20
    // beats are read and the commands of round 0's last write and of round 1
    // are not taken yet when they are flipped.
    struct FailSilentCase {
      const char* name;
      size_t write;
      int group;
      bool twice;
    };
    const FailSilentCase fail_silent[] = {
        {"fail-silent, single len and interval", 5, group_index("len"), false},
        {"fail-silent, double addr, youngest of round 0", 5, group_index("addr"), true},
        {"fail-silent, double check, youngest of round 0", 5, group_index("check"), true},
        {"fail-silent, double interval, oldest of round 1", ROUND_WRITES, group_index("interval"), true},
        {"fail-silent, double len, oldest of round 1", ROUND_WRITES, group_index("len"), true},
    };
    for (const FailSilentCase& c : fail_silent) {
      if (!bench.begin(MODE_FAIL_SILENT, c.twice ? IRQ_FATAL : IRQ_CORRECTED, c.name)) continue;
      h.device->set_latency(8, 0);
      if (!bench.wait_round(1)) continue;
      bench.flip_group(c.write, c.group, c.twice);
      if (!c.twice) bench.flip_group(ROUND_WRITES + 2, group_index("interval"), false);
      h.device->set_latency(8, 70);
      HeldCommandModel::Release outcome = bench.predict(counts, 0, 2 * ROUND_WRITES);
      check.expect(outcome.uncorrectable == c.twice, "model: outcome " + bench.when);
      bench.drain(c.twice ? outcome.leave : 2 * ROUND_WRITES);
      bench.expect_release(0, outcome.uncorrectable ? outcome.leave : 2 * ROUND_WRITES, outcome.uncorrectable);
      if (c.twice) bench.expect_fatal(0);
      else bench.expect_quiet();
      bench.expect_corrected(outcome.corrected);
      bench.finish();
      cases++;
    }
  }

  // CAN WINDOW WRITES
  // Commands flipped in the cycle after their acceptance, so every flip is
  // seen. Single upsets of the CAN target and error-burst flags keep the
  // target. Two bits in a window write stop the release there on both CAN
  // register ports and on the bus.
  {
    Harness h(window);
    if (!check.expect(h.ok(), h.load_error())) return check.result;
    Bench bench(h, check, 1);
    if (!bench.attach(store_path)) return check.result;
    struct WindowCase {
      const char* name;
      bool twice;
    };
    for (const WindowCase& c : {WindowCase{"window, single target flips", false}, WindowCase{"window, double", true}}) {
      if (!bench.begin(MODE_ROLLBACK, c.twice ? IRQ_FATAL : IRQ_CORRECTED, c.name, true)) continue;
      // The fourth window write from reset, then in the single case the bus
      // write and the window write after it. Each is flipped in the cycle
      // after its acceptance.
      const size_t none = ~size_t(0);
      size_t scanned = 0, window_seen = 0, target = none, bus_target = none, error_target = none;
      std::vector<std::pair<size_t, int>> due;  // write, bit
      bench.monitor.before_sample = [&](uint64_t, const BlockIn&, const BlockOut&) {
        for (const auto& d : due) bench.flip_command(d.first, d.second);
        due.clear();
        const auto& w = bench.monitor.writes();
        for (; scanned < w.size(); scanned++) {
          const ReleaseMonitor::Write& x = w[scanned];
          if (x.error) continue;
          if (target == none && x.window && ++window_seen == 4) {
            target = scanned;
            due.push_back({scanned, CMD_CAN});
            if (c.twice) due.push_back({scanned, CMD_ADDR + 2});
          } else if (!c.twice && target != none && bus_target == none && !x.window) {
            bus_target = scanned;
            due.push_back({scanned, CMD_CAN});
          } else if (!c.twice && bus_target != none && error_target == none && x.window) {
            error_target = scanned;
            due.push_back({scanned, CMD_ERROR});
          }
        }
      };
      auto armed = [&] { return c.twice ? target != none : error_target != none; };
      h.run_until(30000, armed);
      h.run(2);
      bench.monitor.before_sample = nullptr;
      check.expect(armed(), "window writes not seen " + bench.when);
      h.run(3000);
      h.write_reg(reg::CKPT_REQ, 1);
      h.run(3000);
      std::vector<int> counts;
      for (const ReleaseMonitor::Write& w : bench.monitor.writes()) counts.push_back(w.beats());
      size_t accepted = counts.size();
      HeldCommandModel::Release outcome = bench.predict(counts, 0, accepted);
      check.expect(outcome.uncorrectable == c.twice && (!c.twice || outcome.bad_write == target), "model: outcome " + bench.when);
      size_t leave = c.twice ? target : bench.monitor.writes().size();
      // without an upset every committed write has left by now
      size_t committed = 0;
      for (size_t k = 0; k < accepted; k++)
        if (bench.monitor.release_cycle(k) && bench.monitor.release_cycle(k) + 2000 < h.cycle()) committed = k + 1;
      bench.expect_release(0, std::min(leave, committed), c.twice);
      if (c.twice) {
        bench.expect_fatal(0);
      } else {
        bench.expect_quiet();
        bench.expect_corrected(outcome.corrected);
        corrected_total += outcome.corrected;
      }
      bench.finish();
      cases++;
    }
  }

  check.result.detail = num(cases) + " cases, " + num(corrected_total) + " corrected commands";
  return check.result;
}

// CNT_CORRECTED CLEARED WHILE CORRECTIONS WAIT
// Single-beat writes against a ready bus take one command and read one beat
// per cycle, so with a flip in every command and every beat two corrections
// come in each cycle and the counter, which rises by one per cycle, falls
// behind. The writes held in a full buffer are flipped while nothing drains.
// Every correction of a write is seen before the write is presented, so once
// the last flipped write is presented CNT_CORRECTED is written while some
// corrections still wait to be added. Those are discarded, and the counter
// stays 0 until three more beats are flipped, after which it must read 3.
HeldResult cnt_corrected_clear(const HarnessOptions& options, const std::string& store_path) {
  Check check;
  HarnessOptions o = options;
  o.axi_ready_percent = 100;
  Harness h(o);
  if (!check.expect(h.ok(), h.load_error())) return check.result;
  h.main->set_burst_writes(1);
  h.chk->set_burst_writes(1);
  Bench bench(h, check, 1);
  if (!bench.attach(store_path) || !bench.attach_beats()) return check.result;
  bench.when = "(clear while corrections wait)";
  uint64_t last_snap = 0;  // the main's last snap_ack
  bench.monitor.before_sample = [&](uint64_t cycle, const BlockIn& in, const BlockOut&) {
    if (in.main_stat.snap_ack) last_snap = cycle;
  };
  h.set_reset(true);
  h.run(8);
  h.set_reset(false);
  h.restart_program();
  bench.monitor.clear();
  bench.model.clear();
  h.mode = MODE_FAIL_SILENT;
  h.device->set_latency(1, 100);
  h.configure_windows();
  check.expect(h.set_mode(MODE_ROLLBACK), "rollback mode entered");
  h.run(300);

  // Writes of one interval accepted and not presented, once nothing has drained
  // for a while. A write accepted after the first snap_ack from the oldest one's
  // acceptance on is left out, because it leaves only at the next commit and the
  // counter would catch up meanwhile.
  auto held_writes = [&](size_t at_least, size_t& first, size_t& last) {
    uint64_t last_presented = 0;
    bool found = h.run_until(40000, [&] {
      const auto& w = bench.monitor.writes();
      size_t held = 0;
      first = w.size();
      for (size_t k = 0; k < w.size(); k++) {
        if (w[k].presented > last_presented) last_presented = w[k].presented;
        if (w[k].presented == 0 && w[k].wlast != 0) {
          held++;
          first = std::min(first, k);
        }
      }
      last = w.size();
      while (last > first && w[last - 1].wlast == 0) last--;
      if (first < last) {
        const auto& snaps = bench.monitor.snaps();
        auto snap = std::lower_bound(snaps.begin(), snaps.end(), w[first].accepted);
        if (snap != snaps.end()) {
          bool whole = held == last - first;
          while (last > first && w[last - 1].accepted > *snap) last--;
          if (whole) held = last - first;
        }
      }
      uint64_t commit = h.commits.empty() ? 0 : h.commits.back().cycle;
      return held >= at_least && held == last - first && last_presented + 40 < h.cycle() && commit + 40 < h.cycle();
    });
    check.expect(found, "no " + num(at_least) + " held writes with nothing draining (stimulus)");
    return found;
  };
  auto presented = [&](size_t last) {
    bool done = h.run_until(20000, [&] {
      const auto& w = bench.monitor.writes();
      for (size_t k = 0; k < last; k++)
        if (k >= w.size() || w[k].presented == 0) return false;
      return true;
    });
    check.expect(done, "flipped writes up to " + num(last) + " never presented");
    return done;
  };

  // EVERY COMMAND AND BEAT OF THE HELD WRITES FLIPPED
  // The flipped writes must leave in one release. Held writes accepted after the last
  // snap_ack belong to a later interval, so they are left out when older ones wait too.
  size_t first = 0, last = 0;
  const bool found = held_writes(24, first, last);
  bench.monitor.before_sample = nullptr;
  if (!found) return check.result;
  size_t closed = first;
  while (closed < last && bench.monitor.writes()[closed].accepted < last_snap) closed++;
  if (closed > first) last = closed;
  for (size_t k = first; k < last; k++) {
    bench.flip_command(k, int(k % 61));
    bench.flip_beat(k, 0, int((k * 7) % 80));
  }
  std::vector<int> single(last + 64, 1);
  HeldCommandModel::Release flipped = bench.predict(single, first, last);
  check.expect(flipped.corrected == int(2 * (last - first)) && flipped.leave == last - first,
               "model: the flipped writes leave corrected");
  if (!presented(last)) return check.result;
  const uint64_t last_presented = bench.monitor.writes()[last - 1].presented;

  uint64_t write_access = 0;
  bench.monitor.before_sample = [&](uint64_t cycle, const BlockIn& in, const BlockOut&) {
    if (in.apb.psel && in.apb.penable && in.apb.pwrite && in.apb.paddr == reg::CNT_CORRECTED && !write_access)
      write_access = cycle;
  };
  const uint32_t base = h.read_reg(reg::CNT_CORRECTED) & 0xffff;
  h.run(2);
  const uint64_t read_setup = h.cycle();
  const uint32_t before = h.read_reg(reg::CNT_CORRECTED) & 0xffff;
  h.write_reg(reg::CNT_CORRECTED, 0);
  bench.monitor.before_sample = nullptr;
  // corrections added between the read's setup and the write's access phase,
  // at most one per cycle
  const uint64_t counted = uint64_t(before) + (write_access - read_setup);
  const uint64_t total = uint64_t(flipped.corrected);
  const uint64_t waiting = total + bench.corrected_base > counted ? total - counted : 0;
  check.expect(base < before && waiting > 0,
               "CNT_CORRECTED read " + num(base) + " and then " + num(before) + " in " + num(read_setup) +
                   ", so no correction was left to add when it was written in " + num(write_access) + " (stimulus)");
  check.expect(write_access > last_presented, "CNT_CORRECTED written in " + num(write_access) +
                                                  ", before the last flipped write was presented in " +
                                                  num(last_presented));
  h.run(200);
  const uint32_t after_clear = h.read_reg(reg::CNT_CORRECTED) & 0xffff;
  check.expect(after_clear == 0, "CNT_CORRECTED reads " + num(after_clear) + " after a write in " + num(write_access) +
                                     " with at least " + num(waiting) +
                                     " corrections of earlier cycles waiting, expected 0 (Registers)");

  // THREE MORE BEATS
  size_t next_first = 0, next_last = 0;
  if (!held_writes(4, next_first, next_last)) return check.result;
  bench.flip_beat(next_first, 0, 9);
  bench.flip_beat(next_first + 1, 0, 70);
  bench.flip_beat(next_last - 1, 0, 77);
  HeldCommandModel::Release more = bench.predict(single, next_first, next_last);
  if (!presented(next_last)) return check.result;
  h.run(100);
  const uint32_t after_more = h.read_reg(reg::CNT_CORRECTED) & 0xffff;
  check.expect(more.corrected == 3 && after_more == 3,
               "CNT_CORRECTED reads " + num(after_more) + " after three more corrected beats, expected 3");
  check.expect(!h.rst_req(), "no fatal fault");
  std::printf("  writes %zu to %zu flipped (%" PRIu64 " corrections), last presented in %" PRIu64
              ", CNT_CORRECTED read %u in %" PRIu64 ", written in %" PRIu64 " with %" PRIu64
              " or more waiting, then %u after three more\n",
              first, last - 1, total, last_presented, before, read_setup, write_access, waiting, after_more);
  bench.finish();
  check.result.detail = num(waiting) + " corrections waiting at the write, then " + num(after_more) + " counted";
  return check.result;
}
