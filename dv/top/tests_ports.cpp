#include "tests_ports.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>

#include "flm_regs.h"

namespace {

// CYCLE RULES OF THE SPECIFICATION
// Reads after a rollback: a B or R shown to the main is withdrawn in S, so no
// response is shown from S on.
constexpr bool RESPONSE_SHOWN_IN_START = false;
// TCM macro port: the write of a store may carry the merged doubleword under
// all strobes, so only the outcome in the macro is checked.
constexpr bool TCM_WRITE_OWN_BYTES = false;

constexpr int QUIESCE = 8;  // rb_quiesce, S to the half resets

struct Check {
  PortsResult result;
  void expect(bool condition, const std::string& text) {
    if (!condition) {
      result.failures.push_back(text);
      std::printf("  FAIL: %s\n", text.c_str());
    }
  }
  void take(const std::vector<std::string>& errors, const std::string& prefix = "") {
    for (size_t i = 0; i < errors.size() && i < 10; i++) result.failures.push_back(prefix + errors[i]);
    if (errors.size() > 10) result.failures.push_back(prefix + std::to_string(errors.size() - 10) + " further errors");
  }
};

std::string num(uint64_t value) { return std::to_string(value); }

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "%" PRIx64, value);
  return text;
}

bool same_ax(const AxiAx& a, const AxiAx& b) {
  return a.id == b.id && a.addr == b.addr && a.len == b.len && a.size == b.size && a.burst == b.burst &&
         a.lock == b.lock && a.cache == b.cache && a.prot == b.prot && a.qos == b.qos;
}

uint64_t byte_mask(uint64_t strb) {
  uint64_t mask = 0;
  for (int b = 0; b < 8; b++)
    if ((strb >> b) & 1) mask |= 0xffull << (8 * b);
  return mask;
}

void reset_block(Harness& h, int cycles = 8) {
  h.set_reset(true);
  h.run(cycles);
  h.set_reset(false);
}

bool wait_running(Harness& h, uint64_t limit = 5000) {
  uint64_t start = h.main_retired;
  return h.run_until(limit, [&] { return h.main_retired > start + 10; });
}

// AXI4 PORT SCOREBOARD
// Follows the main's port and the system master every cycle. Reads are mapped
// from the main's AR to the bus AR by acceptance order, so programs with
// side-effecting reads or CAN window accesses run with map_reads off.
class AxiBoard {
 public:
  struct Options {
    bool map_reads = true;
    bool map_writes = true;  // bus AW and W are the main's, in order (no rollback)
    bool map_b = false;      // bus B passes to the main (split mode)
    bool lockstep = true;    // B to the main is the buffer's own OKAY
  };
  AxiBoard(Harness& h, const Options& o) : h_(h), o_(o) {}

  void sample(uint64_t cycle, const BlockIn& in, const BlockOut& out);
  bool rolling() const { return rolling_; }
  uint64_t reads_on_bus() const { return bus_ar - bus_r_last; }
  uint64_t start() const { return start_; }

  std::vector<std::string> errors;
  std::vector<uint64_t> starts, releases;
  // handshakes and stalls
  uint64_t main_aw = 0, main_w = 0, main_ar = 0, main_b = 0, main_r = 0, main_tcm = 0;
  uint64_t bus_aw = 0, bus_w = 0, bus_ar = 0, bus_b = 0, bus_r = 0, bus_r_last = 0;
  uint64_t bus_aw_stall = 0, bus_w_stall = 0, bus_ar_stall = 0, bus_b_wait = 0, bus_r_wait = 0;
  uint64_t main_b_stall = 0, main_r_stall = 0, discarded = 0;
  // requests offered by the main from the last rollback start to its release
  uint64_t offered_in_rollback = 0;

 private:
  void error(uint64_t cycle, const std::string& text) {
    if (errors.size() < 40) {
      std::printf("  [cycle %" PRIu64 "] %s\n", cycle, text.c_str());
      errors.push_back("cycle " + num(cycle) + ": " + text);
    }
  }
  struct Read {
    uint64_t epoch;
    AxiAx ar;
  };
  struct Beat {
    uint64_t id, data, resp;
    bool last;
  };

  Harness& h_;
  Options o_;
  size_t faults_seen_ = 0;
  std::deque<uint64_t> pending_starts_;
  bool rolling_ = false;
  uint64_t start_ = ~0ull, epoch_ = 0;
  bool was_reset_ = true;
  std::vector<Read> main_ars_;
  size_t bus_ar_index_ = 0;
  std::map<uint64_t, std::deque<uint64_t>> bus_reads_;  // epoch per ID, oldest first
  std::deque<Beat> expected_r_, expected_b_;
  struct WriteBeat {
    uint64_t data, strb;
    bool last;
  };
  std::vector<AxiAx> main_aws_;
  std::vector<WriteBeat> main_ws_;
  size_t bus_aw_index_ = 0, bus_w_index_ = 0;
  AxiRsp last_rsp_;
  AxiReq last_req_;
};

