#include "tests_page.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <random>

#include "check.h"
#include "tests_held.h"
#include "vpi_user.h"

namespace {

constexpr uint32_t IRQ_CORRECTED = 1u << 3;
constexpr uint32_t CAN_WINDOW = 0x5000;

// AWADDR in the command word, and the page bits of an address
constexpr int CMD_ADDR = 25;
constexpr int PAGE_LOW = 12;
constexpr int PAGE_BITS = 20;

// a read that waits only for a write whose bus B comes in b is accepted in b+3 at the earliest
constexpr uint64_t READ_AFTER_B = 3;
// After a flip the page check needs its registered compare and the registered
// ready, and a read accepted later than that obeys it.
constexpr uint64_t FLIP_SETTLE = 4;

// writes of one round of the program page, before its read
constexpr size_t ROUND_WRITES = 5;

// cycles a read waits at the port before the bus is let go, and the watchdog on one read
constexpr uint64_t HOLD_CYCLES = 400;
constexpr uint64_t READ_LIMIT = 20000;

using Check = ResultCheck<PageResult>;

uint64_t page_of(uint64_t addr) { return (addr >> PAGE_LOW) & ((1ull << PAGE_BITS) - 1); }

void take_errors(Check& check, Harness& h, const std::string& when) {
  for (size_t i = 0; i < h.errors.size() && i < 5; i++) check.expect(false, h.errors[i] + " " + when);
  h.errors.clear();
}

// ROUNDS OF THE PROGRAM
// Five writes to pages of their own, then a read of the page of one of them.
// Writes are numbered in program order, which is acceptance order.
struct Round {
  size_t first = 0;   // number of the round's first write
  size_t target = 0;  // the youngest write to the read's page
  int position = 0;   // of the target within the round
  uint64_t read_addr = 0;
};

std::vector<Round> program_rounds(const SpikeLog& log) {
  std::vector<Round> rounds;
  std::vector<uint64_t> writes;
  for (const Insn& insn : log.insns) {
    if (insn.store && in_periph(insn.addr)) writes.push_back(insn.addr);
    if (!insn.load || !in_periph(insn.addr) || writes.size() < ROUND_WRITES) continue;
    Round r;
    r.first = writes.size() - ROUND_WRITES;
    r.read_addr = insn.addr;
    r.target = r.first;
    for (size_t k = writes.size(); k-- > r.first;)
      if (page_of(writes[k]) == page_of(insn.addr)) {
        r.target = k;
        break;
      }
    r.position = int(r.target - r.first);
    rounds.push_back(r);
  }
  return rounds;
}

const char* position_name(int position) {
  return position == 0 ? "oldest" : position == int(ROUND_WRITES) - 1 ? "youngest" : "middle";
}

// PAGE BENCH
// Follows the rounds cycle by cycle: holds the bus from a round's first write
// until its read has waited HOLD_CYCLES, flips the planned command bit in the
// cycle after the target's AW acceptance, and records every read and bus B.
// A per-entry bit that decides whether a held write holds a page, and the
// moment its upset is made: in the cycle after the AW acceptance, after the B
// toward the main (the fill side is done with the write), or after the write
// has left on the bus.
enum class FlipAt { ACCEPT, MAIN_B, LEFT };
struct EntryFlag {
  std::string name;
  FlipAt at = FlipAt::ACCEPT;
  bool every_page = true;  // an upset holds reads of every page, not only its own
  EntryBits bits;
};

class PageBench {
 public:
  enum class Hold { NONE, AW, B, MANUAL };
  struct Plan {
    Hold hold = Hold::NONE;
    int bit = -1;       // command word bit flipped, -1 for none
    int position = -1;  // of the upset write in the round, -1 for the target
    bool parity = false;  // the page parity bit is flipped instead of bit
    EntryFlag* flag = nullptr;  // flipped instead of bit
  };
  struct Seen {
    uint64_t presented = 0, accepted = 0, flipped = 0;
  };

  PageBench(Harness& harness, Check& check)
      : h(harness), check_(check), monitor_(harness), rounds_(program_rounds(harness.main_log)) {
    monitor_.before_sample = [this](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
      sample(cycle, in, out);
    };
  }

  Harness& h;
  std::vector<Plan> plans;
  std::string when;

  const std::vector<Round>& rounds() const { return rounds_; }
  const std::vector<Seen>& seen() const { return seen_; }
  const ReleaseMonitor& monitor() const { return monitor_; }
  int flips() const { return flips_; }
  uint64_t start() const { return start_; }
  uint64_t halt_fall() const { return halt_fall_; }

  bool attach(const std::string& path) {
    if (path.empty()) {
      check_.expect(false, "the command store is not named (TOP_CMD in dv/top/top.mk), so no page can be upset");
      return false;
    }
    if (!store_.attach(path) && !store_.attach("TOP.flm_top." + path)) {
      check_.expect(false, "command store " + path + " not found, or not readable through VPI (dv/top/top.vlt)");
      return false;
    }
    uint64_t low = 0, high = 0;
    bool readable = store_.read(HeldCommandModel::ENTRIES - 1, low, high);
    check_.expect(readable, "command store " + path + " has no entry " + num(HeldCommandModel::ENTRIES - 1));
    return readable;
  }

  // The page parity bits, as an array of one bit per entry or as one vector
  bool attach_parity(const std::string& path) {
    if (path.empty()) {
      check_.expect(false, "the page parity bits are not named (TOP_PAGE_PARITY in dv/top/top.mk), so no parity "
                           "bit can be flipped");
      return false;
    }
    for (const std::string& name : {path, "TOP.flm_top." + path})
      if (parity_.attach(name, HeldCommandModel::ENTRIES)) return true;
    check_.expect(false, "page parity bits " + path + " not found, or not 32 bits readable through VPI");
    return false;
  }

