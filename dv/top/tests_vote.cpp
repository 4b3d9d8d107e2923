#include "tests_vote.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <map>

#include "check.h"
#include "draw.h"
#include "model.h"

namespace {

// REGISTERS OF VOTING MODE
#ifdef FLM_REG_CNT_VOTED
constexpr uint32_t REG_CNT_VOTED = FLM_REG_CNT_VOTED;
#else
constexpr uint32_t REG_CNT_VOTED = 0x094;
#endif
#ifdef FLM_REG_VOTE_STATUS
constexpr uint32_t REG_VOTE_STATUS = FLM_REG_VOTE_STATUS;
#else
constexpr uint32_t REG_VOTE_STATUS = 0x098;
#endif
constexpr uint32_t IRQ_RECOVERABLE = 1u << 0;
constexpr uint32_t IRQ_FATAL = 1u << 1;
constexpr uint32_t IRQ_RB_DONE = 1u << 2;
constexpr uint32_t IRQ_VOTED = 1u << 10;
constexpr uint32_t IRQ_EVERY = 0x7ffu;
constexpr uint32_t CAUSE_RB_MISMATCH = 2;
constexpr uint32_t CAUSE_FTTI = 5;
constexpr uint32_t CAUSE_SELFTEST = 6;

constexpr uint64_t ROLLBACK_LIMIT = 1300;  // err_o edge to the main's release
constexpr uint64_t RESYNC_BOUND = 400;     // outvote E to the main's release, 96 words
constexpr uint64_t ENTRY_LIMIT = 20000;  // cycles for a mode change to take effect
constexpr uint32_t CKPT_CYCLES = 700;

using Check = ResultCheck<VoteResult&>;

std::string half_name(Half half) { return HALF_NAMES[half]; }

// COMPARED FIELDS
// Bit positions in the packed port values, first struct field in the top bits
enum Port { P_AXI, P_TCM, P_RETIRE, P_STAT, P_CAN };

struct Field {
  Slice slice;
  const char* name;
  Port port;
  int lsb, width;
  int idle;    // valid of the field's AXI4 channel, -1 for the other slices
  bool main_unsafe;  // a valid or acknowledge, never flipped in the main
};

const Field FIELDS[] = {
    {S_AW, "aw.id", P_AXI, 196, 4, 138, false},
    {S_AW, "aw.addr", P_AXI, 164, 32, 138, false},
    {S_AW, "aw.len", P_AXI, 156, 8, 138, false},
    {S_AW, "aw.cache", P_AXI, 146, 4, 138, false},
    {S_AW, "aw_valid", P_AXI, 138, 1, 138, true},
    {S_W, "w.data", P_AXI, 74, 64, 64, false},
    {S_W, "w.strb", P_AXI, 66, 8, 64, false},
    {S_W, "w.last", P_AXI, 65, 1, 64, false},
    {S_W, "w_valid", P_AXI, 64, 1, 64, true},
    {S_READY, "b_ready", P_AXI, 63, 1, -1, false},
    {S_READY, "r_ready", P_AXI, 0, 1, -1, false},
    {S_AR, "ar.id", P_AXI, 59, 4, 1, false},
    {S_AR, "ar.addr", P_AXI, 27, 32, 1, false},
    {S_AR, "ar.size", P_AXI, 16, 3, 1, false},
    {S_AR, "ar.prot", P_AXI, 6, 3, 1, false},
    {S_AR, "ar_valid", P_AXI, 1, 1, 1, true},
    {S_TCM, "tcm.addr", P_TCM, 72, 15, 88, false},
    {S_TCM, "tcm.wdata", P_TCM, 8, 64, 88, false},
    {S_TCM, "tcm.strb", P_TCM, 0, 8, 88, false},
    {S_TCM, "tcm.valid", P_TCM, 88, 1, -1, true},
    {S_RETIRE, "retire.pc", P_RETIRE, 70, 64, -1, false},
    {S_RETIRE, "retire.rd", P_RETIRE, 65, 5, -1, false},
    {S_RETIRE, "retire.rd_wdata", P_RETIRE, 0, 64, -1, false},
    {S_RETIRE, "retire.valid", P_RETIRE, 134, 1, -1, true},
    {S_CAN, "can_tx", P_CAN, 0, 4, -1, false},
    {S_CKPT, "ckpt_data", P_STAT, 1, 64, 66, false},
    {S_CKPT, "halt_ack", P_STAT, 68, 1, -1, true},
    {S_CKPT, "restore_ready", P_STAT, 0, 1, -1, true},
    {S_CKPT, "ckpt_valid", P_STAT, 66, 1, -1, true},
};

std::vector<const Field*> fields_of(Slice slice, bool main) {
  std::vector<const Field*> list;
  for (const Field& f : FIELDS)
    if (f.slice == slice && !(main && f.main_unsafe)) list.push_back(&f);
  return list;
}

// BENCH
// Flips of single port bits in any half, and the main's reset edges and snap_acks.
struct Flip {
  Half half = HALF_CHECKER;
  Port port = P_RETIRE;
  int bit = 0;
  uint64_t at = 0;  // first cycle it may take
  int idle = -1;    // taken only while this bit of the port is 0
  uint64_t done = 0;
  uint64_t d() const { return done + (half == HALF_MAIN ? STAGGER : 0); }
};

class Bench {
 public:
  explicit Bench(Harness& h) : h_(h) {
    h.half_hook = [this](Half half, BitVec& axi, BitVec& tcm, BitVec& retire, BitVec& stat, BitVec& can) {
      apply(half, axi, tcm, retire, stat, can);
    };
    h.cycle_hook = [this](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
      if (last_rst_n_ && !out.main_rst_n) rst_falls.push_back(cycle);
      last_rst_n_ = out.main_rst_n;
      if (in.main_stat.snap_ack) snap_acks.push_back(cycle);
      if (out.main_ctrl.halt && !last_halt_) halt_rises.push_back(cycle);
      last_halt_ = out.main_ctrl.halt;
      if (out.main_ctrl.snap_req && !last_snap_req_) snap_req_rises.push_back(cycle);
      if (in.main_stat.ckpt_valid && in.main_stat.ckpt_last && out.main_ctrl.ckpt_ready) last_words.push_back(cycle);
      last_snap_req_ = out.main_ctrl.snap_req;
      if (on_cycle) on_cycle(cycle, in, out);
    };
  }
  ~Bench() {
    h_.half_hook = nullptr;
    h_.cycle_hook = nullptr;
  }

  size_t add(const Flip& f) {
    flips.push_back(f);
    return flips.size() - 1;
  }
  // runs until the flip has been taken, 0 when it was not within limit cycles
  uint64_t wait(size_t index, uint64_t limit = 20000) {
    h_.run_until(limit, [&] { return flips[index].done != 0; });
    return flips[index].done ? flips[index].d() : 0;
  }

  std::vector<Flip> flips;
  std::vector<uint64_t> rst_falls, snap_acks, halt_rises, snap_req_rises, last_words;

  // The commit C of the checkpoint that a commit record shows, L+8 of its last word.
  // The record is made once the header is in the RAM, a few cycles after C.
  uint64_t commit_cycle(const CommitRecord& record) const {
    uint64_t last = 0;
    for (uint64_t l : last_words)
      if (l < record.cycle) last = l;
    return last ? last + 8 : 0;
  }
  std::function<void(uint64_t, const BlockIn&, const BlockOut&)> on_cycle;

 private:
  void apply(Half half, BitVec& axi, BitVec& tcm, BitVec& retire, BitVec& stat, BitVec& can) {
    const uint64_t c = h_.cycle();
    for (Flip& f : flips) {
      if (f.half != half || f.done || c < f.at) continue;
      BitVec* bits = f.port == P_AXI ? &axi : f.port == P_TCM ? &tcm : f.port == P_RETIRE ? &retire
                     : f.port == P_STAT ? &stat : &can;
      if (f.idle >= 0 && bits->get(f.idle, 1)) continue;
      bits->flip(f.bit);
      f.done = c;
      FaultRecord record;
      record.plan.main = half == HALF_MAIN;
      record.plan.third = half == HALF_THIRD;
      record.inject_cycle = c;
      record.diverge_cycle = f.d();
      record.injected = true;
      h_.faults.push_back(record);
    }
  }