void AxiBoard::sample(uint64_t cycle, const BlockIn& in, const BlockOut& out) {
  const AxiReq& m = in.main_axi;
  const AxiRsp& mr = out.main_axi;
  const AxiReq& bus = out.axi;
  const AxiRsp& br = in.axi_rsp;

  // RESET
  // Everything in flight is gone with rst_ni, on both sides of the block.
  if (!in.rst_n) {
    if (!was_reset_) {
      epoch_++;
      rolling_ = false;
      pending_starts_.clear();
      main_ars_.clear();
      bus_ar_index_ = 0;
      bus_reads_.clear();
      expected_r_.clear();
      expected_b_.clear();
      main_aws_.clear();
      main_ws_.clear();
      bus_aw_index_ = bus_w_index_ = 0;
      faults_seen_ = h_.faults.size();
    }
    was_reset_ = true;
    last_rsp_ = AxiRsp{};
    last_req_ = AxiReq{};
    return;
  }
  was_reset_ = false;

  // ROLLBACK WINDOW
  // S is D+2 of a mismatch in rollback mode, and the window ends at the
  // release, the main's halt falling after its reset.
  while (faults_seen_ < h_.faults.size() && h_.faults[faults_seen_].diverge_cycle) {
    if (h_.mode == MODE_ROLLBACK) pending_starts_.push_back(h_.faults[faults_seen_].diverge_cycle + 2);
    faults_seen_++;
  }
  while (!pending_starts_.empty() && pending_starts_.front() < cycle) pending_starts_.pop_front();
  if (!pending_starts_.empty() && pending_starts_.front() == cycle) {
    pending_starts_.pop_front();
    if (!rolling_) {
      rolling_ = true;
      start_ = cycle;
      starts.push_back(cycle);
      epoch_++;
      expected_r_.clear();
      offered_in_rollback = 0;
    }
  }
  if (rolling_ && cycle > start_ + QUIESCE && out.main_rst_n && !out.main_ctrl.halt) {
    rolling_ = false;
    releases.push_back(cycle);
  }

  // MAIN PORT
  const bool aw = m.aw_valid && mr.aw_ready;
  const bool w = m.w_valid && mr.w_ready;
  const bool ar = m.ar_valid && mr.ar_ready;
  const bool tcm = in.main_tcm.valid && out.main_tcm.ready;
  const bool b = mr.b_valid && m.b_ready;
  const bool r = mr.r_valid && m.r_ready;
  main_aw += aw;
  main_w += w;
  main_ar += ar;
  main_tcm += tcm;
  main_b += b;
  main_r += r;
  main_b_stall += mr.b_valid && !m.b_ready;
  main_r_stall += mr.r_valid && !m.r_ready;
  if (rolling_) {
    offered_in_rollback += m.aw_valid || m.w_valid || m.ar_valid;
    std::string taken;
    if (aw) taken += " AW";
    if (w) taken += " W";
    if (ar) taken += " AR";
    if (tcm) taken += " TCM";
    if (!taken.empty()) error(cycle, "accepted from the main in S+" + num(cycle - start_) + ":" + taken);
    bool shown = mr.b_valid || mr.r_valid;
    if (shown && !(cycle == start_ && RESPONSE_SHOWN_IN_START))
      error(cycle, std::string(mr.b_valid ? "B" : "R") + " shown to the main in S+" + num(cycle - start_) +
                       ", before the release");
  }

  // Valid and payload hold until the handshake, except where a rollback withdraws them
  const uint64_t withdraw = rolling_ ? start_ + (RESPONSE_SHOWN_IN_START ? 1 : 0) : ~0ull;
  if (out.main_rst_n && cycle != withdraw) {
    if (last_rsp_.b_valid && !last_req_.b_ready &&
        (!mr.b_valid || mr.b_id != last_rsp_.b_id || mr.b_resp != last_rsp_.b_resp))
      error(cycle, "B to the main withdrawn or changed before b_ready");
    if (last_rsp_.r_valid && !last_req_.r_ready &&
        (!mr.r_valid || mr.r_id != last_rsp_.r_id || mr.r_data != last_rsp_.r_data ||
         mr.r_resp != last_rsp_.r_resp || mr.r_last != last_rsp_.r_last))
      error(cycle, "R to the main withdrawn or changed before r_ready");
  }
  last_rsp_ = out.main_rst_n ? mr : AxiRsp{};
  last_req_ = m;

  if (o_.lockstep && b && mr.b_resp != 0) error(cycle, "B to the main is not OKAY (resp " + num(mr.b_resp) + ")");
  if (aw) main_aws_.push_back(m.aw);
  if (w) main_ws_.push_back({m.w_data, m.w_strb, m.w_last});
  if (ar) main_ars_.push_back({epoch_, m.ar});

  // SYSTEM MASTER
  bus_aw_stall += bus.aw_valid && !br.aw_ready;
  bus_w_stall += bus.w_valid && !br.w_ready;
  bus_ar_stall += bus.ar_valid && !br.ar_ready;
  bus_b_wait += bus_aw > bus_b && !br.b_valid;
  bus_r_wait += bus_ar > bus_r_last && !br.r_valid;
  if (o_.lockstep && !bus.b_ready && cycle > h_.release_cycle + 4)
    error(cycle, "axi_req_o.b_ready is 0 out of reset in a lockstep mode");

  if (bus.aw_valid && br.aw_ready) {
    bus_aw++;
    if (o_.map_writes) {
      if (bus_aw_index_ >= main_aws_.size()) error(cycle, "AW on axi_req_o before the main's AW was accepted");
      else if (!same_ax(main_aws_[bus_aw_index_], bus.aw))
        error(cycle, "AW " + num(bus_aw_index_) + " on axi_req_o differs from the main's (addr " + hex(bus.aw.addr) +
                         ", expected " + hex(main_aws_[bus_aw_index_].addr) + ")");
      bus_aw_index_++;
    }
  }
  if (bus.w_valid && br.w_ready) {
    bus_w++;
    if (o_.map_writes) {
      if (bus_w_index_ >= main_ws_.size()) {
        error(cycle, "W beat on axi_req_o before the main's beat was accepted");
      } else {
        const WriteBeat& mw = main_ws_[bus_w_index_];
        if (mw.data != bus.w_data || mw.strb != bus.w_strb || mw.last != bus.w_last)
          error(cycle, "W beat " + num(bus_w_index_) + " on axi_req_o differs from the main's");
      }
      bus_w_index_++;
    }
  }
  if (br.b_valid && bus.b_ready) {
    bus_b++;
    if (o_.map_b) expected_b_.push_back({br.b_id, 0, br.b_resp, true});
  }
  if (bus.ar_valid && br.ar_ready) {
    bus_ar++;
    if (o_.map_reads) {
      if (bus_ar_index_ >= main_ars_.size()) {
        error(cycle, "AR on axi_req_o with no AR accepted from the main");
      } else {
        const Read& read = main_ars_[bus_ar_index_++];
        if (!same_ax(read.ar, bus.ar))
          error(cycle, "AR on axi_req_o differs from the main's (addr " + hex(bus.ar.addr) + ", expected " +
                           hex(read.ar.addr) + ")");
        bus_reads_[bus.ar.id].push_back(read.epoch);
      }
    }
  }
  if (br.r_valid && bus.r_ready) {
    bus_r++;
    bus_r_last += br.r_last;
    if (o_.map_reads) {
      std::deque<uint64_t>& queue = bus_reads_[br.r_id];
      if (queue.empty()) {
        error(cycle, "R on the bus with ID " + num(br.r_id) + " and no read of that ID");
      } else {
        uint64_t epoch = queue.front();
        if (br.r_last) queue.pop_front();
        if (epoch == epoch_ && !rolling_) expected_r_.push_back({br.r_id, br.r_data, br.r_resp, br.r_last});
        else discarded++;
      }
    }
  }

  // RESPONSES TO THE MAIN
  if (r && o_.map_reads) {
    if (expected_r_.empty()) {
      error(cycle, "R to the main (ID " + num(mr.r_id) + ", data " + hex(mr.r_data) +
                       ") that no read accepted since the last rollback start was answered on the bus");
    } else {
      const Beat& e = expected_r_.front();
      if (e.id != mr.r_id || e.data != mr.r_data || e.resp != mr.r_resp || e.last != mr.r_last)
        error(cycle, "R to the main (ID " + num(mr.r_id) + ", data " + hex(mr.r_data) + ") is not the bus beat (ID " +
                         num(e.id) + ", data " + hex(e.data) + ")");
      expected_r_.pop_front();
    }
  }
  if (b && o_.map_b) {
    if (expected_b_.empty()) {
      error(cycle, "B to the main with no B from the bus");
    } else {
      const Beat& e = expected_b_.front();
      if (e.id != mr.b_id || e.resp != mr.b_resp) error(cycle, "B to the main is not the bus B");
      expected_b_.pop_front();
    }
  }
}