  // A per-entry flag, with the same shapes as the parity bits
  bool attach_flag(EntryFlag& flag, const std::string& path) {
    if (path.empty()) {
      check_.expect(false, "the " + flag.name + " bits are not named in dv/top/top.mk, so they cannot be flipped");
      return false;
    }
    for (const std::string& name : {path, "TOP.flm_top." + path})
      if (flag.bits.attach(name, HeldCommandModel::ENTRIES)) return true;
    check_.expect(false, flag.name + " bits " + path + " not found, or not 32 bits readable through VPI");
    return false;
  }

  bool begin(Mode mode, const std::string& name) {
    when = "(" + name + ")";
    h.set_reset(true);
    h.run(8);
    h.set_reset(false);
    h.restart_program();
    monitor_.clear();
    seen_.assign(plans.size(), Seen{});
    bus_b_.clear();
    upsets_.clear();
    seen_writes_ = reads_ = 0;
    flip_at_ = release_at_ = halt_fall_ = 0;
    flip_pending_ = false;
    main_bs_ = 0;
    flips_ = 0;
    halted_ = false;
    h.device->hold_aw = h.device->hold_b = false;
    h.device->set_latency(8, 70);
    h.mode = MODE_FAIL_SILENT;
    h.configure_windows();
    if (!enter_mode(check_, h, mode, when)) return false;
    h.write_reg(reg::IRQ_STATUS, 0x3ff);
    corrected_base_ = h.read_reg(reg::CNT_CORRECTED) & 0xffff;
    start_ = h.cycle();
    bool quiet = monitor_.writes().empty();
    check_.expect(quiet, "the program wrote before the mode was set " + when);
    return quiet;
  }

  // Runs until the reads of rounds 0 to count - 1 are accepted. A read left
  // waiting READ_LIMIT cycles fails the run.
  bool run(size_t count) {
    while (reads_ < count) {
      uint64_t reads = reads_;
      bool moved = h.run_until(READ_LIMIT, [&] { return reads_ > reads; });
      if (!moved) {
        size_t r = reads_;
        std::string state;
        const auto& writes = monitor_.writes();
        for (size_t n = r < rounds_.size() ? rounds_[r].first : writes.size(); n < writes.size() && n < rounds_[r].first + ROUND_WRITES; n++)
          state += ", write " + num(n) + " AW " + (writes[n].aw_taken ? "left in " + num(writes[n].aw_taken) : "not left") +
                   ", last beat " + (writes[n].done ? "taken in " + num(writes[n].done) : "not taken") + ", bus B " +
                   (bus_b(n) ? "in " + num(bus_b(n)) : "none");
        check_.expect(false, "read of round " + num(r) + " not accepted within " + num(READ_LIMIT) +
                                 " cycles (presented in " + num(r < seen_.size() ? seen_[r].presented : 0) + state +
                                 ") " + when);
        release();
        return false;
      }
    }
    return true;
  }

  void release() {
    h.device->hold_aw = h.device->hold_b = false;
    release_at_ = 0;
  }
  void release_in(uint64_t cycles) { release_at_ = h.cycle() + cycles; }

  // Bus B of write n, 0 while it has none. The device answers in AW order, so
  // the k-th bus B belongs to the k-th write presented on axi_req_o.
  uint64_t bus_b(size_t n) const {
    const auto& writes = monitor_.writes();
    size_t k = 0;
    for (size_t i = 0; i < n && i < writes.size(); i++)
      if (!writes[i].error && !writes[i].window && !writes[i].dropped) k++;
    return k < bus_b_.size() ? bus_b_[k] : 0;
  }

  // PAGE ORDERING
  // Every write to the read's page accepted before the read has its bus B at
  // least READ_AFTER_B cycles before the read's acceptance. So does a write of
  // another page whose stored page was flipped before the read was presented,
  // because its failed page check holds every page.
  int check_order(size_t round, bool report = true) {
    const Round& r = rounds_[round];
    const Seen& s = seen_[round];
    if (!s.accepted) return 0;
    int late = 0;
    const auto& writes = monitor_.writes();
    for (size_t n = 0; n < writes.size(); n++) {
      const ReleaseMonitor::Write& w = writes[n];
      auto upset = upsets_.find(n);
      bool failed_check = false;
      if (upset != upsets_.end()) {
        const Upset& u = upset->second;
        failed_check = u.flag ? u.every_page && u.cycle + FLIP_SETTLE < s.accepted : u.cycle + 2 < s.presented;
      }
      bool same_page = page_of(w.ax.addr) == page_of(r.read_addr);
      if (w.accepted >= s.accepted || w.dropped || (!same_page && !failed_check)) continue;
      uint64_t b = bus_b(n);
      if (b && s.accepted >= b + READ_AFTER_B) continue;
      late++;
      if (!report) {
        check_.result.failures.push_back("round " + num(round) + ": read early " + when);
        continue;
      }
      std::string flipped = upset == upsets_.end() ? ""
                            : ", its " + upset->second.what + " flipped in " + num(upset->second.cycle) +
                                  (same_page ? "" : ", so its check fails and it holds every page");
      check_.expect(false, "round " + num(round) + ": read of " + hex(r.read_addr) + " presented in " +
                               num(s.presented) + " and accepted in " + num(s.accepted) + ", but write " + num(n) +
                               " (entry " + num(n % HeldCommandModel::ENTRIES) + ", " + hex(w.ax.addr) +
                               ", accepted in " + num(w.accepted) + flipped + ") has its bus B " +
                               (b ? "in " + num(b) + ", so not before " + num(b + READ_AFTER_B) : "not yet") + " " +
                               when);
    }
    return late;
  }