  Harness& h_;
  bool last_rst_n_ = false, last_halt_ = false, last_snap_req_ = false;
};

// BRING-UP
// Out of reset with the side-effecting window, the checkpoint timer and every
// interrupt enabled, then voting entered and the third half running.
bool enter_voting(Check& check, Harness& h, uint32_t timer = CKPT_CYCLES) {
  reset_block(h);
  h.configure_windows();
  h.write_reg(reg::CKPT_TIMER, timer);
  h.write_reg(reg::IRQ_ENABLE, IRQ_EVERY);
  if (!check.expect(h.set_mode(MODE_VOTING, ENTRY_LIMIT), "voting not entered within " + num(ENTRY_LIMIT) + " cycles"))
    return false;
  uint64_t retired = h.thd_retired;
  bool running = h.run_until(3000, [&] { return h.thd_retired > retired + 10 && h.main_retired > 10; });
  check.expect(running, "the third half does not run in voting (thd_rst_no " + num(!h.thd_in_reset()) + ", " +
                            num(h.thd_retired) + " retired)");
  return running;
}

uint32_t counter(Harness& h, uint32_t addr) { return h.read_reg(addr) & 0xffff; }

// EVENTS
// One fault event and its recovery, with the outcome the vote model predicts.
struct Event {
  std::string name;
  uint64_t d = 0;
  VoteOutcome want = VoteOutcome::NONE;
  OddHalf odd = ODD_NONE;
  int latency = -1;
  uint64_t release = 0;  // the main's first instruction after the recovery
  uint64_t cycles = 0;   // err_o edge to that release, or outvote to it
  bool recovered = false;
};

struct Counters {
  uint32_t voted = 0, rollback = 0, mismatch = 0;
};

class VoteRun {
 public:
  VoteRun(Check& check, Harness& h, Bench& bench) : check_(check), h_(h), bench_(bench) {}
  VoteModel model;

  // Predicts the outcome of flips in these slices from cycle D on, then follows
  // it to the release and checks the pin, the counters and VOTE_STATUS.
  Event follow(const std::string& name, uint64_t d, const uint32_t slices[3]) {
    Event e;
    e.name = name;
    e.d = d;
    e.want = model.decide(slices, &e.odd);
    const size_t restores = h_.restore_cycles.size(), chk_restores = h_.chk_restore_cycles.size();
    const size_t thd_restores = h_.thd_restore_cycles.size(), commits = h_.commits.size();
    const size_t thd_falls = h_.thd_rst_falls.size();
    const size_t resets = bench_.rst_falls.size(), halts = bench_.halt_rises.size();
    const size_t snap_reqs = bench_.snap_req_rises.size();
    // With no checkpoint since the last commit C, and C before E-2, a resynchronization starts its own in E+2.
    const uint64_t last_snap = bench_.snap_req_rises.empty() ? 0 : bench_.snap_req_rises.back();
    const uint64_t last_commit = h_.commits.empty() ? 0 : bench_.commit_cycle(h_.commits.back());
    const bool idle = last_commit > last_snap && last_commit < d;
    const bool running = last_snap > last_commit;  // a checkpoint that finishes first
    // An outvote re-executes nothing, and a rollback goes back to the last commit
    // before the fault, or to one in its first cycles, which stands.
    const size_t reached = h_.main_max_index;
    size_t committed = h_.commits.empty() ? 0 : h_.commits.back().index;
    h_.run_until(20, [&] { return h_.cycle() > d + PIN_LATENCY + 1; });
    for (const CommitRecord& c : h_.commits)
      if (bench_.commit_cycle(c) <= d + 2) committed = c.index;
    // Every event forces an edge in its D+3. An earlier event's pattern may still
    // invert the pin before it, so the latency is 3 when that edge is there.
    for (uint64_t edge : h_.err_edges)
      if (edge > d && e.latency < 0) e.latency = int(edge - d);
    if (std::find(h_.err_edges.begin(), h_.err_edges.end(), d + PIN_LATENCY) != h_.err_edges.end())
      e.latency = PIN_LATENCY;
    check_.expect(e.latency == PIN_LATENCY, name + ": mismatch-to-pin latency " + std::to_string(e.latency) +
                                                 " cycles, expected 3 (" + VOTE_OUTCOME_NAMES[int(e.want)] + ")");
    const uint64_t pin = d + PIN_LATENCY;

    if (e.want == VoteOutcome::FATAL) {
      h_.run(20);
      check_.expect(h_.rst_req_seen && h_.rst_req_rise == pin,
                    name + ": rst_req_o rises in " + (h_.rst_req_seen ? num(h_.rst_req_rise) : std::string("no cycle")) +
                        ", expected D+3 = " + num(pin));
      uint32_t cause = h_.read_reg(reg::FAULT_CAUSE) & 0xf;
      check_.expect(cause == CAUSE_RB_MISMATCH, name + ": FAULT_CAUSE " + num(cause) + ", expected CAUSE_RB_MISMATCH (2)");
      check_.expect(h_.read_reg(reg::IRQ_STATUS) & IRQ_FATAL, name + ": IRQ_FATAL not set");
      return e;
    }

    if (e.want == VoteOutcome::OUTVOTE) {
      model.outvote(e.odd);
      // While the resynchronization runs the odd half is out and a resynchronization is pending.
      uint32_t status = h_.read_reg(REG_VOTE_STATUS) & 0xf;
      check_.expect(status == model.vote_status(),
                    name + ": VOTE_STATUS " + hex(status) + " after the outvote, expected " + hex(model.vote_status()));
      bool done = h_.run_until(6000, [&] {
        return h_.thd_restore_cycles.size() > thd_restores && h_.chk_restore_cycles.size() > chk_restores &&
               h_.restore_cycles.size() > restores && !h_.main_restart_cycles.empty() &&
               h_.main_restart_cycles.back() > h_.restore_cycles.back();
      });
      check_.expect(done, name + ": no resynchronization (restores of main, checker and third: " +
                              num(h_.restore_cycles.size() - restores) + ", " +
                              num(h_.chk_restore_cycles.size() - chk_restores) + ", " +
                              num(h_.thd_restore_cycles.size() - thd_restores) + ")");
      if (!done) return e;
      e.release = h_.main_restart_cycles.back();
      e.cycles = e.release - (d + 2);
      e.recovered = true;
      if (idle) {
        uint64_t halt = bench_.halt_rises.size() > halts ? bench_.halt_rises[halts] : 0;
        uint64_t snap = bench_.snap_req_rises.size() > snap_reqs ? bench_.snap_req_rises[snap_reqs] : 0;
        check_.expect(halt == d + 4 && snap == d + 4, name + ": halt rises in " + num(halt) + " and snap_req in " +
                                                          num(snap) + " for the resynchronization, expected E+2 = " +
                                                          num(d + 4));
      }
      // After a running checkpoint the resynchronization's snap_req rises in the fifth cycle after its commit.
      if (running && h_.commits.size() > commits) {
        uint64_t first = bench_.commit_cycle(h_.commits[commits]), snap = 0;
        for (uint64_t c : bench_.snap_req_rises)
          if (c > first && !snap) snap = c;
        check_.expect(snap == first + 5, name + ": snap_req of the resynchronization rises in " + num(snap) +
                                             ", the running checkpoint committed in " + num(first));
      }
      // The resynchronization commits its checkpoint first, and no half is reset before that commit.
      bool committed = h_.commits.size() > commits && h_.commits.back().cycle < h_.restore_cycles.back();
      check_.expect(committed, name + ": the halves were restored without a commit after the outvote");
      // the half resets fall in C+2 to C+4
      uint64_t first_reset = bench_.rst_falls.size() > resets ? bench_.rst_falls[resets] : 0;
      uint64_t commit = committed ? bench_.commit_cycle(h_.commits.back()) : 0;
      check_.expect(committed && first_reset >= commit + 2 && first_reset <= commit + 4,
                    name + ": main_rst_no fell in " + num(first_reset) + ", the resynchronization committed in " +
                        num(commit) + " (C+2 to C+4 expected)");
      check_third_reset(name, first_reset, thd_falls);
      check_.expect(e.cycles <= RESYNC_BOUND, name + ": resynchronization took " + num(e.cycles) +
                                                  " cycles from the outvote, bound " + num(RESYNC_BOUND));
      size_t restored = h_.main_restored.back()[STATE_INDEX];
      check_.expect(restored >= reached && restored == h_.commits.back().index,
                    name + ": restored at index " + num(restored) + ", the main had reached " + num(reached) +
                        " and the resynchronization committed " + num(h_.commits.back().index));
      model.resync_done();
    } else {
      model.rollback_start();
      bool done = h_.run_until(3000, [&] {
        return h_.restore_cycles.size() > restores && !h_.main_restart_cycles.empty() &&
               h_.main_restart_cycles.back() > h_.restore_cycles.back();
      });
      check_.expect(done, name + ": no rollback release");
      if (!done) return e;
      e.release = h_.main_restart_cycles.back();
      e.cycles = e.release - pin;
      e.recovered = true;
      check_.expect(e.cycles <= ROLLBACK_LIMIT,
                    name + ": rollback took " + num(e.cycles) + " cycles, limit " + num(ROLLBACK_LIMIT));
      // the half resets in S+8, S = E = D+2
      uint64_t first_reset = bench_.rst_falls.size() > resets ? bench_.rst_falls[resets] : 0;
      check_.expect(first_reset == d + 10, name + ": main_rst_no fell in " + num(first_reset) + ", expected S+8 = " +
                                               num(d + 10));
      check_third_reset(name, first_reset, thd_falls);
      check_.expect(h_.thd_restore_cycles.size() > thd_restores, name + ": the rollback did not restore the third half");
      size_t restored = h_.main_restored.back()[STATE_INDEX];
      check_.expect(restored == committed, name + ": restored at index " + num(restored) +
                                               ", the last commit before the fault is at " + num(committed));
      model.rollback_released();
    }
    // The checker and the third half take the same slot as the main.
    h_.run(40);
    check_.expect(!h_.chk_restored.empty() && h_.chk_restored.back() == h_.main_restored.back(),
                  name + ": the checker's restored state differs from the main's");
    check_.expect(!h_.thd_restored.empty() && h_.thd_restored.back() == h_.main_restored.back(),
                  name + ": the third half's restored state differs from the main's");
    check_.expect(!h_.rst_req(), name + ": reset request after a recoverable event");
    check_counters(name);
    check_.expect(h_.run_until(200, [&] { return !h_.err(); }), name + ": err_o not back to static");
    return e;
  }