// TCM PORT SCOREBOARD
// Every load and store the main's port accepts, against the macro model. A store
// accepted in t reads its doubleword in t and writes in t+1, and a load accepted
// in t returns in t+1 the doubleword as every earlier store left it.
class TcmBoard {
 public:
  explicit TcmBoard(Harness& h) : h_(h) {}
  void sample(uint64_t cycle, const BlockIn& in, const BlockOut& out);
  std::vector<std::string> errors;
  uint64_t stores = 0, loads = 0;
  // requests right after a store to the same doubleword: store or load, next cycle or one apart
  uint64_t store_store[2] = {0, 0}, store_load[2] = {0, 0};
  std::map<uint64_t, uint64_t> strobes;  // store strobe patterns seen

 private:
  void error(uint64_t cycle, const std::string& text) {
    if (errors.size() < 40) {
      std::printf("  [cycle %" PRIu64 "] %s\n", cycle, text.c_str());
      errors.push_back("cycle " + num(cycle) + ": " + text);
    }
  }
  struct Pending {
    bool store = false;
    uint64_t addr = 0, data = 0, strb = 0, before = 0;
    uint64_t cycle = 0;
  };
  Harness& h_;
  std::deque<Pending> due_;  // accepted in the previous cycle
  uint64_t last_store_addr_[2] = {~0ull, ~0ull};
  uint64_t last_store_cycle_[2] = {0, 0};
};