  // Every presented write left with the AW the main sent, and the device saw
  // what the program wrote.
  void check_writes() {
    const auto& writes = monitor_.writes();
    for (size_t n = 0; n < writes.size(); n++) {
      const ReleaseMonitor::Write& w = writes[n];
      if (!w.presented || w.window) continue;
      if (!same_ax(w.bus_ax, w.ax)) {
        check_.expect(false, "write " + num(n) + " left with AWADDR " + hex(w.bus_ax.addr) + ", the main sent " +
                                 hex(w.ax.addr) + " " + when);
        break;
      }
    }
    std::string e = h.model->check_device_writes(h.device->writes, 0, false);
    check_.expect(e.empty(), e + " " + when);
  }

  void check_corrected(int expected) {
    uint32_t count = h.read_reg(reg::CNT_CORRECTED) & 0xffff;
    check_.expect(count == corrected_base_ + uint32_t(expected),
                  "CNT_CORRECTED rose by " + num(count - corrected_base_) + ", expected " + num(expected) +
                      " (one per corrected command) " + when);
    if (expected > 0)
      check_.expect(h.read_reg(reg::IRQ_STATUS) & IRQ_CORRECTED, "IRQ_CORRECTED not set " + when);
  }

  void check_quiet() {
    std::vector<uint64_t> edges = h.err_edges_from(start_);
    if (!edges.empty()) check_.expect(false, "err_o moved in " + num(edges.front()) + " " + when);
    check_.expect(!h.rst_req_seen, "rst_req_o raised " + when);
    uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
    check_.expect(cause == 0, "FAULT_CAUSE is " + num(cause) + " " + when);
  }

  void finish() { take_errors(check_, h, when); }

 private:
  void sample(uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    if (!in.rst_n) return;
    const auto& writes = monitor_.writes();

    // upset of the stored word, in the cycle after the acceptance
    if (flip_at_ && cycle == flip_at_) {
      flip_at_ = 0;
      int entry = int(flip_write_ % HeldCommandModel::ENTRIES);
      Upset u{cycle, flip_parity_ ? "page parity" : "stored page", true, flip_flag_ != nullptr};
      bool flipped = false;
      if (flip_flag_) {
        bool before = false;
        flipped = flip_flag_->bits.read(entry, before) && flip_flag_->bits.flip(entry);
        u.what = flip_flag_->name + " (" + num(before) + " to " + num(!before) + ")";
        u.every_page = flip_flag_->every_page;
      } else {
        flipped = flip_parity_ ? parity_.flip(entry) : store_.flip(entry, flip_bit_);
      }
      check_.expect(flipped, u.what + " of entry " + num(entry) + " not flipped " + when);
      seen_[flip_round_].flipped = cycle;
      upsets_[flip_write_] = u;
      if (!flip_parity_ && !flip_flag_) flips_++;
    }

    // a flip that waits for the B toward the main or for the write to leave
    if (flip_pending_ && !flip_at_) {
      bool ready = false;
      if (flip_when_ == FlipAt::MAIN_B) ready = main_bs_ > flip_write_;
      else if (flip_write_ < writes.size()) ready = writes[flip_write_].aw_taken && writes[flip_write_].done;
      if (ready) {
        flip_pending_ = false;
        flip_at_ = cycle + 1;
      }
    }
    if (out.main_axi.b_valid && in.main_axi.b_ready) main_bs_++;

    // writes of the rounds
    while (seen_writes_ < writes.size()) {
      size_t n = seen_writes_++;
      size_t r = n / ROUND_WRITES;
      if (r >= plans.size()) continue;
      const Plan& plan = plans[r];
      if (n == rounds_[r].first && plan.hold != Hold::NONE) {
        if (plan.hold == Hold::B) h.device->hold_b = true;
        else h.device->hold_aw = true;
      }
      size_t upset = plan.position < 0 ? rounds_[r].target : rounds_[r].first + size_t(plan.position);
      if (n == upset && (plan.bit >= 0 || plan.parity || plan.flag)) {
        flip_when_ = plan.flag ? plan.flag->at : FlipAt::ACCEPT;
        flip_pending_ = flip_when_ != FlipAt::ACCEPT;
        flip_at_ = flip_pending_ ? 0 : cycle + 1;
        flip_flag_ = plan.flag;
        flip_parity_ = plan.parity;
        flip_write_ = n;
        flip_bit_ = plan.bit;
        flip_round_ = r;
      }
    }

    // the read of the round
    if (reads_ < seen_.size() && in.main_axi.ar_valid) {
      Seen& s = seen_[reads_];
      if (!s.presented) {
        s.presented = cycle;
        if (plans[reads_].hold == Hold::AW || plans[reads_].hold == Hold::B) release_at_ = cycle + HOLD_CYCLES;
      }
      if (out.main_axi.ar_ready) {
        s.accepted = cycle;
        reads_++;
      }
    }
    if (release_at_ && cycle >= release_at_) release();

    if (out.axi.b_ready && in.axi_rsp.b_valid) bus_b_.push_back(cycle);
    if (out.main_ctrl.halt) halted_ = true;
    if (halted_ && !out.main_ctrl.halt) {
      halted_ = false;
      halt_fall_ = cycle;
    }
  }