  // thd_rst_no falls with main_rst_no and rises with chk_rst_no
  void check_third_reset(const std::string& name, uint64_t main_fall, size_t thd_falls) {
    uint64_t fall = h_.thd_rst_falls.size() > thd_falls ? h_.thd_rst_falls[thd_falls] : 0;
    check_.expect(fall == main_fall, name + ": thd_rst_no fell in " + num(fall) + ", main_rst_no in " + num(main_fall));
    check_.expect(h_.thd_rst_rise > fall && h_.thd_rst_rise == h_.chk_rst_rise,
                  name + ": thd_rst_no rose in " + num(h_.thd_rst_rise) + ", chk_rst_no in " + num(h_.chk_rst_rise));
  }

  void check_counters(const std::string& name) {
    uint32_t voted = counter(h_, REG_CNT_VOTED), rollback = counter(h_, reg::CNT_ROLLBACK);
    uint32_t mismatch = counter(h_, reg::CNT_MISMATCH);
    check_.expect(mismatch == base.mismatch + model.cnt_mismatch(),
                  name + ": CNT_MISMATCH " + num(mismatch) + ", expected " + num(base.mismatch + model.cnt_mismatch()));
    check_.expect(voted == base.voted + model.cnt_voted(),
                  name + ": CNT_VOTED " + num(voted) + ", expected " + num(base.voted + model.cnt_voted()));
    check_.expect(rollback == base.rollback + model.cnt_rollback(),
                  name + ": CNT_ROLLBACK " + num(rollback) + ", expected " + num(base.rollback + model.cnt_rollback()));
    uint32_t status = h_.read_reg(REG_VOTE_STATUS) & 0xf;
    check_.expect(status == model.vote_status(),
                  name + ": VOTE_STATUS " + hex(status) + ", expected " + hex(model.vote_status()));
    uint32_t irq = h_.read_reg(reg::IRQ_STATUS);
    // An outvote sets IRQ_VOTED and a rollback IRQ_RECOVERABLE, and each release raises IRQ_RB_DONE.
    bool voted_now = voted != last_voted_, rolled_now = rollback != last_rollback_;
    check_.expect(bool(irq & IRQ_VOTED) == voted_now,
                  name + ": IRQ_VOTED " + (irq & IRQ_VOTED ? "set" : "clear") + " after " +
                      (voted_now ? "an outvote" : "no outvote"));
    check_.expect(bool(irq & IRQ_RECOVERABLE) == rolled_now,
                  name + ": IRQ_RECOVERABLE " + (irq & IRQ_RECOVERABLE ? "set" : "clear") + " after " +
                      (rolled_now ? "a rollback" : "no rollback"));
    check_.expect(!(voted_now || rolled_now) || (irq & IRQ_RB_DONE), name + ": IRQ_RB_DONE not set by the release");
    last_voted_ = voted;
    last_rollback_ = rollback;
    h_.write_reg(reg::IRQ_STATUS, 0xffffffffu);
  }

  // counters at the start of the events
  void start() {
    base.voted = counter(h_, REG_CNT_VOTED);
    base.rollback = counter(h_, reg::CNT_ROLLBACK);
    base.mismatch = counter(h_, reg::CNT_MISMATCH);
    last_voted_ = base.voted;
    last_rollback_ = base.rollback;
    h_.write_reg(reg::IRQ_STATUS, 0xffffffffu);
  }
  Counters base;

 private:
  Check& check_;
  Harness& h_;
  Bench& bench_;
  uint32_t last_voted_ = 0, last_rollback_ = 0;
};

uint32_t slice_bit(Slice s) { return s == S_STATE ? 1u << S_CKPT : 1u << s; }

// A flip of one field bit of a half, on the next cycle at or after at that its
// channel is idle
size_t flip_field(Bench& bench, Half half, const Field& f, int bit, uint64_t at) {
  Flip flip;
  flip.half = half;
  flip.port = f.port;
  flip.bit = f.lsb + bit;
  flip.at = at;
  flip.idle = f.idle;
  return bench.add(flip);
}

// Every write of the committed intervals has left once and in order, after a
// last checkpoint.
void check_final_writes(Check& check, Harness& h) {
  h.write_reg(reg::CKPT_REQ, 1);
  size_t commits = h.commits.size();
  h.run_until(4000, [&] { return h.commits.size() > commits; });
  h.run(1500);
  if (!check.expect(!h.commits.empty(), "no checkpoint committed")) return;
  size_t want = h.model->write_count_before(h.commits.back().index);
  bool same = h.device->writes.size() == want &&
              h.model->check_device_writes(h.device->writes, h.commits.back().index, true).empty();
  check.expect(same, "device saw " + num(h.device->writes.size()) + " writes, the committed intervals hold " +
                         num(want) + " (each once and in order)");
}

// Waits until the last checkpoint has committed and the main runs, so that an
// event falls between checkpoints.
bool away_from_checkpoint(Harness& h, Bench& bench, uint64_t margin = 4) {
  return h.run_until(4000, [&] {
    uint64_t snap = bench.snap_acks.empty() ? 0 : bench.snap_acks.back();
    uint64_t commit = h.commits.empty() ? 0 : h.commits.back().cycle;
    return commit > snap && h.cycle() >= commit + margin && h.main->running() && !h.main_in_reset();
  });
}

VoteResult done(VoteResult& r, Harness& h) {
  Check check{r, ""};
  check.take(h.errors, "scoreboard: ");
  return r;
}

}  // namespace