void TcmBoard::sample(uint64_t cycle, const BlockIn& in, const BlockOut& out) {
  if (!in.rst_n) {
    due_.clear();
    return;
  }
  const bool split = h_.mode == MODE_SPLIT;
  const TcmMemReq& mem = out.tcm_mem;

  // OUTCOMES OF THE PREVIOUS CYCLE'S REQUEST
  while (!due_.empty()) {
    const Pending p = due_.front();
    due_.pop_front();
    if (p.cycle + 1 != cycle) continue;
    if (p.store) {
      if (!mem.we || mem.waddr != p.addr) {
        error(cycle, "store to " + hex(p.addr) + " accepted in the cycle before is not written in this cycle");
        continue;
      }
      if (TCM_WRITE_OWN_BYTES && (mem.wstrb != p.strb || ((mem.wdata ^ p.data) & byte_mask(p.strb))))
        error(cycle, "store write carries strobes " + hex(mem.wstrb) + ", the store's are " + hex(p.strb));
      uint64_t mask = byte_mask(p.strb);
      uint64_t want = (p.before & ~mask) | (p.data & mask);
      uint64_t got = h_.tcm.mem[p.addr & 0x7fff];
      if (got != want)
        error(cycle, "doubleword " + hex(p.addr) + " is " + hex(got) + " after the store, expected " + hex(want));
    } else {
      if (!out.main_tcm.rvalid) error(cycle, "no rvalid in the cycle after a load");
      else if (out.main_tcm.rdata != p.before)
        error(cycle, "load of " + hex(p.addr) + " returned " + hex(out.main_tcm.rdata) + ", expected " +
                         hex(p.before));
    }
  }

  // REQUEST OF THIS CYCLE
  const TcmReq& q = in.main_tcm;
  if (!(q.valid && out.main_tcm.ready)) return;
  Pending p;
  p.store = q.write;
  p.addr = q.addr;
  p.data = q.wdata;
  p.strb = q.strb;
  p.cycle = cycle;
  // the macro already holds every write up to this cycle
  p.before = h_.tcm.mem[q.addr & 0x7fff];
  if ((!split || !q.write) && (!mem.re || mem.raddr != q.addr))
    error(cycle, std::string(q.write ? "store" : "load") + " to " + hex(q.addr) +
                     " accepted without a read of its doubleword in the same cycle");
  for (int k = 0; k < 2; k++) {
    uint64_t gap = cycle - last_store_cycle_[k];
    if (last_store_addr_[k] == q.addr && (gap == 1 || gap == 2)) {
      (q.write ? store_store : store_load)[gap - 1]++;
      break;
    }
  }
  if (q.write) {
    stores++;
    strobes[q.strb]++;
    last_store_addr_[1] = last_store_addr_[0];
    last_store_cycle_[1] = last_store_cycle_[0];
    last_store_addr_[0] = q.addr;
    last_store_cycle_[0] = cycle;
  } else {
    loads++;
  }
  due_.push_back(p);
}