  Check& check_;
  ReleaseMonitor monitor_;
  std::vector<Round> rounds_;
  std::vector<Seen> seen_;
  std::vector<uint64_t> bus_b_;
  struct Upset {
    uint64_t cycle = 0;
    std::string what;
    bool every_page = true;
    bool flag = false;
  };
  std::map<size_t, Upset> upsets_;  // by write
  RamView store_;
  EntryBits parity_;
  bool flip_parity_ = false;
  EntryFlag* flip_flag_ = nullptr;
  FlipAt flip_when_ = FlipAt::ACCEPT;
  bool flip_pending_ = false;
  size_t main_bs_ = 0;  // B handshakes toward the main, one per write in acceptance order
  size_t seen_writes_ = 0, reads_ = 0;
  uint64_t flip_at_ = 0, release_at_ = 0, halt_fall_ = 0;
  size_t flip_write_ = 0, flip_round_ = 0;
  int flip_bit_ = 0;
  int flips_ = 0;
  bool halted_ = false;
  uint32_t corrected_base_ = 0;
  uint64_t start_ = 0;
};

bool rounds_usable(Check& check, const PageBench& bench, size_t count) {
  const std::vector<Round>& rounds = bench.rounds();
  bool ok = rounds.size() >= count;
  check.expect(ok, "the program has " + num(rounds.size()) + " rounds, " + num(count) + " needed");
  for (size_t r = 0; ok && r < count; r++)
    if (rounds[r].first != r * ROUND_WRITES || rounds[r].position != int(2 * (r % 3))) {
      check.expect(false, "round " + num(r) + " of the program is not five writes and a read of the first, third "
                          "or fifth write's page in turn");
      ok = false;
    }
  return ok;
}

}  // namespace

// UPSET PAGE OF A HELD WRITE

PageResult page_upset(const HarnessOptions& options, const std::string& store, const std::string& parity) {
  Check check;
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return check.result;
  PageBench bench(h, check);
  const size_t count = size_t(PAGE_BITS) * 3;
  if (!rounds_usable(check, bench, count) || !bench.attach(store)) return check.result;

  // round r flips page bit 12 + r / 3 of the oldest, middle or youngest write
  bench.plans.assign(count, {});
  for (size_t r = 0; r < count; r++)
    bench.plans[r] = {PageBench::Hold::AW, CMD_ADDR + PAGE_LOW + int(r / 3)};

  std::string detail;
  for (Mode mode : {MODE_ROLLBACK, MODE_FAIL_SILENT}) {
    std::string name = mode == MODE_ROLLBACK ? "rollback" : "fail-silent";
    if (!bench.begin(mode, name)) continue;
    bench.run(count);
    h.run(600);
    int late = 0;
    std::map<int, int> late_by_position;
    // the first eight early reads of a mode are told in full
    for (size_t r = 0; r < count; r++) {
      int n = bench.check_order(r, late < 8);
      late += n ? 1 : 0;
      if (n) late_by_position[bench.rounds()[r].position]++;
    }
    bench.check_writes();
    // every flip is before the command is taken, so each is corrected once
    bench.check_corrected(bench.flips());
    bench.check_quiet();
    bench.finish();
    std::string positions;
    for (auto& [position, n] : late_by_position)
      positions += std::string(positions.empty() ? "" : ", ") + position_name(position) + " " + num(n);
    std::printf("  %s: %zu rounds, %d flips, %d reads early%s%s\n", name.c_str(), count, bench.flips(), late,
                positions.empty() ? "" : ": ", positions.c_str());
    detail += (detail.empty() ? "" : ", ") + name + " " + num(count - size_t(late)) + "/" + num(count);
  }

  // the upset write is another one of the round, so the read waits only for
  // its failed page check
  const size_t others = size_t(PAGE_BITS);
  bench.plans.assign(others, {});
  for (size_t r = 0; r < others; r++) {
    int target = bench.rounds()[r].position;
    int position = (target + 1 + int(r % (ROUND_WRITES - 1))) % int(ROUND_WRITES);
    bench.plans[r] = {PageBench::Hold::AW, CMD_ADDR + PAGE_LOW + int(r), position};
  }
  for (Mode mode : {MODE_ROLLBACK, MODE_FAIL_SILENT}) {
    std::string name = mode == MODE_ROLLBACK ? "rollback, other page" : "fail-silent, other page";
    if (!bench.begin(mode, name)) continue;
    bench.run(others);
    h.run(600);
    int late = 0;
    for (size_t r = 0; r < others; r++) late += bench.check_order(r, late < 8) ? 1 : 0;
    bench.check_writes();
    bench.check_corrected(bench.flips());
    bench.check_quiet();
    bench.finish();
    std::printf("  %s: %zu rounds, %d flips, %d reads early\n", name.c_str(), others, bench.flips(), late);
    detail += ", " + name + " " + num(others - size_t(late)) + "/" + num(others);
  }

  // a flipped page parity bit, of the write whose page is read and of another
  // one, is not counted
  if (bench.attach_parity(parity)) {
    const size_t rounds = 6;
    bench.plans.assign(rounds, {});
    for (size_t r = 0; r < rounds; r++) bench.plans[r] = {PageBench::Hold::AW, -1, r < 3 ? -1 : int((r + 1) % 5), true};
    for (Mode mode : {MODE_ROLLBACK, MODE_FAIL_SILENT}) {
      std::string name = mode == MODE_ROLLBACK ? "rollback, parity" : "fail-silent, parity";
      if (!bench.begin(mode, name)) continue;
      bench.run(rounds);
      h.run(600);
      int late = 0;
      for (size_t r = 0; r < rounds; r++) late += bench.check_order(r) ? 1 : 0;
      bench.check_writes();
      bench.check_corrected(0);
      check.expect(!(h.read_reg(reg::IRQ_STATUS) & IRQ_CORRECTED),
                   "IRQ_CORRECTED set after parity flips alone " + bench.when);
      bench.check_quiet();
      bench.finish();
      std::printf("  %s: %zu rounds, %d reads early\n", name.c_str(), rounds, late);
      detail += ", " + name + " " + num(rounds - size_t(late)) + "/" + num(rounds);
    }
  }
  check.result.detail = detail + " reads ordered";
  return check.result;
}