// FAULTS IN EACH HALF AND SLICE
VoteResult vote_faults_each_half(const HarnessOptions& options) {
  VoteResult result;
  Check check{result, ""};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Bench bench(h);
  if (!enter_voting(check, h)) return done(result, h);
  VoteRun run(check, h, bench);
  run.start();
  SeedDraw draw(options.seed, 41);
  const Slice slices[] = {S_AW, S_AR, S_W, S_READY, S_TCM, S_RETIRE, S_CAN, S_CKPT};
  int lat_min[NUM_HALVES], lat_max[NUM_HALVES], count[NUM_HALVES] = {0, 0, 0};
  std::fill(lat_min, lat_min + NUM_HALVES, 1 << 20);
  std::fill(lat_max, lat_max + NUM_HALVES, -1);
  int case_number = 0;
  for (int hf = 0; hf < NUM_HALVES; hf++)
    for (Slice s : slices) {
      Half half = Half(hf);
      std::vector<const Field*> fields = fields_of(s, half == HALF_MAIN);
      const Field& f = *fields[(size_t(case_number) + draw.pick(0, 7)) % fields.size()];
      int bit = int(draw.value(uint64_t(case_number * 7) % uint64_t(f.width), 0, uint64_t(f.width - 1)));
      // A second disagreement on one CAN channel within the FTTI is fatal, so each half takes its own channel.
      if (s == S_CAN) bit = hf;
      case_number++;
      if (!away_from_checkpoint(h, bench)) check.expect(false, "no cycle away from a checkpoint");
      h.fault_window = half == HALF_MAIN;
      size_t index = flip_field(bench, half, f, bit, h.cycle());
      uint64_t d = bench.wait(index, 4000);
      std::string name = half_name(half) + " " + f.name + (f.width > 1 ? "[" + num(bit) + "]" : "");
      if (!check.expect(d != 0, name + ": the field never was idle")) continue;
      uint32_t diff[3] = {0, 0, 0};
      diff[hf] = slice_bit(s);
      Event e = run.follow(name, d, diff);
      h.fault_window = false;
      std::printf("  %s: D=%" PRIu64 " latency %d, %s, %" PRIu64 " cycles to the release\n", name.c_str(), d, e.latency,
                  VOTE_OUTCOME_NAMES[int(e.want)], e.cycles);
      if (e.latency >= 0) {
        lat_min[hf] = std::min(lat_min[hf], e.latency);
        lat_max[hf] = std::max(lat_max[hf], e.latency);
        count[hf]++;
      }
      if (!e.recovered) break;
      h.run(200);
    }
  for (int hf = 0; hf < NUM_HALVES; hf++) {
    if (count[hf])
      std::printf("mismatch-to-pin latency in voting, %s: min %d max %d cycles over %d faults\n", HALF_NAMES[hf],
                  lat_min[hf], lat_max[hf], count[hf]);
    else
      std::printf("mismatch-to-pin latency in voting, %s: no fault reached the pin\n", HALF_NAMES[hf]);
  }
  check_final_writes(check, h);
  result.detail = num(count[0] + count[1] + count[2]) + " faults, " + num(run.model.cnt_voted()) + " outvotes, " +
                  num(run.model.cnt_rollback()) + " rollbacks";
  return done(result, h);
}

// RANDOM BITS AND CYCLES
VoteResult vote_faults_random(const HarnessOptions& options) {
  VoteResult result;
  Check check{result, ""};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Bench bench(h);
  if (!enter_voting(check, h)) return done(result, h);
  VoteRun run(check, h, bench);
  run.start();
  std::mt19937_64 rng(options.seed * 0x2545f4914f6cdd1dull + 43);
  const int events = 12;
  bool can_used = false;
  int reached = 0;
  for (int i = 0; i < events; i++) {
    h.run(200 + rng() % 1500);
    FaultPlan plan;
    plan.earliest = h.cycle();
    Half half = Half(rng() % NUM_HALVES);
    plan.main = half == HALF_MAIN;
    plan.third = half == HALF_THIRD;
    plan.slice = Slice(rng() % NUM_FAULT_SLICES);
    // One CAN event per run, because a second disagreement within the FTTI is fatal.
    if (plan.slice == S_CAN && can_used) plan.slice = S_RETIRE;
    can_used |= plan.slice == S_CAN;
    size_t before = h.faults.size();
    h.fault_window = plan.main;
    h.plan_fault(plan);
    std::string name = "event " + num(i) + " " + half_name(half) + " " + SLICE_NAMES[plan.slice];
    if (!h.run_until(6000, [&] { return h.faults.size() > before && h.faults.back().diverge_cycle != 0; })) {
      // a state fault that no checkpoint streamed yet, or a channel never idle
      check.expect(false, name + ": the fault never reached a compared output");
      break;
    }
    const FaultRecord f = h.faults.back();
    uint32_t diff[3] = {0, 0, 0};
    diff[half] = slice_bit(plan.slice);
    Event e = run.follow(name + " bit " + num(f.bit), f.diverge_cycle, diff);
    h.fault_window = false;
    std::printf("  %s bit %d: D=%" PRIu64 " latency %d, %s, %" PRIu64 " cycles\n", name.c_str(), f.bit,
                f.diverge_cycle, e.latency, VOTE_OUTCOME_NAMES[int(e.want)], e.cycles);
    reached++;
    if (!e.recovered) break;
  }
  check_final_writes(check, h);
  result.detail = num(reached) + " faults, " + num(run.model.cnt_voted()) + " outvotes, " +
                  num(run.model.cnt_rollback()) + " rollbacks";
  return done(result, h);
}

// FULL LOG
// Slow streams keep the high-water checkpoint open until the log is full. The
// stores then stall, and the event comes in a stalled cycle.
namespace {
bool fill_log(Check& check, Harness& h, int delay) {
  h.main->set_stream_delay(delay);
  h.chk->set_stream_delay(delay);
  uint64_t run = 0, stalls = h.main_tcm_stalls;
  bool full = h.run_until(20000, [&] {
    run = h.main_tcm_stalls == stalls + 1 ? run + 1 : 0;
    stalls = h.main_tcm_stalls;
    return run > 20;
  });
  return check.expect(full, "log never filled (no store stall seen)");
}
}  // namespace

VoteResult vote_resync_bound_full(const HarnessOptions& options) {
  VoteResult result;
  Check check{result, ""};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Bench bench(h);
  if (!enter_voting(check, h, 0)) return done(result, h);
  VoteRun run(check, h, bench);
  run.start();
  if (!fill_log(check, h, 600)) return done(result, h);

  // The open checkpoint streams at once from the outvote, the checker and the
  // third STAGGER cycles after the main, so it is the one running checkpoint.
  h.main->set_stream_delay(0);
  h.chk->set_stream_delay(0);
  Flip flip;
  flip.half = HALF_CHECKER;
  flip.port = P_RETIRE;
  flip.bit = 70 + 5;
  flip.at = h.cycle();
  size_t index = bench.add(flip);
  uint64_t d = bench.wait(index, 10);
  h.main->end_stream_delay();
  h.run(STAGGER);
  h.chk->end_stream_delay();
  h.thd->end_stream_delay();
  uint32_t diff[3] = {0, 1u << S_RETIRE, 0};
  Event e = run.follow("checker retire.pc[5] with a full log", d, diff);
  if (e.recovered) {
    std::printf("resynchronization with a full log and 96 words: %" PRIu64
                " cycles from the outvote to the main's release (bound %" PRIu64 ")\n",
                e.cycles, RESYNC_BOUND);
    result.detail = num(e.cycles) + " cycles";
  }
  h.run(2000);
  check_final_writes(check, h);
  return done(result, h);
}