// SETUP
// Both halves take the same options, so the checker repeats the main's ports.
struct Traffic {
  int read_ahead = 4;
  int burst = 4;
  int b_low = 0, r_low = 0;  // core-side b_ready and r_ready low, percent
};

void set_traffic(Harness& h, const Traffic& t) {
  for (CoreHalf* half : {h.main.get(), h.chk.get()}) {
    half->set_read_ahead(t.read_ahead);
    half->set_burst_writes(t.burst);
    half->set_ready_low(t.b_low, t.r_low);
  }
}

void hook(Harness& h, AxiBoard* axi, TcmBoard* tcm) {
  h.cycle_hook = [axi, tcm](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    if (axi) axi->sample(cycle, in, out);
    if (tcm) tcm->sample(cycle, in, out);
  };
}

// Runs until every write of the committed intervals has left (rollback mode),
// or every write the main has issued (other modes), at most limit cycles.
size_t drain(Harness& h, uint64_t limit) {
  size_t due = 0;
  if (h.mode == MODE_ROLLBACK) {
    h.write_reg(reg::CKPT_REQ, 1);
    h.run(600);
    due = h.commits.empty() ? 0 : h.model->writes_before(h.commits.back().index).size();
  } else {
    due = h.model->writes_before(h.main->index()).size();
  }
  h.run_until(limit, [&] { return h.device->writes.size() >= due; });
  return due;
}

const char* mode_name(Mode mode) {
  return mode == MODE_ROLLBACK ? "rollback" : mode == MODE_SPLIT ? "split" : "fail-silent";
}

}  // namespace

// BACKPRESSURE ON EVERY CHANNEL
// The bus model holds aw_ready, w_ready and ar_ready low at random and delays B
// and R, and the halves hold b_ready and r_ready low at random.
PortsResult ports_backpressure(const HarnessOptions& options, Mode mode) {
  Check c;
  HarnessOptions o = options;
  o.axi_max_delay = 12;
  o.axi_ready_percent = 35;
  Harness h(o);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return c.result;
  }
  Traffic traffic;
  traffic.b_low = 40;
  traffic.r_low = 40;
  set_traffic(h, traffic);
  AxiBoard::Options board;
  board.map_b = mode == MODE_SPLIT;
  board.lockstep = mode != MODE_SPLIT;
  AxiBoard axi(h, board);
  TcmBoard tcm(h);
  hook(h, &axi, &tcm);

  reset_block(h);
  if (mode != MODE_SPLIT) h.write_reg(reg::CKPT_TIMER, 600);
  if (mode != MODE_FAIL_SILENT) c.expect(h.set_mode(mode), std::string(mode_name(mode)) + " mode entered");
  c.expect(wait_running(h), "main half runs");
  h.run(30000);
  size_t due = drain(h, 4000);

  std::printf("  %s: main AW %" PRIu64 " W %" PRIu64 " AR %" PRIu64 " B %" PRIu64 " R %" PRIu64
              ", bus AW %" PRIu64 " W %" PRIu64 " AR %" PRIu64 " B %" PRIu64 " R %" PRIu64 "\n",
              mode_name(mode), axi.main_aw, axi.main_w, axi.main_ar, axi.main_b, axi.main_r, axi.bus_aw, axi.bus_w,
              axi.bus_ar, axi.bus_b, axi.bus_r);
  std::printf("  stalls: bus AW %" PRIu64 " W %" PRIu64 " AR %" PRIu64 ", B waited %" PRIu64 " R waited %" PRIu64
              ", main b_ready low %" PRIu64 " r_ready low %" PRIu64 "\n",
              axi.bus_aw_stall, axi.bus_w_stall, axi.bus_ar_stall, axi.bus_b_wait, axi.bus_r_wait, axi.main_b_stall,
              axi.main_r_stall);
  c.expect(axi.bus_aw_stall && axi.bus_w_stall && axi.bus_ar_stall && axi.bus_b_wait && axi.bus_r_wait,
           "backpressure on every system-side channel (stimulus)");
  c.expect(axi.main_b_stall && axi.main_r_stall, "B and R held by the main's b_ready and r_ready (stimulus)");
  c.expect(axi.main_ar > 200 && axi.main_aw > 100, "main AR " + num(axi.main_ar) + " and AW " + num(axi.main_aw));

  // every released write once, in order, with its data and strobes
  std::string order = h.model->check_device_writes(h.device->writes, 0, false);
  c.expect(order.empty(), "device writes: " + order);
  c.expect(h.device->writes.size() >= due && due > 100,
           "device saw " + num(h.device->writes.size()) + " write beats, " + num(due) + " were due");
  if (mode == MODE_SPLIT) {
    std::string chk_order = h.model->check_device_writes(h.chk_device->writes, 0, false);
    c.expect(chk_order.empty(), "checker device writes: " + chk_order);
    c.expect(h.chk_device->writes.size() > 100, "checker device saw " + num(h.chk_device->writes.size()) + " writes");
  }
  uint64_t waiting = uint64_t(h.main->reads_outstanding());
  c.expect(axi.main_r + waiting == axi.main_ar && axi.bus_r_last <= axi.bus_ar && axi.bus_ar <= axi.main_ar,
           "every read answered once (main AR " + num(axi.main_ar) + " R " + num(axi.main_r) + " with " +
               num(waiting) + " outstanding, bus AR " + num(axi.bus_ar) + " R " + num(axi.bus_r) + ")");
  c.expect(h.err_edges.empty() && !h.rst_req(), "no fault");
  c.take(axi.errors);
  c.take(tcm.errors);
  c.take(h.errors);
  c.result.detail = num(h.main_retired) + " retired, " + num(h.device->writes.size()) + " write beats, " +
                    num(axi.main_r) + " reads";
  return c.result;
}