// UPSET FLAGS OF A HELD WRITE

PageResult page_flag_upset(const HarnessOptions& options, const PageFlagPaths& paths) {
  Check check;
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return check.result;
  PageBench bench(h, check);

  // The fill-side flags are flipped once the B toward the main is done, because
  // an upset of the error-burst flag before then may change the B, which the
  // check does not cover. In split mode that B comes after the bus B, so the
  // split flag copies are flipped in the cycle after the acceptance there. The
  // release flag is flipped once the write has left, because one flipped
  // earlier makes the release skip the write.
  std::vector<EntryFlag> flags(6);
  flags[0] = {"error-burst flag", FlipAt::MAIN_B, true, {}};
  flags[1] = {"split flag", FlipAt::MAIN_B, true, {}};
  flags[2] = {"split flag complement", FlipAt::MAIN_B, true, {}};
  flags[3] = {"finished flag", FlipAt::ACCEPT, true, {}};
  flags[4] = {"finished flag complement", FlipAt::ACCEPT, true, {}};
  flags[5] = {"release error-burst flag", FlipAt::LEFT, false, {}};
  const std::string* flag_paths[] = {&paths.error_burst, &paths.split,  &paths.split_n,
                                     &paths.done,        &paths.done_n, &paths.release_bad};
  bool attached = true;
  for (size_t f = 0; f < flags.size(); f++) attached &= bench.attach_flag(flags[f], *flag_paths[f]);

  // One run per flag and mode, so that a run that hangs leaves the other flags
  // tested. A flag that fails a check takes six rounds: the target write is
  // upset in the oldest, a middle and the youngest place, then a younger write
  // of another page (the youngest, a middle one) and the oldest. The release
  // flag takes three rounds of the target, its bus B held back.
  const size_t check_rounds = 6, release_rounds = 3;
  if (!rounds_usable(check, bench, check_rounds) || !attached) return check.result;

  std::string detail;
  for (EntryFlag& flag : flags) {
    const size_t count = flag.every_page ? check_rounds : release_rounds;
    const bool split_flag = &flag == &flags[1] || &flag == &flags[2];
    EntryFlag at_acceptance = flag;
    at_acceptance.at = FlipAt::ACCEPT;

    int ordered = 0, runs = 0;
    for (Mode mode : {MODE_ROLLBACK, MODE_FAIL_SILENT, MODE_SPLIT}) {
      if (mode == MODE_SPLIT && !split_flag) continue;
      runs++;
      bench.plans.assign(count, {});
      for (size_t r = 0; r < count; r++) {
        int target = bench.rounds()[r].position;
        int position = r < 3 ? -1 : target == 0 ? 4 : target == 2 ? 3 : 0;
        // A split write passes through, and a held AW or B stalls the main
        // before its read, so the bus is not held in split mode.
        PageBench::Hold hold = mode == MODE_SPLIT ? PageBench::Hold::NONE
                               : flag.every_page  ? PageBench::Hold::AW
                                                  : PageBench::Hold::B;
        bench.plans[r] = {hold, -1, position, false, mode == MODE_SPLIT ? &at_acceptance : &flag};
      }
      std::string name = flag.name + (mode == MODE_ROLLBACK ? ", rollback" : mode == MODE_SPLIT ? ", split" : ", fail-silent");
      if (!bench.begin(mode, name)) continue;
      bool done = bench.run(count);
      h.run(600);
      int late = 0;
      for (size_t r = 0; r < count; r++) late += bench.check_order(r, late < 8) ? 1 : 0;

      // every flip is made while its write still holds a page and before the
      // read is accepted
      int unused = 0;
      for (size_t r = 0; done && r < count; r++) {
        const PageBench::Plan& plan = bench.plans[r];
        const Round& round = bench.rounds()[r];
        size_t n = plan.position < 0 ? round.target : round.first + size_t(plan.position);
        const PageBench::Seen& s = bench.seen()[r];
        uint64_t b = bench.bus_b(n);
        if (s.flipped && b && s.flipped < b && s.flipped + FLIP_SETTLE < s.accepted) continue;
        unused++;
        check.expect(false, "round " + num(r) + ": the " + flag.name + " of write " + num(n) + " flipped in " +
                                num(s.flipped) + ", its bus B in " + num(b) + " and the read accepted in " +
                                num(s.accepted) + ", so the flip was not made while the write held its page " +
                                bench.when);
      }
      bench.check_writes();
      bench.check_corrected(0);
      check.expect(!(h.read_reg(reg::IRQ_STATUS) & IRQ_CORRECTED), "IRQ_CORRECTED set after flag flips " + bench.when);
      bench.check_quiet();
      bench.finish();
      std::printf("  %s: %zu rounds, %s, %d reads early, %d flips not made in time\n", name.c_str(), count,
                  done ? "every read accepted" : "a read left waiting", late, unused);
      ordered += done && !late ? 1 : 0;
    }
    detail += (detail.empty() ? "" : ", ") + flag.name + " " + num(ordered) + "/" + num(runs) + " modes";
  }
  check.result.detail = detail + " ordered";
  return check.result;
}