// OUTVOTE INSIDE A RUNNING CHECKPOINT
VoteResult vote_resync_in_ckpt(const HarnessOptions& options) {
  VoteResult result;
  Check check{result, ""};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Bench bench(h);
  if (!enter_voting(check, h)) return done(result, h);
  VoteRun run(check, h, bench);
  run.start();
  SeedDraw draw(options.seed, 44);
  const uint64_t into = draw.value(40, 4, 96);
  size_t acks = bench.snap_acks.size();
  if (!check.expect(h.run_until(4000, [&] { return bench.snap_acks.size() > acks; }), "no checkpoint started"))
    return done(result, h);
  const uint64_t snap = bench.snap_acks.back();
  const size_t snapped_index = h.main_snapshots.back()[STATE_INDEX];
  const size_t commits = h.commits.size();
  h.run_until(200, [&] { return h.cycle() >= snap + into; });
  Flip flip;
  flip.half = HALF_THIRD;
  flip.port = P_RETIRE;
  flip.bit = 12;
  flip.at = h.cycle();
  uint64_t d = bench.wait(bench.add(flip), 10);
  uint32_t diff[3] = {0, 0, 1u << S_RETIRE};
  Event e = run.follow("third retire.rd_wdata[12] " + num(into) + " cycles after the snap_ack", d, diff);
  // the running checkpoint commits first, then the resynchronization's own
  check.expect(h.commits.size() >= commits + 2, "commits after the outvote: " + num(h.commits.size() - commits) +
                                                    ", expected the running checkpoint and the resynchronization");
  if (h.commits.size() >= commits + 2) {
    check.expect(h.commits[commits].index == snapped_index,
                 "the first commit after the outvote holds index " + num(h.commits[commits].index) +
                     ", the running checkpoint's snapshot was at " + num(snapped_index));
    check.expect(!h.restore_cycles.empty() && h.restore_cycles.back() > h.commits[commits + 1].cycle,
                 "the halves were restored before the resynchronization committed");
  }
  std::printf("  outvote %" PRIu64 " cycles into a checkpoint: %" PRIu64 " cycles to the release\n", into, e.cycles);
  result.detail = num(e.cycles) + " cycles";
  h.run(1000);
  check_final_writes(check, h);
  return done(result, h);
}

// FAULT OF THE MAIN
VoteResult vote_main_fault_rollback(const HarnessOptions& options) {
  VoteResult result;
  Check check{result, ""};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Bench bench(h);
  if (!enter_voting(check, h, 0)) return done(result, h);
  VoteRun run(check, h, bench);
  run.start();
  if (!fill_log(check, h, 600)) return done(result, h);
  h.fault_window = true;
  Flip flip;
  flip.half = HALF_MAIN;
  flip.port = P_RETIRE;
  flip.bit = 70 + 3;
  flip.at = h.cycle();
  uint64_t d = bench.wait(bench.add(flip), 10);
  uint32_t diff[3] = {1u << S_RETIRE, 0, 0};
  Event e = run.follow("main retire.pc[3] with a full log", d, diff);
  h.fault_window = false;
  if (e.recovered) {
    std::printf("rollback in voting with a full log: %" PRIu64
                " cycles from the first pin edge to the restarted fetch (limit 1300)\n",
                e.cycles);
    result.detail = num(e.cycles) + " cycles";
  }
  h.main->set_stream_delay(0);
  h.chk->set_stream_delay(0);
  h.run(3000);
  check_final_writes(check, h);
  return done(result, h);
}

// MISMATCH OF THE REMAINING TWO
namespace {
// An outvote of the checker and, gap cycles after its D, a fault of the third
// while the resynchronization has not committed. It returns the second D.
uint64_t outvote_then_third(Check& check, Harness& h, Bench& bench, VoteRun& run, uint64_t gap, Event& first) {
  if (!away_from_checkpoint(h, bench)) check.expect(false, "no cycle away from a checkpoint");
  Flip chk;
  chk.half = HALF_CHECKER;
  chk.port = P_RETIRE;
  chk.bit = 70 + 4;
  chk.at = h.cycle();
  uint64_t d = bench.wait(bench.add(chk), 10);
  Flip thd;
  thd.half = HALF_THIRD;
  thd.port = P_RETIRE;
  thd.bit = 70 + 6;
  thd.at = d + gap;
  size_t index = bench.add(thd);
  first.d = d;
  size_t commits = h.commits.size();
  h.run_until(20, [&] { return h.cycle() > d + PIN_LATENCY; });
  for (uint64_t edge : h.err_edges)
    if (edge > d && first.latency < 0) first.latency = int(edge - d);
  check.expect(first.latency == PIN_LATENCY, "outvote: latency " + std::to_string(first.latency) + ", expected 3");
  uint32_t diff[3] = {0, 1u << S_RETIRE, 0};
  OddHalf odd;
  run.model.decide(diff, &odd);
  run.model.outvote(odd);
  uint64_t d2 = bench.wait(index, gap + 10);
  check.expect(h.commits.size() == commits, "the resynchronization committed before the second fault (stimulus)");
  return d2;
}
}  // namespace

VoteResult vote_remaining_mismatch(const HarnessOptions& options) {
  VoteResult result;
  Check check{result, ""};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Bench bench(h);
  if (!enter_voting(check, h)) return done(result, h);
  VoteRun run(check, h, bench);
  run.start();
  Event first;
  SeedDraw draw(options.seed, 45);
  uint64_t gap = draw.value(12, 6, 60);
  size_t last_commit = h.commits.size();
  size_t committed_index = h.commits.empty() ? 0 : h.commits.back().index;
  uint64_t d2 = outvote_then_third(check, h, bench, run, gap, first);
  uint32_t diff[3] = {0, 0, 1u << S_RETIRE};
  Event e = run.follow("third retire.pc[6] " + num(gap) + " cycles after the checker's outvote", d2, diff);
  check.expect(e.want == VoteOutcome::ROLLBACK, "the model predicts " + std::string(VOTE_OUTCOME_NAMES[int(e.want)]));
  // the outvote's pattern, restarted by the rollback's event in its D+3
  if (e.recovered) {
    PinModel pin;
    pin.event(first.d + PIN_LATENCY, PinModel::Kind::RECOVERABLE);
    pin.event(d2 + PIN_LATENCY, PinModel::Kind::RECOVERABLE);
    pin.released(e.release);
    std::vector<uint64_t> seen = h.err_edges_from(first.d + 1);
    bool same = seen == pin.edges(h.cycle() - 1, 0, false) || seen == pin.edges(h.cycle() - 1, 0, true);
    std::string text = "err_o edges";
    for (size_t i = 0; i < seen.size() && i < 12; i++) text += " " + num(seen[i]);
    check.expect(same, text + ", expected the outvote's pattern from " + num(first.d + PIN_LATENCY) +
                           " restarted in " + num(d2 + PIN_LATENCY));
  }
  // the rollback restores the checkpoint committed before the outvote
  check.expect(h.commits.size() == last_commit, "a checkpoint committed between the outvote and the rollback");
  check.expect(!h.main_restored.empty() && h.main_restored.back()[STATE_INDEX] == committed_index,
               "the rollback restored index " + (h.main_restored.empty() ? std::string("none") : num(h.main_restored.back()[STATE_INDEX])) +
                   ", the last commit before the outvote is at " + num(committed_index));
  // all three pairs are armed again, so a later fault of the checker is outvoted
  h.run(500);
  if (!away_from_checkpoint(h, bench)) check.expect(false, "no cycle away from a checkpoint");
  Flip again;
  again.half = HALF_CHECKER;
  again.port = P_RETIRE;
  again.bit = 1;
  again.at = h.cycle();
  uint64_t d3 = bench.wait(bench.add(again), 10);
  uint32_t diff3[3] = {0, 1u << S_RETIRE, 0};
  Event third = run.follow("checker retire.rd_wdata[1] after the rollback", d3, diff3);
  std::printf("  rollback after the remaining pair differed: %" PRIu64 " cycles, outvote after it: %" PRIu64 " cycles\n",
              e.cycles, third.cycles);
  result.detail = num(e.cycles) + " cycles to the release";
  check_final_writes(check, h);
  return done(result, h);
}