// ROLLBACK START AGAINST AR, AW AND W OFFERS
// A dry run finds the first cycle X after the warm-up in which the main starts
// to offer a request of the kind, with reads outstanding on the bus. Each run
// then repeats the same stimulus with the mismatch placed so that the rollback
// starts in X+k, for k from -4 to +4.
namespace {

enum Offer { OFFER_AR, OFFER_AW, OFFER_W, OFFERS };
const char* const OFFER_NAMES[OFFERS] = {"AR", "AW", "W"};

bool offers(Offer kind, const AxiReq& m) {
  switch (kind) {
    case OFFER_AR: return m.ar_valid;
    case OFFER_AW: return m.aw_valid;
    default: return m.w_valid && !m.aw_valid;
  }
}

struct SweepRun {
  std::unique_ptr<Harness> h;
  std::unique_ptr<AxiBoard> axi;
  std::unique_ptr<TcmBoard> tcm;
};

SweepRun sweep_setup(const HarnessOptions& options) {
  SweepRun run;
  HarnessOptions o = options;
  o.axi_max_delay = 6;
  o.axi_ready_percent = 60;
  run.h = std::make_unique<Harness>(o);
  Harness& h = *run.h;
  if (!h.ok()) return run;
  set_traffic(h, Traffic{});
  h.device->set_read_latency(20, 60);
  AxiBoard::Options board;
  board.map_writes = false;
  run.axi = std::make_unique<AxiBoard>(h, board);
  run.tcm = std::make_unique<TcmBoard>(h);
  hook(h, run.axi.get(), run.tcm.get());
  reset_block(h);
  h.write_reg(reg::CKPT_TIMER, 500);
  h.set_mode(MODE_ROLLBACK);
  wait_running(h);
  h.run(3000);
  return run;
}

}  // namespace