// BUS B HELD BACK, AND A CHANGE INTO SPLIT MODE

PageResult page_hold_bus(const HarnessOptions& options) {
  Check check;
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return check.result;
  PageBench bench(h, check);
  const size_t count = 12;
  if (!rounds_usable(check, bench, count)) return check.result;
  std::string detail;

  // the read's page holds a write whose AW has left and whose B is held back
  for (Mode mode : {MODE_ROLLBACK, MODE_FAIL_SILENT}) {
    std::string name = mode == MODE_ROLLBACK ? "B held, rollback" : "B held, fail-silent";
    bench.plans.assign(count, {PageBench::Hold::B, -1});
    if (!bench.begin(mode, name)) continue;
    bench.run(count);
    h.run(600);
    int late = 0, covered = 0;
    for (size_t r = 0; r < count; r++) {
      late += bench.check_order(r) ? 1 : 0;
      // the target's AW left while its read waited
      const ReleaseMonitor::Write& target = bench.monitor().writes()[bench.rounds()[r].target];
      const PageBench::Seen& s = bench.seen()[r];
      if (target.aw_taken && s.presented && target.aw_taken < s.presented + HOLD_CYCLES) covered++;
    }
    check.expect(covered == int(count), "the target's AW left while its read waited in " + num(covered) + " of " +
                                            num(count) + " rounds " + bench.when);
    bench.check_writes();
    bench.check_quiet();
    bench.finish();
    std::printf("  %s: %zu rounds, %d reads early, %d with the AW gone and the B held\n", name.c_str(), count,
                late, covered);
    detail += (detail.empty() ? "" : ", ") + name + " " + num(count - size_t(late)) + "/" + num(count);
  }

  // a read right after a change into split mode, with the writes of its page
  // committed in the lockstep interval and still queued at the bus
  const size_t round = 2, after = 3;  // the read after the change, and split rounds after it
  for (Mode mode : {MODE_ROLLBACK, MODE_FAIL_SILENT}) {
    std::string name = mode == MODE_ROLLBACK ? "rollback to split" : "fail-silent to split";
    bench.plans.assign(round + 1 + after, {});
    bench.plans[round].hold = PageBench::Hold::MANUAL;
    if (!bench.begin(mode, name)) continue;
    size_t writes = bench.rounds()[round].first + ROUND_WRITES;
    bool posted = h.run_until(READ_LIMIT, [&] { return bench.monitor().writes().size() >= writes; });
    check.expect(posted, "the writes of round " + num(round) + " were not accepted " + bench.when);
    h.device->hold_aw = true;
    uint64_t requested = h.cycle();
    h.write_reg(reg::KEY, reg::KEY_OPEN_VALUE);
    h.write_reg(reg::MODE, MODE_SPLIT);
    // the bus is let go 200 cycles after the release, or after 3000 cycles if
    // the halves are not released while it holds the writes
    bool released = h.run_until(3000, [&] { return bench.halt_fall() > requested; });
    if (released) {
      h.mode = MODE_SPLIT;
      bench.release_in(200);
    } else {
      bench.release();
    }
    bench.run(round + 1 + after);
    h.run(600);
    const PageBench::Seen& s = bench.seen()[round];
    const Round& r = bench.rounds()[round];
    uint64_t queued = 0;  // writes of the read's page without a B at the release
    for (size_t n = r.first; n < writes; n++) {
      const ReleaseMonitor::Write& w = bench.monitor().writes()[n];
      uint64_t b = bench.bus_b(n);
      if (page_of(w.ax.addr) == page_of(r.read_addr) && released && (!b || b > bench.halt_fall())) queued++;
    }
    int late = bench.check_order(round);
    for (size_t k = round + 1; k < round + 1 + after; k++) bench.check_order(k);
    check.expect(!released || s.accepted > bench.halt_fall(),
                 "the read was accepted in " + num(s.accepted) + ", before the release into split mode in " +
                     num(bench.halt_fall()) + " " + bench.when);
    bench.check_quiet();
    bench.finish();
    std::printf("  %s: release in %s, read presented in %" PRIu64 " and accepted in %" PRIu64
                ", %" PRIu64 " writes of its page queued at the release, %s\n",
                name.c_str(), released ? num(bench.halt_fall()).c_str() : "none (the bus held the writes)",
                s.presented, s.accepted, queued, late ? "read early" : "read ordered");
    detail += ", " + name + (late ? " early" : " ordered") + (queued ? "" : " (no write queued at the release)");
  }
  check.result.detail = detail;
  return check.result;
}

// CAN REGISTER WINDOW BURSTS