VoteResult vote_mismatch_in_rollback(const HarnessOptions& options) {
  VoteResult result;
  Check check{result, ""};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Bench bench(h);
  if (!enter_voting(check, h)) return done(result, h);
  VoteRun run(check, h, bench);
  run.start();
  Event first;
  uint64_t d2 = outvote_then_third(check, h, bench, run, 12, first);
  run.model.rollback_start();
  // during the rollback, after the main has left reset and before its release
  uint64_t rise = h.main_rst_rise;
  bool out = h.run_until(200, [&] { return h.main_rst_rise > d2 && h.main_rst_rise != rise; });
  check.expect(out, "main_rst_no did not rise in the rollback");
  SeedDraw draw(options.seed, 46);
  uint64_t offset = draw.value(10, 4, 34);
  Flip flip;
  flip.half = HALF_THIRD;
  flip.port = P_STAT;
  flip.bit = 0;  // restore_ready
  flip.at = h.main_rst_rise + offset;
  uint64_t d3 = bench.wait(bench.add(flip), 60);
  check.expect(h.main_restart_cycles.empty() || h.main_restart_cycles.back() < d2,
               "the rollback released the main before the third mismatch (stimulus)");
  uint32_t diff[3] = {0, 0, 1u << S_CKPT};
  Event e = run.follow("third restore_ready " + num(offset) + " cycles after main_rst_no rose", d3, diff);
  check.expect(e.want == VoteOutcome::FATAL, "the model predicts " + std::string(VOTE_OUTCOME_NAMES[int(e.want)]));
  h.run(100);
  check.expect(h.main_restart_cycles.empty() || h.main_restart_cycles.back() < d2, "the main was released after the fatal fault");
  result.detail = "fatal at D+" + std::to_string(h.rst_req_seen ? int64_t(h.rst_req_rise - d3) : -1);
  return done(result, h);
}

// TWO SLICES IN ONE CYCLE
VoteResult vote_two_slices_one_cycle(const HarnessOptions& options) {
  VoteResult result;
  Check check{result, ""};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Bench bench(h);
  if (!enter_voting(check, h)) return done(result, h);
  VoteRun run(check, h, bench);
  run.start();
  struct Pair {
    Slice chk, thd;
    Port chk_port, thd_port;
    int chk_bit, thd_bit;
  };
  const Pair pairs[] = {{S_RETIRE, S_TCM, P_RETIRE, P_TCM, 70 + 2, 72 + 1},
                        {S_CKPT, S_RETIRE, P_STAT, P_RETIRE, 68, 5},
                        {S_READY, S_AR, P_AXI, P_AXI, 63, 27 + 4}};
  for (const Pair& p : pairs) {
    if (!away_from_checkpoint(h, bench)) check.expect(false, "no cycle away from a checkpoint");
    // both in one cycle, with the AR field flipped only while AR is idle
    uint64_t at = 0;
    h.run_until(2000, [&] {
      at = h.cycle();
      return !(h.main->outputs().axi.ar_valid) && !h.chk->outputs().axi.ar_valid && !h.thd->outputs().axi.ar_valid;
    });
    Flip a;
    a.half = HALF_CHECKER;
    a.port = p.chk_port;
    a.bit = p.chk_bit;
    a.at = at;
    Flip b = a;
    b.half = HALF_THIRD;
    b.port = p.thd_port;
    b.bit = p.thd_bit;
    size_t ia = bench.add(a), ib = bench.add(b);
    uint64_t d = bench.wait(ia, 10);
    bench.wait(ib, 2);
    std::string name = std::string("checker ") + SLICE_NAMES[p.chk] + " and third " + SLICE_NAMES[p.thd];
    if (!check.expect(bench.flips[ia].done && bench.flips[ia].done == bench.flips[ib].done, name + ": not in one cycle"))
      break;
    uint32_t diff[3] = {0, 1u << p.chk, 1u << p.thd};
    Event e = run.follow(name, d, diff);
    check.expect(e.want == VoteOutcome::ROLLBACK, name + ": the model predicts " + VOTE_OUTCOME_NAMES[int(e.want)]);
    std::printf("  %s: D=%" PRIu64 " latency %d, %s, %" PRIu64 " cycles\n", name.c_str(), d, e.latency,
                VOTE_OUTCOME_NAMES[int(e.want)], e.cycles);
    if (!e.recovered) break;
  }
  check_final_writes(check, h);
  return done(result, h);
}

// SIDE-EFFECTING READ
VoteResult vote_se_read_outvote(const HarnessOptions& options) {
  VoteResult result;
  Check check{result, ""};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Bench bench(h);
  if (!enter_voting(check, h)) return done(result, h);
  VoteRun run(check, h, bench);
  run.start();
  SeedDraw draw(options.seed, 47);
  // outvote seen in t+3 or t+4 of the read accepted in t
  const uint64_t after = draw.value(1, 0, 1);
  // the main's port accepts a side-effecting read, which waits for its compare
  uint64_t accepted = 0;
  bench.on_cycle = [&](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    if (!accepted && in.main_axi.ar_valid && in_fifo(in.main_axi.ar.addr) && out.main_axi.ar_ready) accepted = cycle;
  };
  size_t pops = h.device->pops.size();
  if (!check.expect(h.run_until(20000, [&] { return accepted != 0; }), "no side-effecting read accepted"))
    return done(result, h);
  // the accepted read goes to the bus only once its compare has cleared
  const size_t reads_before = h.bus_reads.size();
  const size_t read_index = h.main->index();
  Flip flip;
  flip.half = HALF_CHECKER;
  flip.port = P_RETIRE;
  flip.bit = 70 + 7;
  flip.at = accepted + 1 + after;
  uint64_t d = bench.wait(bench.add(flip), 10);
  bench.on_cycle = nullptr;
  uint32_t diff[3] = {0, 1u << S_RETIRE, 0};
  Event e = run.follow("checker retire.pc[7] " + num(after) + " cycles after the read was accepted", d, diff);
  // The read leaves once and is answered once, and nothing re-executes it.
  size_t answers = size_t(std::count(h.fifo_answer_index.begin(), h.fifo_answer_index.end(), read_index));
  check.expect(answers == 1, "the read at index " + num(read_index) + " was answered to the main " + num(answers) + " times");
  uint64_t answered = 0;
  for (size_t i = 0; i < h.fifo_answer_index.size(); i++)
    if (h.fifo_answer_index[i] == read_index) answered = h.fifo_answer_cycles[i];
  size_t fifo_reads = 0;
  for (size_t i = reads_before; i < h.bus_reads.size(); i++)
    fifo_reads += in_fifo(h.bus_reads[i].addr) && h.bus_reads[i].cycle <= answered;
  check.expect(fifo_reads == 1, "the read reached the bus " + num(fifo_reads) + " times before its answer");
  check.expect(h.device->pops.size() > pops, "the device was never popped");
  result.detail = num(e.cycles) + " cycles to the release";
  h.run(1000);
  check_final_writes(check, h);
  return done(result, h);
}