PortsResult ports_rollback_sweep(const HarnessOptions& options) {
  Check c;
  int runs = 0, with_reads = 0;
  for (int kind = 0; kind < OFFERS; kind++) {
    const std::string name = OFFER_NAMES[kind];
    // DRY RUN
    uint64_t x = 0;
    {
      SweepRun dry = sweep_setup(options);
      if (!dry.h->ok()) {
        c.expect(false, dry.h->load_error());
        return c.result;
      }
      Harness& h = *dry.h;
      h.run(20);
      // A new request is offered when its valid rises or the one before was
      // accepted in the previous cycle. The halves finish their reads before a
      // write, so only an AR can meet reads outstanding on the bus.
      bool before = offers(Offer(kind), h.main->outputs().axi);
      uint64_t accepted = dry.axi->main_ar + dry.axi->main_aw + dry.axi->main_w;
      bool found = h.run_until(20000, [&] {
        bool now = offers(Offer(kind), h.main->outputs().axi);
        uint64_t count = dry.axi->main_ar + dry.axi->main_aw + dry.axi->main_w;
        bool fresh = now && (!before || count != accepted);
        if (kind == OFFER_AR) fresh = fresh && dry.axi->reads_on_bus() > 0;
        before = now;
        accepted = count;
        return fresh;
      });
      if (!found)
        std::printf("  %s: cycle %" PRIu64 ", %" PRIu64 " retired, mode %d, bus AR %" PRIu64 " R %" PRIu64 "\n",
                    name.c_str(), h.cycle(), h.main_retired, int(h.mode), dry.axi->bus_ar, dry.axi->bus_r);
      c.expect(found, name + ": no fresh offer with reads on the bus (stimulus)");
      if (!found) continue;
      x = h.cycle();
    }

    for (int k = -4; k <= 4; k++) {
      const std::string run_name = name + " offered in S" + (k > 0 ? "-" : "+") + num(uint64_t(k > 0 ? k : -k));
      SweepRun run = sweep_setup(options);
      Harness& h = *run.h;
      AxiBoard& axi = *run.axi;
      const uint64_t d = x + uint64_t(k) - 2;
      h.run_until(40000, [&] { return h.cycle() == std::min(x, d); });
      bool offered_at_x = false, offered_at_s = false;
      uint64_t reads_at_s = 0;
      AxiReq at_s;
      while (h.cycle() <= d + 2) {
        if (h.cycle() == d) h.plan_fault({d, false, S_RETIRE});
        if (h.cycle() == x) offered_at_x = offers(Offer(kind), h.main->outputs().axi);
        if (h.cycle() == d + 2) {
          at_s = h.main->outputs().axi;
          offered_at_s = offers(Offer(kind), at_s);
          reads_at_s = axi.reads_on_bus();
        }
        h.step();
      }
      runs++;
      if (kind == OFFER_AR) with_reads += reads_at_s > 0;
      // from S on the main's requests wait, so the dry run's offer is repeated only up to S
      c.expect(offered_at_x || k < 0, run_name + ": the offer of the dry run is not repeated (stimulus)");
      c.expect(!h.faults.empty() && h.faults[0].diverge_cycle == d, run_name + ": mismatch not injected at D");
      size_t restores = h.restore_cycles.size();
      bool released = h.run_until(5000, [&] { return !axi.releases.empty() && h.restore_cycles.size() > restores; });
      c.expect(released, run_name + ": rollback not released");
      c.expect(axi.starts.size() == 1 && axi.starts[0] == d + 2, run_name + ": rollback start not at D+2");
      h.run(3000);
      size_t due = drain(h, 4000);
      c.expect(h.device->writes.size() >= due,
               run_name + ": device saw " + num(h.device->writes.size()) + " writes, committed intervals hold " + num(due));
      std::printf("  %s: offered at S %d (AW %d W %d AR %d), %" PRIu64 " reads on the bus, %" PRIu64
                  " responses discarded\n",
                  run_name.c_str(), offered_at_s, at_s.aw_valid, at_s.w_valid, at_s.ar_valid, reads_at_s,
                  axi.discarded);
      c.expect(!h.rst_req(), run_name + ": no escalation");
      c.take(axi.errors, run_name + ": ");
      c.take(run.tcm->errors, run_name + ": ");
      c.take(h.errors, run_name + ": ");
    }
  }
  c.expect(with_reads >= 5, num(uint64_t(with_reads)) + " of the 9 AR runs had reads outstanding on the bus at S (stimulus)");
  c.result.detail = num(uint64_t(runs)) + " rollback starts, " + num(uint64_t(with_reads)) + " with reads on the bus";
  return c.result;
}

// LOADS AND STORES AFTER STORES TO ONE DOUBLEWORD
// Checkpoints come every few hundred cycles, so each snapshot falls inside a
// run of same-doubleword requests, and rollbacks return to them.
PortsResult ports_same_doubleword(const HarnessOptions& options) {
  Check c;
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return c.result;
  }
  TcmBoard tcm(h);
  hook(h, nullptr, &tcm);
  reset_block(h);
  h.write_reg(reg::CKPT_TIMER, 240);
  c.expect(h.set_mode(MODE_ROLLBACK), "rollback mode entered");
  c.expect(wait_running(h), "main half runs");
  h.run(3000);
  std::mt19937_64 rng(options.seed * 7919 + 3);
  int rollbacks = 0, inside = 0;
  for (int round = 0; round < 8; round++) {
    size_t commits = h.commits.size();
    h.run_until(5000, [&] { return h.commits.size() > commits; });
    h.run(20 + rng() % 200);
    size_t restores = h.restore_cycles.size();
    h.plan_fault({h.cycle(), false, S_RETIRE});
    bool restored = h.run_until(5000, [&] { return h.restore_cycles.size() > restores; });
    c.expect(restored, "round " + num(uint64_t(round)) + ": no rollback");
    if (!restored) break;
    rollbacks++;
    // the restored snapshot sits between two TCM requests of the program
    size_t index = h.commits.empty() ? 0 : h.commits.back().index;
    if (index > 0 && index < h.main_log.insns.size()) {
      const Insn& before = h.main_log.insns[index - 1];
      const Insn& after = h.main_log.insns[index];
      inside += (before.load || before.store) && (after.load || after.store) && before.addr / 8 == after.addr / 8;
    }
    h.run(800);
  }
  h.run(3000);
  std::printf("  %" PRIu64 " stores, %" PRIu64 " loads, %zu strobe patterns; store after store %" PRIu64
              " back to back and %" PRIu64 " one apart, load after store %" PRIu64 " and %" PRIu64
              "; %d of %d restored snapshots between two requests to one doubleword\n",
              tcm.stores, tcm.loads, tcm.strobes.size(), tcm.store_store[0], tcm.store_store[1],
              tcm.store_load[0], tcm.store_load[1], inside, rollbacks);
  c.expect(tcm.strobes.size() == 15, "store strobe patterns seen: " + num(tcm.strobes.size()) + " of 15");
  c.expect(tcm.store_store[0] && tcm.store_store[1] && tcm.store_load[0] && tcm.store_load[1],
           "stores and loads right after stores, back to back and one apart (stimulus)");
  c.expect(inside > 0, "no restored snapshot inside a same-doubleword run (stimulus)");
  c.expect(h.main_restart_cycles.size() >= size_t(rollbacks), "main restarted after every rollback");
  c.expect(!h.rst_req(), "no escalation");
  c.take(tcm.errors);
  c.take(h.errors);
  c.result.detail = num(uint64_t(rollbacks)) + " rollbacks, " + num(tcm.stores) + " stores";
  return c.result;
}