namespace {

struct WindowCase {
  AxiAx write, read;
};

AxiAx burst(uint64_t offset, int size, int len, int type) {
  AxiAx ax;
  ax.addr = (uint64_t(CAN_WINDOW) << 16) + 0x3000 + offset;
  ax.size = uint64_t(size);
  ax.len = uint64_t(len);
  ax.burst = uint64_t(type);
  return ax;
}

constexpr int FIXED = 0, INCR = 1, WRAP = 2, RESERVED = 3;

// A write and then a read of the same registers, each with its own burst.
// Offsets are within the 4 KiB the copies decode, in page 0x50003.
std::vector<WindowCase> window_cases() {
  return {
      {burst(0x100, 3, 3, INCR), burst(0x100, 3, 3, INCR)},
      {burst(0x208, 3, 0, INCR), burst(0x208, 3, 1, FIXED)},
      {burst(0x305, 3, 2, INCR), burst(0x303, 3, 2, INCR)},
      {burst(0x402, 2, 5, INCR), burst(0x408, 3, 1, WRAP)},
      {burst(0x500, 1, 7, INCR), burst(0x501, 1, 7, INCR)},
      {burst(0x603, 0, 15, INCR), burst(0x60e, 0, 3, INCR)},
      {burst(0x700, 3, 3, FIXED), burst(0x700, 3, 3, FIXED)},
      {burst(0x70c, 2, 2, FIXED), burst(0x70c, 2, 1, INCR)},
      {burst(0x712, 2, 1, FIXED), burst(0x712, 2, 0, FIXED)},
      {burst(0x810, 3, 3, WRAP), burst(0x818, 3, 3, WRAP)},
      {burst(0x918, 2, 7, WRAP), burst(0x904, 2, 7, WRAP)},
      {burst(0xa48, 3, 15, WRAP), burst(0xa78, 3, 15, WRAP)},
      {burst(0xb06, 1, 1, WRAP), burst(0xb04, 1, 1, WRAP)},
      {burst(0xc00, 3, 15, INCR), burst(0xc40, 3, 7, WRAP)},
      {burst(0xd01, 0, 1, WRAP), burst(0xd00, 0, 3, WRAP)},
      {burst(0xe04, 2, 3, INCR), burst(0xe06, 1, 3, INCR)},
      // outside AXI4, stepped as INCR within the 4 KiB
      {burst(0xe40, 3, 2, RESERVED), burst(0xe40, 3, 2, RESERVED)},
      {burst(0xe80, 3, 2, WRAP), burst(0xe88, 3, 2, WRAP)},
      {burst(0xec2, 2, 3, WRAP), burst(0xec4, 3, 1, WRAP)},
      {burst(0xff0, 3, 3, INCR), burst(0xff8, 3, 1, INCR)},
      {burst(0xf00, 4, 1, INCR), burst(0xf00, 4, 1, INCR)},
  };
}

struct Access {
  bool write = false;
  uint64_t addr = 0, data = 0, strb = 0;
  uint64_t cycle = 0;
};

struct ReadBeat {
  uint64_t data = 0, resp = 0;
  bool last = false;
};

std::string access_text(const Access& a) {
  return std::string(a.write ? "write " : "read ") + hex(a.addr) + (a.write ? " " + hex(a.strb) + "/" + hex(a.data) : "");
}

uint64_t byte_mask(uint64_t strb) {
  uint64_t mask = 0;
  for (int b = 0; b < 8; b++)
    if ((strb >> b) & 1) mask |= 0xffull << (8 * b);
  return mask;
}

}  // namespace