// SELF-TEST
// From the ports a self-test shows through its outcome. Checkpoints in voting
// commit without a fault, and a fault of the checker or the third half on
// another bit of a slice, in the cycle of that slice's injection into one of
// its trees, is outvoted at D+3 as in any other cycle. The checkpoint then
// finishes without the odd half, so an injection into one of its trees after
// the outvote would miss and roll back.
VoteResult vote_selftest(const HarnessOptions& options) {
  VoteResult result;
  Check check{result, ""};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Bench bench(h);
  if (!enter_voting(check, h)) return done(result, h);
  VoteRun run(check, h, bench);
  run.start();
  size_t commits = h.commits.size();
  size_t edges = h.err_edges.size();
  h.run(5 * CKPT_CYCLES);
  int clean = int(h.commits.size() - commits);
  check.expect(clean >= 4, "only " + num(clean) + " checkpoints committed in voting");
  check.expect(h.err_edges.size() == edges, "err_o moved with no fault");

  std::vector<VoteInjection> order = vote_selftest_order(ODD_NONE);
  const int targets[] = {ST_READY, ST_TCM, ST_RETIRE, ST_CKPT};
  const VotePair pairs[] = {PAIR_MAIN_CHK, PAIR_MAIN_THD, PAIR_CHK_THD};
  int events = 0;
  for (VotePair pair : pairs)
    for (int target : targets) {
      int k = -1;
      for (size_t i = 0; i < order.size(); i++)
        if (order[i].target == target && order[i].pair == pair) k = int(i);
      // the main-checker tree injects into the checker, the other two into the third half
      Half half = pair == PAIR_MAIN_CHK ? HALF_CHECKER : HALF_THIRD;
      size_t acks = bench.snap_acks.size();
      if (!check.expect(h.run_until(4000, [&] { return bench.snap_acks.size() > acks; }), "no checkpoint")) break;
      uint64_t snap = bench.snap_acks.back();
      uint64_t passed = h.commits.size();
      int width = SelftestModel::width(target);
      int injected = int(passed % uint64_t(width));
      int other = (injected + width / 2) % width;
      Flip flip;
      flip.half = half;
      flip.port = target == ST_TCM ? P_TCM : target == ST_RETIRE ? P_RETIRE : target == ST_CKPT ? P_STAT : P_AXI;
      flip.bit = SelftestModel::port_bit(target, other);
      flip.at = snap + 3 + uint64_t(k);
      uint64_t d = bench.wait(bench.add(flip), 60);
      std::string name = half_name(half) + " " + SELFTEST_TARGET_NAMES[target] + " bit " + num(other) +
                         " in injection " + num(k) + " (bit " + num(injected) + ")";
      if (!check.expect(d == flip.at, name + ": the flip missed its cycle")) break;
      uint32_t diff[3] = {0, 0, 0};
      diff[half] = 1u << (target == ST_READY ? S_READY : target == ST_TCM ? S_TCM : target == ST_RETIRE ? S_RETIRE : S_CKPT);
      Event e = run.follow(name, d, diff);
      std::printf("  %s: latency %d, %s, %" PRIu64 " cycles\n", name.c_str(), e.latency, VOTE_OUTCOME_NAMES[int(e.want)],
                  e.cycles);
      events++;
      if (!e.recovered) break;
    }
  check.expect(counter(h, reg::CNT_ROLLBACK) == run.base.rollback, "a self-test rolled back");
  result.detail = num(h.commits.size() - commits) + " commits, " + num(events) + " outvotes in injection cycles";
  return done(result, h);
}

// A miss is made by flipping the third's bit of the retire slice in the cycle of
// the injection into the checker-third tree, so that tree sees no difference.
// The main-third tree sees the flip, which alone is a mismatch of rollback mode.
// The first miss rolls back, and the same bit missed again at the next
// checkpoint is a fatal latent fault.
VoteResult vote_selftest_miss(const HarnessOptions& options) {
  VoteResult result;
  Check check{result, ""};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Bench bench(h);
  if (!enter_voting(check, h)) return done(result, h);
  VoteRun run(check, h, bench);
  run.start();
  std::vector<VoteInjection> order = vote_selftest_order(ODD_NONE);
  int position = -1;
  for (size_t k = 0; k < order.size(); k++)
    if (order[k].target == ST_RETIRE && order[k].pair == PAIR_CHK_THD) position = int(k);
  if (!check.expect(position >= 0 && order[size_t(position)].made, "no injection into the checker-third tree"))
    return done(result, h);
  // The second miss comes in the first checkpoint after the rollback, before any commit moves P.
  size_t acks = bench.snap_acks.size(), commits = 0;
  for (int round = 0; round < 2; round++) {
    if (!check.expect(h.run_until(4000, [&] { return bench.snap_acks.size() > acks; }), "no checkpoint"))
      break;
    uint64_t snap = bench.snap_acks[acks];
    if (round == 1 && !check.expect(h.commits.size() == commits, "a checkpoint committed between the misses (stimulus)"))
      break;
    // P counts the self-tested checkpoints committed since reset
    uint64_t passed = h.commits.size();
    commits = h.commits.size();
    int bit = int(passed % uint64_t(SelftestModel::width(ST_RETIRE)));
    Flip flip;
    flip.half = HALF_THIRD;
    flip.port = P_RETIRE;
    flip.bit = SelftestModel::port_bit(ST_RETIRE, bit);
    flip.at = snap + 3 + uint64_t(position);
    uint64_t d = bench.wait(bench.add(flip), 40);
    if (!check.expect(d == flip.at, "the flip missed its cycle")) break;
    std::string name = "miss " + num(round + 1) + " of retire bit " + num(bit) + " in the checker-third tree";
    if (round == 0) {
      run.model.rollback_start();
      h.run_until(30, [&] { return h.cycle() > d + PIN_LATENCY; });
      int latency = -1;
      for (uint64_t edge : h.err_edges)
        if (edge > d && latency < 0) latency = int(edge - d);
      check.expect(latency == PIN_LATENCY, name + ": pin latency " + std::to_string(latency));
      size_t restores = h.restore_cycles.size();
      check.expect(h.run_until(3000, [&] { return h.restore_cycles.size() > restores; }), name + ": no rollback");
      check.expect(h.commits.size() == commits, name + ": the checkpoint committed");
      run.model.rollback_released();
      acks = bench.snap_acks.size();
    } else {
      h.run(20);
      check.expect(h.rst_req_seen && h.rst_req_rise == d + PIN_LATENCY,
                   name + ": rst_req_o rises in " + (h.rst_req_seen ? num(h.rst_req_rise) : std::string("no cycle")) +
                       ", expected " + num(d + PIN_LATENCY));
      uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
      check.expect(cause == CAUSE_SELFTEST, name + ": FAULT_CAUSE " + num(cause) + ", expected CAUSE_SELFTEST (6)");
      check.expect(counter(h, REG_CNT_VOTED) == run.base.voted, "a miss counted as an outvote");
      check.expect(counter(h, reg::CNT_ROLLBACK) == run.base.rollback + 1, "CNT_ROLLBACK does not count the first miss once");
    }
  }
  return done(result, h);
}

// MODE CHANGES
VoteResult vote_mode_changes(const HarnessOptions& options) {
  VoteResult result;
  Check check{result, ""};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Bench bench(h);
  reset_block(h);
  h.configure_windows();
  h.write_reg(reg::CKPT_TIMER, CKPT_CYCLES);
  wait_running(h);
  const Mode sequence[] = {MODE_VOTING, MODE_ROLLBACK, MODE_VOTING, MODE_SPLIT, MODE_VOTING,
                           MODE_FAIL_SILENT, MODE_ROLLBACK, MODE_SPLIT, MODE_ROLLBACK};
  const char* names[] = {"fail-silent", "rollback", "split", "voting"};
  Mode from = MODE_FAIL_SILENT;
  int changes = 0;
  for (Mode to : sequence) {
    std::string name = std::string(names[from]) + " to " + names[to];
    size_t edges = h.err_edges.size();
    // Fail-silent and split release writes before any commit from the change on,
    // and the harness reads the new mode only once it has taken effect.
    if (to == MODE_FAIL_SILENT || to == MODE_SPLIT) h.mode = to;
    if (!check.expect(h.set_mode(to, ENTRY_LIMIT), name + ": not taken")) break;
    changes++;
    // A return from split restarts the checker on the main's program.
    uint64_t thd_run = h.thd_run_cycles, thd_retired = h.thd_retired, retired = h.main_retired;
    h.run(2000);
    check.expect(h.main_retired > retired + 100, name + ": the main does not run");
    if (to == MODE_VOTING) {
      check.expect(h.thd_run_cycles >= thd_run + 2000 && h.thd_retired > thd_retired + 100,
                   name + ": the third half does not run (" + num(h.thd_retired - thd_retired) + " retired)");
    } else {
      check.expect(h.thd_run_cycles == thd_run, name + ": thd_rst_no high outside voting");
    }
    if (to != MODE_SPLIT) check.expect(h.err_edges.size() == edges, name + ": err_o moved");
    check.expect(!h.rst_req(), name + ": reset request");
    std::printf("  %s: taken\n", name.c_str());
    from = to;
  }
  check.expect(counter(h, reg::CNT_MISMATCH) == 0, "CNT_MISMATCH counted");
  result.detail = num(changes) + " changes";
  if (h.rollback_like()) check_final_writes(check, h);
  return done(result, h);
}