// UNDO-LOGGING STALL ON THE SAME-DOUBLEWORD STREAM
namespace {

uint64_t cycles_to_retire(Harness& h, Mode mode, uint64_t count) {
  reset_block(h);
  h.write_reg(reg::CKPT_TIMER, 0);
  if (mode != MODE_FAIL_SILENT) h.set_mode(mode);
  wait_running(h);
  uint64_t start_cycle = h.cycle(), start = h.main_retired;
  if (!h.run_until(count * 4, [&] { return h.main_retired >= start + count; })) return 0;
  return h.cycle() - start_cycle;
}

}  // namespace

PortsResult ports_stall(const HarnessOptions& options) {
  Check c;
  const uint64_t count = 30000;
  Harness split(options);
  Harness rollback(options);
  if (!split.ok()) {
    c.expect(false, split.load_error());
    return c.result;
  }
  TcmBoard split_tcm(split), rollback_tcm(rollback);
  hook(split, nullptr, &split_tcm);
  hook(rollback, nullptr, &rollback_tcm);
  size_t stores = 0, window = std::min<size_t>(split.main_log.insns.size(), 40000);
  for (size_t i = 0; i < window; i++) stores += split.main_log.insns[i].store && in_tcm(split.main_log.insns[i].addr);
  double share = 100.0 * double(stores) / double(window);
  std::printf("  TCM stores are %.1f %% of the retired instructions\n", share);
  uint64_t base = cycles_to_retire(split, MODE_SPLIT, count);
  uint64_t logged = cycles_to_retire(rollback, MODE_ROLLBACK, count);
  if (!base || !logged) {
    std::printf("undo-logging stall, same-doubleword stream: not measured, the %s run did not retire %" PRIu64
                " instructions\n",
                base ? "rollback-mode" : "split-mode", count);
    c.expect(false, "stall not measured");
  } else {
    double percent = 100.0 * (double(logged) - double(base)) / double(base);
    std::printf("undo-logging stall, same-doubleword stream: %.2f %% (%" PRIu64 " cycles against %" PRIu64
                " in split mode, limit 3 %%)\n",
                percent, logged, base);
    c.expect(percent < 3.0, "stall " + std::to_string(percent) + " %");
    c.result.detail = std::to_string(percent) + " %";
  }
  std::printf("  store after store %" PRIu64 " back to back and %" PRIu64 " one apart, load after store %" PRIu64
              " and %" PRIu64 " (rollback run)\n",
              rollback_tcm.store_store[0], rollback_tcm.store_store[1], rollback_tcm.store_load[0],
              rollback_tcm.store_load[1]);
  c.expect(share >= 29.5 && share <= 30.5, "TCM store share " + std::to_string(share) + " %, the stream needs 30 %");
  c.expect(rollback_tcm.store_store[0] && rollback_tcm.store_load[0] && rollback_tcm.store_load[1],
           "loads and stores right after stores to one doubleword (stimulus)");
  c.expect(split.mode == MODE_SPLIT && rollback.mode == MODE_ROLLBACK, "modes entered");
  c.take(split_tcm.errors, "split: ");
  c.take(rollback_tcm.errors, "rollback: ");
  c.take(split.errors, "split: ");
  c.take(rollback.errors, "rollback: ");
  return c.result;
}