PageResult can_window_bursts(const HarnessOptions& options) {
  Check check;
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return check.result;
  const std::vector<WindowCase> cases = window_cases();

  // write beats: every lane of the beat, or a part of them in every third beat
  std::mt19937_64 rng(options.seed);
  std::vector<BurstOverride> writes;
  for (const WindowCase& c : cases) {
    BurstOverride o;
    o.ax = c.write;
    for (int beat = 0; beat <= int(o.ax.len); beat++) {
      uint64_t lanes = axi_lanes(window_beat_addr(o.ax, beat), std::min<uint64_t>(o.ax.size, 3));
      uint64_t strb = beat % 3 == 2 ? lanes & (rng() | 1ull << __builtin_ctzll(lanes)) : lanes;
      o.data.push_back(rng());
      o.strb.push_back(strb);
    }
    writes.push_back(o);
  }

  // the k-th window store and load of the program carry case k
  std::map<size_t, BurstOverride> table;
  size_t stores = 0, loads = 0;
  for (size_t i = 0; i < h.main_log.insns.size(); i++) {
    const Insn& insn = h.main_log.insns[i];
    if ((insn.addr >> 16) != CAN_WINDOW) continue;
    if (insn.store && stores < cases.size()) {
      table[i] = writes[stores];
    } else if (insn.load && loads < cases.size()) {
      BurstOverride o;
      o.ax = cases[loads].read;
      table[i] = o;
    }
    stores += insn.store;
    loads += insn.load;
  }
  check.expect(stores == cases.size() && loads == cases.size(),
               "the program has " + num(stores) + " window stores and " + num(loads) + " window loads, exactly " +
                   num(cases.size()) + " of each needed");
  if (!check.result.failures.empty()) return check.result;

  // expected accesses and the R beats returned to the main
  std::vector<Access> expected;
  std::vector<ReadBeat> expected_r;
  std::map<uint64_t, uint64_t> regs;
  for (size_t k = 0; k < cases.size(); k++) {
    const WindowCase& c = cases[k];
    const BurstOverride& w = writes[k];
    for (int beat = 0; beat <= int(c.write.len); beat++) {
      Access a{true, window_beat_addr(c.write, beat), w.data[beat], w.strb[beat]};
      expected.push_back(a);
      uint64_t mask = byte_mask(a.strb);
      uint64_t& word = regs[a.addr >> 3];
      word = (word & ~mask) | (a.data & mask);
    }
    for (int beat = 0; beat <= int(c.read.len); beat++) {
      Access a{false, window_beat_addr(c.read, beat), 0, 0};
      expected.push_back(a);
      expected_r.push_back({regs[a.addr >> 3], 0, beat == int(c.read.len)});
    }
  }

  std::string detail;
  for (Mode mode : {MODE_ROLLBACK, MODE_FAIL_SILENT, MODE_SPLIT}) {
    std::string name = mode == MODE_ROLLBACK ? "rollback" : mode == MODE_SPLIT ? "split" : "fail-silent";
    std::string when = "(" + name + ")";
    h.set_reset(true);
    h.run(8);
    h.set_reset(false);
    h.restart_program();
    h.mode = MODE_FAIL_SILENT;
    h.check_retire = false;  // loads return the window's registers, not what Spike read
    h.can_regs.clear();
    h.chk_can_regs.clear();
    h.can_reg_writes.clear();
    h.main->set_bursts(&table);
    h.chk->set_bursts(&table);

    std::vector<Access> seen;
    std::vector<ReadBeat> seen_r;
    std::vector<uint64_t> read_accepted;  // window reads at the main's port
    size_t chk_seen = 0;
    h.cycle_hook = [&](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
      if (!in.rst_n) return;
      CanReg m = unpack_can_reg(out.main_can_reg);
      if (m.valid) seen.push_back({m.write, m.addr, m.write ? m.wdata : 0, m.write ? m.strb : 0, cycle});
      if (in.main_axi.ar_valid && out.main_axi.ar_ready && (in.main_axi.ar.addr >> 16) == CAN_WINDOW)
        read_accepted.push_back(cycle);
      if (unpack_can_reg(out.chk_can_reg).valid) chk_seen++;
      if (in.main_axi.r_ready && out.main_axi.r_valid)
        seen_r.push_back({out.main_axi.r_data, out.main_axi.r_resp, out.main_axi.r_last});
    };
    h.configure_windows();
    h.open_can_window(CAN_WINDOW);
    enter_mode(check, h, mode, when);

    bool done = h.run_until(60000, [&] { return seen_r.size() >= expected_r.size(); });
    check.expect(done, "only " + num(seen_r.size()) + " of " + num(expected_r.size()) +
                           " R beats reached the main within 60000 cycles " + when);
    h.run(200);
    h.cycle_hook = nullptr;

    // accesses on main_can_reg_o, in order
    size_t n = std::min(seen.size(), expected.size());
    int wrong = 0;
    for (size_t k = 0; k < n && wrong < 4; k++) {
      const Access& a = seen[k];
      const Access& b = expected[k];
      if (a.write != b.write || a.addr != b.addr || a.strb != b.strb ||
          (a.write && (a.data & byte_mask(a.strb)) != (b.data & byte_mask(b.strb)))) {
        check.expect(false, "access " + num(k) + " on main_can_reg_o is " + access_text(a) + ", expected " +
                                access_text(b) + " " + when);
        wrong++;
      }
    }
    check.expect(seen.size() == expected.size(), "main_can_reg_o carried " + num(seen.size()) + " accesses, " +
                                                      num(expected.size()) + " expected " + when);
    check.expect(chk_seen == seen.size(),
                 "chk_can_reg_o carried " + num(chk_seen) + " accesses, main_can_reg_o " + num(seen.size()) + " " + when);

    // Page ordering: the read of case k is accepted at the earliest three
    // cycles after the last access of the write of case k, which holds its page
    size_t at = 0;
    for (size_t k = 0; k < cases.size() && at < seen.size(); k++) {
      at += size_t(cases[k].write.len) + 1;
      uint64_t last = at <= seen.size() ? seen[at - 1].cycle : 0;
      at += size_t(cases[k].read.len) + 1;
      if (k >= read_accepted.size() || !last) break;
      if (read_accepted[k] < last + READ_AFTER_B) {
        check.expect(false, "window read " + num(k) + " accepted in " + num(read_accepted[k]) +
                                ", the last access of the write to its page was in " + num(last) + ", so not before " +
                                num(last + READ_AFTER_B) + " " + when);
        break;
      }
    }

    // R beats toward the main
    int bad = 0;
    for (size_t k = 0; k < std::min(seen_r.size(), expected_r.size()) && bad < 4; k++) {
      const ReadBeat& a = seen_r[k];
      const ReadBeat& b = expected_r[k];
      if (a.data != b.data || a.resp != b.resp || a.last != b.last) {
        check.expect(false, "R beat " + num(k) + " to the main is " + hex(a.data) + " resp " + num(a.resp) +
                                " last " + num(a.last) + ", expected " + hex(b.data) + " resp 0 last " +
                                num(b.last) + " " + when);
        bad++;
      }
    }

    // register state of both controller copies
    for (const auto* copy : {&h.can_regs, &h.chk_can_regs}) {
      const char* which = copy == &h.can_regs ? "main" : "checker";
      for (const auto& [index, value] : regs) {
        auto it = copy->find(index);
        uint64_t got = it == copy->end() ? 0 : it->second;
        if (got != value) {
          check.expect(false, std::string(which) + " copy register " + hex(index << 3) + " is " + hex(got) +
                                  ", expected " + hex(value) + " " + when);
          break;
        }
      }
      for (const auto& [index, value] : *copy)
        if (!regs.count(index) && value != 0) {
          check.expect(false, std::string(which) + " copy register " + hex(index << 3) + " written, no beat goes there " + when);
          break;
        }
    }
    std::vector<uint64_t> edges = h.err_edges_from(h.release_cycle + 1);
    if (!edges.empty()) check.expect(false, "err_o moved in " + num(edges.front()) + " " + when);
    take_errors(check, h, when);
    h.main->set_bursts(nullptr);
    h.chk->set_bursts(nullptr);
    std::printf("  %s: %zu accesses of %zu, %zu R beats of %zu\n", name.c_str(), seen.size(), expected.size(),
                seen_r.size(), expected_r.size());
    detail += (detail.empty() ? "" : ", ") + name + " " + num(seen.size()) + " accesses";
  }
  h.check_retire = true;
  check.result.detail = detail + ", " + num(cases.size()) + " write and read bursts";
  return check.result;
}