// RESET IN A RESYNCHRONIZATION
VoteResult vote_reset_in_resync(const HarnessOptions& options) {
  VoteResult result;
  Check check{result, ""};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Bench bench(h);
  if (!enter_voting(check, h)) return done(result, h);
  VoteRun run(check, h, bench);
  run.start();
  SeedDraw draw(options.seed, 48);
  const uint64_t delay = draw.value(60, 10, 200);
  if (!away_from_checkpoint(h, bench)) check.expect(false, "no cycle away from a checkpoint");
  Flip flip;
  flip.half = HALF_THIRD;
  flip.port = P_RETIRE;
  flip.bit = 70 + 8;
  flip.at = h.cycle();
  uint64_t d = bench.wait(bench.add(flip), 10);
  size_t commits = h.commits.size(), acks = bench.snap_acks.size();
  h.run_until(delay + 10, [&] { return h.cycle() >= d + delay; });
  check.expect(h.restore_cycles.empty() || h.restore_cycles.back() < d, "the resynchronization ended before the reset (stimulus)");
  // a reset between the resynchronization's snap_ack and its commit tears the slot it was writing
  const bool torn = bench.snap_acks.size() > acks && h.commits.size() == commits;
  h.fault_window = true;
  h.mode = MODE_FAIL_SILENT;  // the reset mode, from rst_ni on
  h.set_reset(true);
  h.run(4);
  h.set_reset(false);
  // an access in the first cycle after the reset
  bool err = false;
  uint32_t id = h.read_reg(reg::ID, &err);
  check.expect(id == reg::ID_VALUE && !err, "ID read in the first cycle after reset returned " + hex(id));
  h.fault_window = false;
  h.restart_program();
  uint32_t status = h.read_reg(REG_VOTE_STATUS) & 0xf;
  check.expect(status == 0, "VOTE_STATUS " + hex(status) + " after reset");
  check.expect(counter(h, REG_CNT_VOTED) == 0, "CNT_VOTED not cleared by reset");
  uint32_t mode = h.read_reg(reg::MODE) & 3;
  check.expect(mode == MODE_FAIL_SILENT, "MODE " + num(mode) + " after reset");
  h.run(400);  // past the slot check
  uint32_t torn_count = counter(h, reg::CNT_TORN);
  check.expect(torn_count == (torn ? 1u : 0u), "CNT_TORN " + num(torn_count) + " after a reset " +
                                                  (torn ? "inside the resynchronization's stream" : "before its snap_ack"));
  uint64_t thd_run = h.thd_run_cycles;
  check.expect(wait_running(h), "the main does not run after reset");
  h.run(500);
  check.expect(h.thd_run_cycles == thd_run, "thd_rst_no high after reset in fail-silent mode");
  // voting again
  h.configure_windows();
  check.expect(h.set_mode(MODE_VOTING, ENTRY_LIMIT), "voting not entered after the reset");
  uint64_t retired = h.thd_retired;
  h.run(3000);
  check.expect(h.thd_retired > retired + 100, "the third half does not run after voting is entered again");
  check.expect(!h.rst_req(), "reset request");
  result.detail = "reset " + num(delay) + " cycles after the outvote";
  return done(result, h);
}

// FTTI EXPIRY IN A RESYNCHRONIZATION
// A read answered late keeps the main from its instruction boundary, so the
// resynchronization's snapshot is held off past the FTTI.
VoteResult vote_ftti_resync(const HarnessOptions& options) {
  VoteResult result;
  Check check{result, ""};
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return result;
  Bench bench(h);
  if (!enter_voting(check, h)) return done(result, h);
  VoteRun run(check, h, bench);
  run.start();
  const uint32_t ftti = 1500;
  h.write_reg(reg::KEY, reg::KEY_OPEN_VALUE);
  h.write_reg(reg::FTTI, ftti);
  if (!away_from_checkpoint(h, bench)) check.expect(false, "no cycle away from a checkpoint");
  // the next ordinary read waits far longer than the FTTI
  h.device->set_read_latency(ftti + 1000, ftti + 1000);
  size_t reads = h.device->reads.size();
  bool issued = h.run_until(20000, [&] {
    return h.device->reads.size() > reads && !in_fifo(h.device->reads.back()) && h.main->reads_outstanding() > 0;
  });
  if (!check.expect(issued, "no read issued")) return done(result, h);
  Flip flip;
  flip.half = HALF_CHECKER;
  flip.port = P_RETIRE;
  flip.bit = 3;
  flip.at = h.cycle();
  uint64_t d = bench.wait(bench.add(flip), 10);
  h.device->set_read_latency(0, 0);
  h.run_until(ftti + 200, [&] { return h.rst_req_seen; });
  // The timer starts in the outvote's E, so the overrun is seen in E+FTTI and rst_req_o rises a cycle later.
  uint64_t want = d + PIN_LATENCY + ftti;
  check.expect(h.rst_req_seen && h.rst_req_rise == want,
               "rst_req_o rises in " + (h.rst_req_seen ? num(h.rst_req_rise) : std::string("no cycle")) + ", expected " +
                   num(want) + " (D+3+FTTI)");
  uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
  check.expect(cause == CAUSE_FTTI, "FAULT_CAUSE " + num(cause) + ", expected CAUSE_FTTI (5)");
  check.expect(counter(h, REG_CNT_VOTED) == run.base.voted + 1, "CNT_VOTED does not count the outvote");
  check.expect(h.restore_cycles.empty() || h.restore_cycles.back() < d, "the halves were restored");
  result.detail = h.rst_req_seen ? "fatal at D+" + num(h.rst_req_rise - d) : "no fatal";
  return done(result, h);
}

// STALL
namespace {
uint64_t retire_from_start(Harness& h, Mode mode, uint64_t count) {
  reset_block(h);
  h.configure_windows();
  h.write_reg(reg::CKPT_TIMER, 0);
  if (mode != MODE_FAIL_SILENT && !h.set_mode(mode, ENTRY_LIMIT)) return 0;
  if (!wait_running(h)) return 0;
  return retire_cycles(h, count);
}
}  // namespace

VoteResult vote_stall(const HarnessOptions& options) {
  VoteResult result;
  Check check{result, ""};
  const uint64_t count = 20000;
  Harness split(options);
  Harness voting(options);
  if (!check.expect(split.ok(), split.load_error())) return result;
  size_t stores = 0;
  for (const Insn& insn : split.main_log.insns) stores += insn.store && in_tcm(insn.addr);
  std::printf("  TCM stores are %.1f %% of the retired instructions\n",
              100.0 * double(stores) / double(split.main_log.insns.size()));
  uint64_t base = retire_from_start(split, MODE_SPLIT, count);
  uint64_t third = voting.thd_retired;
  uint64_t logged = retire_from_start(voting, MODE_VOTING, count);
  check.expect(voting.mode == MODE_VOTING, "voting not entered");
  check.expect(voting.thd_retired > third + count / 2, "the third half did not run beside the main");
  if (!base || !logged) {
    std::printf("undo-logging stall in voting: not measured, the %s run did not retire %" PRIu64 " instructions\n",
                base ? "voting" : "split-mode", count);
    check.expect(false, "stall not measured");
  } else {
    double percent = 100.0 * (double(logged) - double(base)) / double(base);
    std::printf("undo-logging stall in voting: %.2f %% (%" PRIu64 " cycles against %" PRIu64
                " in split mode, limit 3 %%)\n",
                percent, logged, base);
    check.expect(percent < 3.0, "stall " + std::to_string(percent) + " %");
    result.detail = std::to_string(percent) + " %";
  }
  check.take(split.errors, "split: ");
  check.take(voting.errors, "voting: ");
  return result;
}
