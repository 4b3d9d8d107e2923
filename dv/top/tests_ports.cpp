#include "tests_ports.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>

#include "check.h"
#include "draw.h"
#include "flm_regs.h"

namespace {

constexpr int QUIESCE = 8;        // rb_quiesce, S to the half resets
constexpr int MAX_READS = 15;     // reads outstanding at the main's port
constexpr int PAGE_AFTER_B = 3;   // a read held by a page is accepted from b+3

using Check = ResultCheck<PortsResult>;

uint64_t byte_mask(uint64_t strb) {
  uint64_t mask = 0;
  for (int b = 0; b < 8; b++)
    if ((strb >> b) & 1) mask |= 0xffull << (8 * b);
  return mask;
}

class Board {
 public:
  std::vector<std::string> errors;

 protected:
  void error(uint64_t cycle, const std::string& text) {
    if (errors.size() < 40) {
      std::printf("  [cycle %" PRIu64 "] %s\n", cycle, text.c_str());
      errors.push_back("cycle " + num(cycle) + ": " + text);
    }
  }
};

// AXI4 PORT SCOREBOARD
// Follows the main's port and the system master every cycle, with the rollback
// window from S to H+1 (H is the cycle in which the main's halt falls at the
// release). Reads are mapped from the main's AR to the bus AR by acceptance
// order, so programs with side-effecting reads or CAN window accesses run with
// map_reads off. Writes are mapped the same way only in runs without a rollback.
class AxiBoard : public Board {
 public:
  struct Options {
    bool map_reads = true;
    bool map_writes = true;
    bool se_enabled = false;  // SE_EN is not 0 (rollback mode decides reads later)
  };
  AxiBoard(Harness& h, const Options& o) : h_(h), o_(o) {}

  void sample(uint64_t cycle, const BlockIn& in, const BlockOut& out);
  bool rolling() const { return rolling_; }
  // in S or later, up to and including H
  bool after_start(uint64_t cycle) const { return rolling_ && cycle >= start_; }
  bool in_start(uint64_t cycle) const { return rolling_ && cycle == start_; }
  uint64_t reads_on_bus() const { return bus_ar - bus_r_last; }

  std::vector<uint64_t> starts, halt_falls;
  // handshakes and stalls
  uint64_t main_aw = 0, main_w = 0, main_ar = 0, main_b = 0, main_r = 0, main_tcm = 0;
  uint64_t bus_aw = 0, bus_w = 0, bus_ar = 0, bus_b = 0, bus_r = 0, bus_r_last = 0;
  uint64_t bus_aw_stall = 0, bus_w_stall = 0, bus_ar_stall = 0, bus_b_wait = 0, bus_r_wait = 0;
  uint64_t main_b_stall = 0, main_r_stall = 0, discarded = 0, taken_in_start = 0;
  uint64_t page_hits = 0, held_ar_cycles = 0;

 private:
  struct Read {
    uint64_t epoch, cycle;
    AxiAx ar;
  };
  struct Beat {
    uint64_t id, data, resp;
    bool last;
    uint64_t cycle;  // taken from the bus
  };
  struct WriteBeat {
    uint64_t data, strb;
    bool last;
  };
  void clear_epoch();
  bool open(uint64_t cycle, const BlockOut& out) const;

  Harness& h_;
  Options o_;
  size_t faults_seen_ = 0;
  std::deque<uint64_t> pending_starts_;
  bool rolling_ = false, was_reset_ = true;
  uint64_t start_ = ~0ull, epoch_ = 0, closed_until_ = 0;
  // reads
  std::vector<Read> main_ars_;
  size_t bus_ar_index_ = 0;
  std::map<uint64_t, std::deque<uint64_t>> bus_reads_;  // epoch per ID, oldest first
  std::deque<Beat> expected_r_, expected_b_;
  uint64_t live_reads_ = 0;  // accepted and not yet answered by the bus
  bool ar_waiting_ = false;  // an AR was presented and not accepted in the cycle before
  uint64_t bus_ar_shown_ = ~0ull;
  // writes
  std::vector<AxiAx> main_aws_;
  std::vector<WriteBeat> main_ws_;
  size_t bus_aw_index_ = 0, bus_w_index_ = 0;
  uint64_t owed_beats_ = 0;  // W beats still to come for AWs accepted before this cycle
  std::deque<uint64_t> wlast_cycles_;
  std::vector<uint64_t> bus_aw_shown_;  // first cycle on axi_req_o of each bus AW
  std::vector<uint64_t> bus_aw_len_;
  bool bus_aw_waiting_ = false, bus_w_waiting_ = false;
  uint64_t bus_beats_shown_ = 0;
  std::map<uint64_t, uint64_t> page_writes_;                // main AWs per page
  std::map<uint64_t, std::vector<uint64_t>> page_b_;        // bus B cycles per page
  std::vector<uint64_t> bus_aw_page_;
  size_t bus_b_index_ = 0;
  AxiRsp last_rsp_;
  AxiReq last_req_;
};

AxiBoard::Options writes_unmapped() {
  AxiBoard::Options options;
  options.map_writes = false;
  return options;
}

void AxiBoard::clear_epoch() {
  epoch_++;
  expected_r_.clear();
  expected_b_.clear();
  wlast_cycles_.clear();
  owed_beats_ = 0;
  ar_waiting_ = false;
}

// Readies may be 1 only while the port is open: not in R0, not from S+1 to H+1
// and not after a fatal fault.
bool AxiBoard::open(uint64_t cycle, const BlockOut& out) const {
  if (cycle <= h_.release_cycle + 2) return false;
  if (rolling_ && cycle > start_) return false;
  if (cycle <= closed_until_) return false;
  return !out.rst_req;
}

void AxiBoard::sample(uint64_t cycle, const BlockIn& in, const BlockOut& out) {
  const AxiReq& m = in.main_axi;
  const AxiRsp& mr = out.main_axi;
  const AxiReq& bus = out.axi;
  const AxiRsp& br = in.axi_rsp;
  const bool lockstep = h_.mode != MODE_SPLIT;

  // RESET
  // Everything in flight is gone with rst_ni, on both sides of the block.
  if (!in.rst_n) {
    if (!was_reset_) {
      clear_epoch();
      rolling_ = false;
      pending_starts_.clear();
      main_ars_.clear();
      bus_ar_index_ = 0;
      bus_reads_.clear();
      live_reads_ = 0;
      main_aws_.clear();
      main_ws_.clear();
      bus_aw_index_ = bus_w_index_ = bus_b_index_ = 0;
      bus_aw_shown_.clear();
      bus_aw_len_.clear();
      bus_aw_page_.clear();
      bus_beats_shown_ = 0;
      bus_aw_waiting_ = bus_w_waiting_ = false;
      bus_ar_shown_ = ~0ull;
      page_writes_.clear();
      page_b_.clear();
      faults_seen_ = h_.faults.size();
    }
    was_reset_ = true;
    last_rsp_ = AxiRsp{};
    last_req_ = AxiReq{};
    return;
  }
  was_reset_ = false;

  // ROLLBACK WINDOW
  // S is D+2 of a mismatch in rollback mode, and the window ends in H.
  while (faults_seen_ < h_.faults.size() && h_.faults[faults_seen_].diverge_cycle) {
    if (h_.mode == MODE_ROLLBACK) pending_starts_.push_back(h_.faults[faults_seen_].diverge_cycle + 2);
    faults_seen_++;
  }
  while (!pending_starts_.empty() && pending_starts_.front() < cycle) pending_starts_.pop_front();
  bool start_now = false;
  if (!pending_starts_.empty() && pending_starts_.front() == cycle) {
    pending_starts_.pop_front();
    if (!rolling_) {
      rolling_ = true;
      start_now = true;
      start_ = cycle;
      starts.push_back(cycle);
    }
  }
  if (rolling_ && cycle > start_ + QUIESCE && out.main_rst_n && !out.main_ctrl.halt) {
    rolling_ = false;
    halt_falls.push_back(cycle);
    closed_until_ = cycle + 1;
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
  held_ar_cycles += m.ar_valid && !mr.ar_ready;
  const bool settled = cycle > h_.release_cycle + 2;

  // readies of a closed port, and the TCM ready from S+1 to H
  if (cycle >= h_.release_cycle + 2 && lockstep && !open(cycle, out) && (mr.aw_ready || mr.w_ready || mr.ar_ready))
    error(cycle, std::string("ready of a closed port at 1 (") + (mr.aw_ready ? "AW " : "") + (mr.w_ready ? "W " : "") +
                     (mr.ar_ready ? "AR" : "") + ")" + (rolling_ ? ", S+" + num(cycle - start_) : ""));
  if (rolling_ && cycle > start_ && out.main_tcm.ready) error(cycle, "TCM ready at 1 in S+" + num(cycle - start_));
  if (!rolling_ && cycle == closed_until_ && settled && !out.main_tcm.ready && !out.rst_req)
    error(cycle, "TCM ready still 0 in H+1");
  if (lockstep && settled && out.main_ctrl.snap_req && (mr.aw_ready || mr.ar_ready))
    error(cycle, std::string(mr.aw_ready ? "aw_ready" : "ar_ready") + " at 1 with snap_req");

  // w_ready follows the beats still owed by AWs of earlier cycles
  if (settled && lockstep && mr.w_ready != (open(cycle, out) && owed_beats_ > 0))
    error(cycle, "w_ready " + num(mr.w_ready) + " with " + num(owed_beats_) + " beats owed by earlier AWs");
  if (settled && !lockstep && mr.w_ready && owed_beats_ == 0) error(cycle, "w_ready with no AW accepted before");

  // a read is decided in its first cycle at the port while SE_EN is set
  if (settled && lockstep && h_.mode == MODE_ROLLBACK && o_.se_enabled && mr.ar_ready && !ar_waiting_)
    error(cycle, "ar_ready at 1 with no AR waiting since the cycle before, while SE_EN is set");
  ar_waiting_ = m.ar_valid && !mr.ar_ready;

  // Handshakes in S are discarded, and the rest of the rollback window takes nothing
  if (rolling_) {
    if (cycle == start_) taken_in_start += aw || w || ar || tcm;
    if (cycle > start_ && (aw || w || ar || tcm)) error(cycle, "request accepted from the main in S+" + num(cycle - start_));
    // only a response shown in S and not yet taken may still be shown, up to the half reset
    const bool b_held = last_rsp_.b_valid && !last_req_.b_ready;
    const bool r_held = last_rsp_.r_valid && !last_req_.r_ready;
    if (cycle > start_ && ((mr.b_valid && !b_held) || (mr.r_valid && !r_held)))
      error(cycle, std::string(mr.b_valid && !b_held ? "B" : "R") + " newly shown to the main in S+" +
                       num(cycle - start_));
    if (!out.main_rst_n && (mr.b_valid || mr.r_valid))
      error(cycle, std::string(mr.b_valid ? "B" : "R") + " shown to the main in reset in S+" + num(cycle - start_));
  }

  // Valid and payload hold until the handshake or the main's reset
  if (out.main_rst_n) {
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

  // SYSTEM MASTER
  bus_aw_stall += bus.aw_valid && !br.aw_ready;
  bus_w_stall += bus.w_valid && !br.w_ready;
  bus_ar_stall += bus.ar_valid && !br.ar_ready;
  bus_b_wait += bus_aw > bus_b && !br.b_valid;
  bus_r_wait += bus_ar > bus_r_last && !br.r_valid;
  if (lockstep && settled && !bus.b_ready) error(cycle, "axi_req_o.b_ready is 0 out of reset in a lockstep mode");

  // The first W beat of a write is shown in the cycle after its AW at the earliest
  if (bus.aw_valid && !bus_aw_waiting_) {
    bus_aw_shown_.push_back(cycle);
    bus_aw_len_.push_back(bus.aw.len);
    bus_aw_page_.push_back(bus.aw.addr >> 12);
  }
  bus_aw_waiting_ = bus.aw_valid && !br.aw_ready;
  if (bus.w_valid && !bus_w_waiting_) {
    // index of the write whose beat this is
    uint64_t beats = 0;
    size_t k = 0;
    while (k < bus_aw_len_.size() && beats + bus_aw_len_[k] + 1 <= bus_beats_shown_) beats += bus_aw_len_[k++] + 1;
    if (k >= bus_aw_shown_.size()) error(cycle, "W beat on axi_req_o before its AW");
    else if (beats == bus_beats_shown_ && bus_aw_shown_[k] >= cycle)
      error(cycle, "first W beat on axi_req_o in the cycle of its AW");
    bus_beats_shown_++;
  }
  bus_w_waiting_ = bus.w_valid && !br.w_ready;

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
    if (!lockstep) expected_b_.push_back({br.b_id, 0, br.b_resp, true, cycle});
    if (bus_b_index_ < bus_aw_page_.size()) page_b_[bus_aw_page_[bus_b_index_]].push_back(cycle);
    bus_b_index_++;
  }
  if (bus.ar_valid && bus_ar_shown_ == ~0ull) bus_ar_shown_ = cycle;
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
        if (bus_ar_shown_ < read.cycle + 2)
          error(cycle, "AR shown on axi_req_o " + num(bus_ar_shown_ - read.cycle) + " cycles after its acceptance");
        bus_reads_[bus.ar.id].push_back(read.epoch);
      }
    }
    bus_ar_shown_ = ~0ull;
  }
  if (br.r_valid && bus.r_ready) {
    bus_r++;
    bus_r_last += br.r_last;
    if (br.r_last && live_reads_ > 0) live_reads_--;
    if (o_.map_reads) {
      std::deque<uint64_t>& queue = bus_reads_[br.r_id];
      if (queue.empty()) {
        error(cycle, "R on the bus with ID " + num(br.r_id) + " and no read of that ID");
      } else {
        uint64_t epoch = queue.front();
        if (br.r_last) queue.pop_front();
        if (epoch == epoch_ && !rolling_) expected_r_.push_back({br.r_id, br.r_data, br.r_resp, br.r_last, cycle});
        else discarded++;
      }
    }
  }

  // B to the main: the buffer's own OKAY, from the cycle after WLAST (lockstep)
  if (b && lockstep) {
    if (mr.b_resp != 0) error(cycle, "B to the main is not OKAY (resp " + num(mr.b_resp) + ")");
    if (wlast_cycles_.empty()) error(cycle, "B to the main before any WLAST");
    else if (wlast_cycles_.front() >= cycle) error(cycle, "B to the main in the cycle of its WLAST");
    if (!wlast_cycles_.empty()) wlast_cycles_.pop_front();
  }
  if (b && !lockstep) {
    if (expected_b_.empty()) {
      error(cycle, "B to the main with no B from the bus");
    } else {
      const Beat& e = expected_b_.front();
      if (e.id != mr.b_id || e.resp != mr.b_resp) error(cycle, "B to the main is not the bus B");
      if (e.cycle + 2 > cycle) error(cycle, "B to the main " + num(cycle - e.cycle) + " cycles after the bus B");
      expected_b_.pop_front();
    }
  }

  // R to the main: a bus beat of a read accepted since the last rollback start,
  // one cycle after the bus at the earliest
  if (r && o_.map_reads) {
    if (expected_r_.empty()) {
      error(cycle, "R to the main (ID " + num(mr.r_id) + ", data " + hex(mr.r_data) +
                       ") that no read accepted since the last rollback start was answered with on the bus");
    } else {
      const Beat& e = expected_r_.front();
      if (e.id != mr.r_id || e.data != mr.r_data || e.resp != mr.r_resp || e.last != mr.r_last)
        error(cycle, "R to the main (ID " + num(mr.r_id) + ", data " + hex(mr.r_data) + ") is not the bus beat (ID " +
                         num(e.id) + ", data " + hex(e.data) + ")");
      if (e.cycle >= cycle) error(cycle, "R to the main in the cycle of its bus beat");
      expected_r_.pop_front();
    }
  }

  // requests accepted outside S
  if (!(rolling_ && cycle == start_)) {
    if (aw) {
      main_aws_.push_back(m.aw);
      owed_beats_ += m.aw.len + 1;
      page_writes_[m.aw.addr >> 12]++;
    }
    if (w) {
      main_ws_.push_back({m.w_data, m.w_strb, m.w_last});
      if (owed_beats_ > 0) owed_beats_--;
      if (m.w_last) wlast_cycles_.push_back(cycle);
    }
    if (ar) {
      main_ars_.push_back({epoch_, cycle, m.ar});
      live_reads_++;
      if (live_reads_ > uint64_t(MAX_READS)) error(cycle, num(live_reads_) + " reads outstanding");
      // page rule, in runs whose bus B can be mapped to the main's writes
      if (o_.map_writes && lockstep) {
        uint64_t page = m.ar.addr >> 12;
        auto it = page_writes_.find(page);
        if (it != page_writes_.end()) {
          page_hits++;
          const std::vector<uint64_t>& bs = page_b_[page];
          if (bs.size() < it->second)
            error(cycle, "read of page " + hex(page) + " accepted while " + num(it->second - bs.size()) +
                             " writes hold it");
          else if (!bs.empty() && bs.back() + PAGE_AFTER_B > cycle)
            error(cycle, "read of page " + hex(page) + " accepted " + num(cycle - bs.back()) +
                             " cycles after the last bus B of the page");
        }
      }
    }
  }
  if (start_now) clear_epoch();

}

// TCM PORT SCOREBOARD
// Every load and store the main's port accepts, against the macro model and the
// macro port table. The read port carries exactly the accepted request. A store
// accepted in t writes its own data and strobes in t+1, and a load accepted in t
// returns in t+1 the doubleword as every earlier store left it. Outside those
// writes only a replay writes, with every strobe set. A handshake in the
// rollback start S is read on the macro and then discarded, so S+1 has neither
// its write nor its rvalid.
class TcmBoard : public Board {
 public:
  explicit TcmBoard(Harness& h) : h_(h) {}
  void sample(uint64_t cycle, const BlockIn& in, const BlockOut& out, bool rolling, bool in_start);
  uint64_t stores = 0, loads = 0, replay_writes = 0;
  uint64_t discarded_loads = 0, discarded_stores = 0;  // handshakes in S
  // requests right after a store to the same doubleword: store or load, next cycle or one apart
  uint64_t store_store[2] = {0, 0}, store_load[2] = {0, 0};
  std::map<uint64_t, uint64_t> strobes;  // store strobe patterns seen

 private:
  struct Pending {
    bool store = false;
    bool discarded = false;
    uint64_t addr = 0, data = 0, strb = 0, before = 0;
    uint64_t cycle = 0;
  };
  Harness& h_;
  std::deque<Pending> due_;
  uint64_t last_store_addr_[2] = {~0ull, ~0ull};
  uint64_t last_store_cycle_[2] = {0, 0};
};

void TcmBoard::sample(uint64_t cycle, const BlockIn& in, const BlockOut& out, bool rolling, bool in_start) {
  if (!in.rst_n) {
    due_.clear();
    return;
  }
  const TcmMemReq& mem = out.tcm_mem;
  const TcmReq& q = in.main_tcm;
  const bool accepted = q.valid && out.main_tcm.ready;

  // OUTCOMES OF THE PREVIOUS CYCLE'S REQUEST
  bool store_write = false;
  while (!due_.empty()) {
    const Pending p = due_.front();
    due_.pop_front();
    if (p.cycle + 1 != cycle) continue;
    if (p.discarded) {
      if (mem.we)
        error(cycle, std::string(p.store ? "store" : "load") + " to " + hex(p.addr) +
                         " discarded in S, and the macro is written in S+1 (addr " + hex(mem.waddr) + " data " +
                         hex(mem.wdata) + " strobes " + hex(mem.wstrb) + ")");
      if (out.main_tcm.rvalid)
        error(cycle, std::string(p.store ? "store" : "load") + " to " + hex(p.addr) + " discarded in S, and rvalid is 1 in S+1");
      store_write = mem.we;  // reported above, not again as a stray write
      continue;
    }
    if (p.store) {
      store_write = true;
      if (!mem.we || mem.waddr != p.addr || mem.wdata != p.data || mem.wstrb != p.strb) {
        error(cycle, "store to " + hex(p.addr) + " (data " + hex(p.data) + ", strobes " + hex(p.strb) +
                         ") accepted in the cycle before is written as we " + num(mem.we) + " addr " + hex(mem.waddr) +
                         " data " + hex(mem.wdata) + " strobes " + hex(mem.wstrb));
        continue;
      }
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
  if (mem.we && !store_write) {
    replay_writes++;
    if (!rolling || mem.wstrb != 0xff) error(cycle, "TCM write with no store in the cycle before, outside a replay");
  }

  // READ PORT
  if (mem.re != accepted || (accepted && mem.raddr != q.addr))
    error(cycle, "read port re " + num(mem.re) + " addr " + hex(mem.raddr) + ", the accepted request is " +
                     (accepted ? hex(q.addr) : std::string("none")));
  if (!accepted) return;

  // REQUEST OF THIS CYCLE
  Pending p;
  p.store = q.write;
  p.addr = q.addr;
  p.data = q.wdata;
  p.strb = q.strb;
  p.cycle = cycle;
  p.discarded = in_start;
  if (in_start) {
    (q.write ? discarded_stores : discarded_loads)++;
    due_.push_back(p);
    return;
  }
  // the macro model already holds every write up to this cycle
  p.before = h_.tcm.mem[q.addr & 0x7fff];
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
  h.tcm.undefined_collisions = true;
  h.cycle_hook = [axi, tcm](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    if (axi) axi->sample(cycle, in, out);
    if (tcm) tcm->sample(cycle, in, out, axi && axi->after_start(cycle), axi && axi->in_start(cycle));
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
  if (!c.expect(h.ok(), h.load_error())) return c.result;
  Traffic traffic;
  traffic.b_low = 40;
  traffic.r_low = 40;
  set_traffic(h, traffic);
  AxiBoard axi(h, AxiBoard::Options{});
  TcmBoard tcm(h);
  hook(h, &axi, &tcm);

  reset_block(h);
  if (mode != MODE_SPLIT) h.write_reg(reg::CKPT_TIMER, 600);
  if (mode != MODE_FAIL_SILENT) c.expect(h.set_mode(mode), std::string(mode_name(mode)) + " mode entered");
  size_t split_start = h.commits.empty() ? 0 : h.model->writes_before(h.commits.back().index).size();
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
    // the checker's own bus sees the program's writes from the mode-change snapshot on
    std::vector<DeviceWrite> all = h.model->writes_before(h.main_log.insns.size());
    size_t k = split_start;
    int wrong = 0;
    for (size_t i = 0; i < h.chk_device->writes.size() && wrong < 3; i++, k++) {
      const DeviceWrite& a = h.chk_device->writes[i];
      bool same = k < all.size() && a.addr == all[k].addr && a.strb == all[k].strb &&
                  (a.data & byte_mask(a.strb)) == (all[k].data & byte_mask(a.strb));
      if (!same) {
        wrong++;
        c.expect(false, "checker device write " + num(i) + " is " + hex(a.addr) + "/" + hex(a.strb) + "/" + hex(a.data) +
                            ", expected program write " + num(k));
      }
    }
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
  run.axi = std::make_unique<AxiBoard>(h, writes_unmapped());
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
  uint64_t taken_in_start = 0;
  for (int kind = 0; kind < OFFERS; kind++) {
    const std::string name = OFFER_NAMES[kind];
    // DRY RUN
    uint64_t x = 0;
    {
      SweepRun dry = sweep_setup(options);
      if (!c.expect(dry.h->ok(), dry.h->load_error())) return c.result;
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
      bool released = h.run_until(5000, [&] { return !axi.halt_falls.empty() && h.restore_cycles.size() > restores; });
      c.expect(released, run_name + ": rollback not released");
      c.expect(axi.starts.size() == 1 && axi.starts[0] == d + 2, run_name + ": rollback start not at D+2");
      h.run(3000);
      size_t due = drain(h, 4000);
      c.expect(h.device->writes.size() >= due,
               run_name + ": device saw " + num(h.device->writes.size()) + " writes, committed intervals hold " + num(due));
      std::printf("  %s: offered at S %d (AW %d W %d AR %d), %" PRIu64 " reads on the bus, %" PRIu64
                  " handshakes in S, %" PRIu64 " responses discarded\n",
                  run_name.c_str(), offered_at_s, at_s.aw_valid, at_s.w_valid, at_s.ar_valid, reads_at_s,
                  axi.taken_in_start, axi.discarded);
      taken_in_start += axi.taken_in_start;
      c.expect(!h.rst_req(), run_name + ": no escalation");
      c.take(axi.errors, run_name + ": ");
      c.take(run.tcm->errors, run_name + ": ");
      c.take(h.errors, run_name + ": ");
    }
  }
  c.expect(with_reads >= 5, num(uint64_t(with_reads)) + " of the 9 AR runs had reads outstanding on the bus at S (stimulus)");
  c.result.detail = num(uint64_t(runs)) + " rollback starts, " + num(uint64_t(with_reads)) + " with reads on the bus, " +
                    num(taken_in_start) + " handshakes in S";
  return c.result;
}

// LOADS AND STORES AFTER STORES TO ONE DOUBLEWORD
// Checkpoints come every few hundred cycles, so each snapshot falls inside a
// run of same-doubleword requests, and rollbacks return to them.
PortsResult ports_same_doubleword(const HarnessOptions& options) {
  Check c;
  Harness h(options);
  if (!c.expect(h.ok(), h.load_error())) return c.result;
  AxiBoard axi(h, AxiBoard::Options{});
  TcmBoard tcm(h);
  hook(h, &axi, &tcm);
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
  c.take(axi.errors);
  c.take(tcm.errors);
  c.take(h.errors);
  c.result.detail = num(uint64_t(rollbacks)) + " rollbacks, " + num(tcm.stores) + " stores, " +
                    num(tcm.discarded_loads + tcm.discarded_stores) + " TCM handshakes discarded in S";
  return c.result;
}

// UNDO-LOGGING STALL ON THE SAME-DOUBLEWORD STREAM
namespace {

uint64_t cycles_to_retire(Harness& h, Mode mode, uint64_t count) {
  reset_block(h);
  h.write_reg(reg::CKPT_TIMER, 0);
  if (mode != MODE_FAIL_SILENT) h.set_mode(mode);
  wait_running(h);
  return retire_cycles(h, count);
}

}  // namespace

PortsResult ports_stall(const HarnessOptions& options) {
  Check c;
  const uint64_t count = 30000;
  Harness split(options);
  Harness rollback(options);
  if (!c.expect(split.ok(), split.load_error())) return c.result;
  AxiBoard split_axi(split, AxiBoard::Options{}), rollback_axi(rollback, AxiBoard::Options{});
  TcmBoard split_tcm(split), rollback_tcm(rollback);
  hook(split, &split_axi, &split_tcm);
  hook(rollback, &rollback_axi, &rollback_tcm);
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
  c.take(split_axi.errors, "split: ");
  c.take(rollback_axi.errors, "rollback: ");
  c.take(split_tcm.errors, "split: ");
  c.take(rollback_tcm.errors, "rollback: ");
  c.take(split.errors, "split: ");
  c.take(rollback.errors, "rollback: ");
  return c.result;
}

// REGISTERS
// The expected value of every register comes from the specification's map and
// the C header (offsets, masks and reset values), kept in a register model
// that follows the writes and the events the test makes.
namespace {

struct RegisterField {
  uint32_t addr;
  std::string name;
  uint32_t mask;   // bits that hold a value
  uint32_t reset;
  bool keyed;      // configuration, written only while open
};

std::vector<RegisterField> writable_registers() {
  const uint32_t can_bt = FLM_CAN_BT_BRP_MASK | FLM_CAN_BT_PROP_MASK | FLM_CAN_BT_PHASE1_MASK |
                          FLM_CAN_BT_PHASE2_MASK | FLM_CAN_BT_SJW_MASK;
  std::vector<RegisterField> regs = {
      {FLM_REG_CKPT_TIMER, "CKPT_TIMER", 0xffffffffu, 0, true},
      {FLM_REG_FTTI, "FTTI", 0xffffffffu, FLM_FTTI_RESET, true},
      {FLM_REG_RB_LIMIT, "RB_LIMIT", 0xffu, FLM_RB_LIMIT_RESET, true},
      {FLM_REG_ENTRY_TIMEOUT, "ENTRY_TIMEOUT", 0xffffffffu, FLM_ENTRY_TIMEOUT_RESET, true},
      {FLM_REG_SE_EN, "SE_EN", (1u << FLM_SE_WINDOWS) - 1, 0, true},
      {FLM_REG_CAN_WIN, "CAN_WIN", FLM_CAN_WIN_BASE_MASK | FLM_CAN_WIN_EN, 0, true},
      {FLM_REG_IRQ_ENABLE, "IRQ_ENABLE", FLM_IRQ_ALL, 0, false},
  };
  for (uint32_t w = 0; w < FLM_SE_WINDOWS; w++) {
    regs.push_back({FLM_REG_SE_BASE(w), "SE_BASE" + std::to_string(w), 0xffffffffu, 0, true});
    regs.push_back({FLM_REG_SE_MASK(w), "SE_MASK" + std::to_string(w), 0xffffffffu, 0, true});
  }
  for (uint32_t ch = 0; ch < FLM_CAN_CHANNELS; ch++)
    regs.push_back({FLM_REG_CAN_BT(ch), "CAN_BT" + std::to_string(ch), can_bt, FLM_CAN_BT_RESET, true});
  for (uint32_t ch = 0; ch < FLM_CAN_CHANNELS; ch++)
    regs.push_back({FLM_REG_CAN_DBT(ch), "CAN_DBT" + std::to_string(ch), can_bt, FLM_CAN_DBT_RESET, true});
  return regs;
}

// Registers that only the block changes, and the counters
const uint32_t READ_ONLY[] = {FLM_REG_ID, FLM_REG_STATUS, FLM_REG_SLOT0_SEQ, FLM_REG_SLOT1_SEQ, FLM_REG_FAULT_CAUSE};
const uint32_t COUNTERS[] = {FLM_REG_CNT_MISMATCH, FLM_REG_CNT_ROLLBACK, FLM_REG_CNT_TORN, FLM_REG_CNT_CORRECTED,
                             FLM_REG_CNT_COMMIT};
const uint32_t UNMAPPED[] = {0x048, 0x04C, 0x068, 0x06C, 0x09C, 0x100, 0x7fc, 0xffc};

class RegisterModel {
 public:
  RegisterModel() {
    for (const RegisterField& f : writable_registers()) fields_[f.addr] = f;
    reset();
  }
  void reset() {
    for (auto& [addr, f] : fields_) value_[addr] = f.reset;
    open_ = locked_ = false;
  }
  bool known(uint32_t addr) const { return fields_.count(addr) != 0; }
  const RegisterField& field(uint32_t addr) const { return fields_.at(addr); }
  uint32_t value(uint32_t addr) const { return value_.at(addr); }
  // returns the PSLVERR the write must show
  bool write(uint32_t addr, uint32_t data, uint32_t strb) {
    uint32_t lanes = 0;
    for (int b = 0; b < 4; b++)
      if ((strb >> b) & 1) lanes |= 0xffu << (8 * b);
    if (addr == FLM_REG_KEY) {
      if (locked_) return true;
      uint32_t key = data & lanes;
      open_ = key == FLM_KEY_OPEN;
      if (key == FLM_KEY_LOCK) {
        locked_ = true;
        open_ = false;
      }
      return false;
    }
    auto it = fields_.find(addr);
    if (it == fields_.end()) return true;
    if (it->second.keyed && (!open_ || locked_)) return true;
    uint32_t& v = value_[addr];
    v = (v & ~lanes) | (data & lanes & it->second.mask);
    return false;
  }
  uint32_t key() const { return (locked_ ? FLM_KEY_IS_LOCKED : 0) | (open_ ? FLM_KEY_IS_OPEN : 0); }
  bool open() const { return open_; }
  bool locked() const { return locked_; }

 private:
  std::map<uint32_t, RegisterField> fields_;
  std::map<uint32_t, uint32_t> value_;
  bool open_ = false, locked_ = false;
};

struct Access {
  uint32_t data = 0;
  bool slverr = false;
};

Access apb_read(Harness& h, uint32_t addr) {
  Access a;
  h.apb(false, addr, 0, a.data, a.slverr);
  return a;
}

bool apb_write(Harness& h, uint32_t addr, uint32_t data, uint32_t strb = 0xf) {
  uint32_t rdata = 0;
  bool slverr = false;
  h.apb(true, addr, data, rdata, slverr, 50, strb);
  return slverr;
}

}  // namespace

PortsResult ports_registers(const HarnessOptions& options) {
  Check c;
  Harness h(options);
  if (!c.expect(h.ok(), h.load_error())) return c.result;
  AxiBoard axi(h, writes_unmapped());
  TcmBoard tcm(h);
  hook(h, &axi, &tcm);
  // A rollback that starts after the main's snap_ack counts the target slot
  // once as torn, and a snap_ack in the start cycle S is discarded. A commit in
  // S or later stands, and its header word 1 is in the RAM by the half resets.
  SlotModel slots;
  slots.reset();
  uint32_t torn_expected = 0;
  size_t commits_seen = h.commits.size(), starts_seen = 0, commits_at_start = 0;
  bool check_due = false, acked = false, abandoned = false;
  std::function<void(uint64_t, const BlockIn&, const BlockOut&)> boards = h.cycle_hook;
  h.cycle_hook = [&](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    boards(cycle, in, out);
    bool start = axi.starts.size() != starts_seen;
    if (start) {
      starts_seen = axi.starts.size();
      check_due = true;
      abandoned = acked;
      commits_at_start = commits_seen;
    }
    if (in.main_stat.snap_ack && out.main_ctrl.snap_req && !start) {
      slots.snap();
      acked = true;
    }
    if (in.main_stat.ckpt_valid && out.main_ctrl.ckpt_ready) slots.word(in.main_stat.ckpt_data);
    if (h.commits.size() != commits_seen) {
      commits_seen = h.commits.size();
      slots.commit(h.commits.back().slot);
      acked = false;
    }
    if (check_due && !out.main_rst_n) {
      check_due = false;
      if (abandoned && commits_seen == commits_at_start) torn_expected++;
      slots.rollback();
      acked = false;
    }
  };
  RegisterModel model;
  reset_block(h);
  slots.reset();
  commits_seen = h.commits.size();
  h.run(250);  // past the slot check, which ends by R0+240

  // RESET VALUES
  Access id = apb_read(h, FLM_REG_ID);
  c.expect(id.data == FLM_ID_VALUE && FLM_ID_MAJOR(id.data) == 1 && FLM_ID_MINOR(id.data) == 2 && !id.slverr,
           "ID reads " + hex(id.data));
  for (const RegisterField& f : writable_registers()) {
    Access a = apb_read(h, f.addr);
    c.expect(a.data == f.reset && !a.slverr, f.name + " reset value " + hex(a.data) + ", expected " + hex(f.reset));
  }
  c.expect(apb_read(h, FLM_REG_KEY).data == 0, "KEY reads 0 after reset");
  c.expect(apb_read(h, FLM_REG_MODE).data == FLM_MODE_FAIL_SILENT, "MODE reads fail-silent, no change pending");
  c.expect(apb_read(h, FLM_REG_CKPT_REQ).data == 0, "CKPT_REQ reads 0");
  c.expect(apb_read(h, FLM_REG_FAULT_CAUSE).data == FLM_CAUSE_NONE, "FAULT_CAUSE reads CAUSE_NONE");
  uint32_t status = apb_read(h, FLM_REG_STATUS).data;
  int valid = int((status & FLM_STATUS_SLOT0_VALID) != 0) + int((status & FLM_STATUS_SLOT1_VALID) != 0);
  uint32_t torn = apb_read(h, FLM_REG_CNT_TORN).data;
  c.expect((status & (FLM_STATUS_MODE_MASK | FLM_STATUS_RB_ACTIVE | FLM_STATUS_FATAL | FLM_STATUS_MODE_PENDING |
                      FLM_STATUS_CONFIG_OPEN | FLM_STATUS_CONFIG_LOCKED)) == 0,
           "STATUS after reset " + hex(status));
  c.expect(torn == uint32_t(2 - valid), "CNT_TORN " + num(torn) + " with " + num(uint64_t(valid)) + " valid slots");
  for (int s = 0; s < 2; s++) {
    bool slot_valid = status & (s ? FLM_STATUS_SLOT1_VALID : FLM_STATUS_SLOT0_VALID);
    uint32_t seq = apb_read(h, s ? FLM_REG_SLOT1_SEQ : FLM_REG_SLOT0_SEQ).data;
    c.expect(slot_valid || seq == 0, "SLOT" + num(uint64_t(s)) + "_SEQ of an invalid slot reads " + hex(seq));
  }
  for (uint32_t addr : {FLM_REG_CNT_MISMATCH, FLM_REG_CNT_ROLLBACK, FLM_REG_CNT_COMMIT})
    c.expect(apb_read(h, addr).data == 0, "counter " + hex(addr) + " is 0 after reset");
  uint32_t irq_status = apb_read(h, FLM_REG_IRQ_STATUS).data;
  c.expect((irq_status & ~(FLM_IRQ_TORN | FLM_IRQ_CORRECTED)) == 0 && ((irq_status & FLM_IRQ_TORN) != 0) == (torn != 0),
           "IRQ_STATUS after reset " + hex(irq_status));
  for (uint32_t addr : UNMAPPED) {
    Access a = apb_read(h, addr);
    c.expect(a.data == 0 && a.slverr, "unmapped offset " + hex(addr) + " reads " + hex(a.data) + " slverr " +
                                          num(a.slverr));
  }

  // CLOSED CONFIGURATION
  for (const RegisterField& f : writable_registers()) {
    bool err = apb_write(h, f.addr, 0x12345678u);
    c.expect(err == model.write(f.addr, 0x12345678u, 0xf), f.name + " write while closed: PSLVERR " + num(err));
    c.expect(apb_read(h, f.addr).data == model.value(f.addr), f.name + " after a write while closed");
  }
  c.expect((apb_read(h, FLM_REG_IRQ_STATUS).data & FLM_IRQ_LOCKED_WR) != 0, "IRQ_LOCKED_WR after a refused write");

  // EVERY REGISTER READ RIGHT AFTER A WRITE
  c.expect(!apb_write(h, FLM_REG_KEY, FLM_KEY_OPEN) && !model.write(FLM_REG_KEY, FLM_KEY_OPEN, 0xf), "KEY_OPEN");
  c.expect(apb_read(h, FLM_REG_KEY).data == model.key(), "KEY reads open");
  c.expect((apb_read(h, FLM_REG_STATUS).data & (FLM_STATUS_CONFIG_OPEN | FLM_STATUS_CONFIG_LOCKED)) ==
               FLM_STATUS_CONFIG_OPEN,
           "STATUS shows configuration open");
  const uint32_t patterns[] = {0xa5c35a3cu, 0x5a3ca5c3u, 0xffffffffu, 0u};
  for (const RegisterField& f : writable_registers()) {
    for (uint32_t pattern : patterns) {
      uint32_t data = pattern ^ (f.addr * 0x01010101u);
      bool err = apb_write(h, f.addr, data);
      c.expect(err == model.write(f.addr, data, 0xf), f.name + " write of " + hex(data) + ": PSLVERR " + num(err));
      Access a = apb_read(h, f.addr);
      c.expect(a.data == model.value(f.addr) && !a.slverr,
               f.name + " reads " + hex(a.data) + " after writing " + hex(data) + ", expected " + hex(model.value(f.addr)));
    }
    // one byte lane at a time
    for (uint32_t strb = 1; strb < 16; strb <<= 1) {
      bool err = apb_write(h, f.addr, 0xffffffffu, strb);
      c.expect(err == model.write(f.addr, 0xffffffffu, strb), f.name + " byte write: PSLVERR " + num(err));
      Access a = apb_read(h, f.addr);
      c.expect(a.data == model.value(f.addr), f.name + " reads " + hex(a.data) + " after a write with strobes " +
                                                   hex(strb) + ", expected " + hex(model.value(f.addr)));
    }
    bool err = apb_write(h, f.addr, f.reset);
    model.write(f.addr, f.reset, 0xf);
    c.expect(!err && apb_read(h, f.addr).data == f.reset, f.name + " back to its reset value");
  }
  c.expect(!apb_write(h, FLM_REG_CKPT_REQ, 0) && apb_read(h, FLM_REG_CKPT_REQ).data == 0, "CKPT_REQ reads 0");
  for (uint32_t addr : READ_ONLY) {
    uint32_t before = apb_read(h, addr).data;
    c.expect(apb_write(h, addr, ~before), "write to read-only " + hex(addr) + " gives PSLVERR");
    c.expect(apb_read(h, addr).data == before, "read-only " + hex(addr) + " unchanged by a write");
  }
  for (uint32_t addr : UNMAPPED) c.expect(apb_write(h, addr, 1), "write to unmapped " + hex(addr) + " gives PSLVERR");
  for (uint32_t addr : COUNTERS) {
    c.expect(!apb_write(h, addr, 0xffffffffu), "counter write accepted");
    c.expect(apb_read(h, addr).data == 0, "counter " + hex(addr) + " cleared by a write");
  }
  apb_write(h, FLM_REG_IRQ_STATUS, FLM_IRQ_ALL);
  c.expect(apb_read(h, FLM_REG_IRQ_STATUS).data == 0, "IRQ_STATUS cleared by W1C");

  // COUNTERS WHILE THEY MOVE
  // Rollback mode, checkpoints on request only, so every commit is counted by
  // the test.
  size_t commits_before = h.commits.size();
  c.expect(h.set_mode(MODE_ROLLBACK), "rollback mode entered");
  model.write(FLM_REG_KEY, FLM_KEY_OPEN, 0xf);
  c.expect(wait_running(h), "main half runs");
  for (int i = 0; i < 3; i++) {
    size_t n = h.commits.size();
    apb_write(h, FLM_REG_CKPT_REQ, FLM_CKPT_REQ_SW);
    c.expect(h.run_until(3000, [&] { return h.commits.size() > n; }), "software checkpoint " + num(uint64_t(i)));
    h.run(20);
  }
  uint64_t commits = h.commits.size() - commits_before;
  uint32_t count = apb_read(h, FLM_REG_CNT_COMMIT).data;
  c.expect(count == commits, "CNT_COMMIT " + num(count) + " after " + num(commits) + " commits");
  status = apb_read(h, FLM_REG_STATUS).data;
  if (!h.commits.empty()) {
    const CommitRecord& last = h.commits.back();
    c.expect(((status & FLM_STATUS_NEWEST_SLOT) != 0) == (last.slot == 1), "STATUS newest slot");
    c.expect((status & (last.slot ? FLM_STATUS_SLOT1_VALID : FLM_STATUS_SLOT0_VALID)) != 0, "STATUS newest slot valid");
    uint32_t seq = apb_read(h, last.slot ? FLM_REG_SLOT1_SEQ : FLM_REG_SLOT0_SEQ).data;
    c.expect(seq == last.seq, "SLOT" + num(uint64_t(last.slot)) + "_SEQ " + hex(seq) + ", committed " + hex(last.seq));
  }
  c.expect((status & FLM_STATUS_MODE_MASK) == FLM_MODE_ROLLBACK, "STATUS mode");
  uint32_t irq = apb_read(h, FLM_REG_IRQ_STATUS).data;
  c.expect((irq & (FLM_IRQ_COMMIT | FLM_IRQ_MODE_DONE)) == (FLM_IRQ_COMMIT | FLM_IRQ_MODE_DONE),
           "IRQ_STATUS " + hex(irq) + " shows the commits and the mode change");
  apb_write(h, FLM_REG_IRQ_STATUS, FLM_IRQ_ALL);
  apb_write(h, FLM_REG_IRQ_ENABLE, FLM_IRQ_RECOVERABLE);
  model.write(FLM_REG_IRQ_ENABLE, FLM_IRQ_RECOVERABLE, 0xf);

  // Mismatches: reads of IRQ_STATUS with their setup phases from S-1 to S+4, in
  // two rounds shifted by one cycle. An event seen in E = S is returned by a
  // read whose setup phase is in E+1 or later, and irq_o rises in E+2. The
  // counters count the event at the end of E+1 at the earliest, so reads set up
  // in E or E+1 still return the old count.
  uint32_t mismatches = 0, rollbacks = 0;
  for (int round = 0; round < 2; round++) {
    const std::string name = "round " + num(uint64_t(round));
    h.run(400);
    uint64_t p = h.cycle();
    h.plan_fault({p, false, S_RETIRE});
    const uint64_t s = p + 2;
    h.run_until(10, [&] { return h.cycle() == s - 1 + uint64_t(round); });
    for (int k = 0; k < 3; k++) {
      uint64_t setup = h.cycle();
      Access a = apb_read(h, FLM_REG_IRQ_STATUS);
      bool want = setup >= s + 1;
      c.expect(((a.data & FLM_IRQ_RECOVERABLE) != 0) == want,
               name + ": IRQ_STATUS read with setup phase in S" + (setup >= s ? "+" + num(setup - s) : "-1") +
                   " returned " + hex(a.data));
    }
    uint64_t cnt_setup = h.cycle();
    Access cnt = apb_read(h, FLM_REG_CNT_MISMATCH);
    if (cnt_setup <= s + 1)
      c.expect(cnt.data == mismatches, name + ": CNT_MISMATCH read with setup phase in S+" + num(cnt_setup - s) +
                                           " returned " + num(cnt.data) + ", the event is added after E+1");
    bool irq_edge = false;
    for (uint64_t rise : h.irq_rises) irq_edge |= rise == s + 2;
    c.expect(irq_edge, name + ": irq_o does not rise in E+2");
    h.run_until(100, [&] { return h.cycle() >= s + 20; });
    c.expect((apb_read(h, FLM_REG_STATUS).data & FLM_STATUS_RB_ACTIVE) != 0, name + ": STATUS shows the rollback");
    size_t restores = h.restore_cycles.size();
    c.expect(h.run_until(5000, [&] { return h.restore_cycles.size() > restores; }), name + ": rollback restored");
    h.run(100);
    mismatches++;
    rollbacks++;
    c.expect(apb_read(h, FLM_REG_CNT_MISMATCH).data == mismatches, name + ": CNT_MISMATCH after the rollback");
    c.expect(apb_read(h, FLM_REG_CNT_ROLLBACK).data == rollbacks, name + ": CNT_ROLLBACK after the rollback");
    irq = apb_read(h, FLM_REG_IRQ_STATUS).data;
    c.expect((irq & (FLM_IRQ_RECOVERABLE | FLM_IRQ_RB_DONE)) == (FLM_IRQ_RECOVERABLE | FLM_IRQ_RB_DONE),
             name + ": IRQ_STATUS " + hex(irq) + " after the rollback");
    status = apb_read(h, FLM_REG_STATUS).data;
    c.expect((status & (FLM_STATUS_RB_ACTIVE | FLM_STATUS_FATAL)) == 0, name + ": STATUS " + hex(status) + " after the release");

    // W1C of IRQ_RECOVERABLE with its access phase in C: irq_o falls in C+2
    c.expect(h.irq(), name + ": irq_o set before the clear");
    apb_write(h, FLM_REG_IRQ_STATUS, FLM_IRQ_RECOVERABLE);
    const uint64_t access = h.cycle() - 1;
    h.step();
    bool high_c1 = h.irq();
    h.step();
    bool high_c2 = h.irq();
    c.expect(high_c1 && !high_c2, name + ": irq_o after a W1C in C is " + num(high_c1) + " in C+1 and " +
                                      num(high_c2) + " in C+2, expected 1 and 0 (C = " + num(access) + ")");
    // IRQ_ENABLE write with its access phase in C: irq_o rises in C+2
    apb_write(h, FLM_REG_IRQ_ENABLE, FLM_IRQ_RECOVERABLE | FLM_IRQ_RB_DONE);
    h.step();
    high_c1 = h.irq();
    h.step();
    high_c2 = h.irq();
    c.expect(!high_c1 && high_c2, name + ": irq_o after an IRQ_ENABLE write in C is " + num(high_c1) + " in C+1 and " +
                                      num(high_c2) + " in C+2, expected 0 and 1");
    apb_write(h, FLM_REG_IRQ_ENABLE, FLM_IRQ_RECOVERABLE);
    apb_write(h, FLM_REG_IRQ_STATUS, FLM_IRQ_ALL);
  }

  // CORRECTED SLOT WORD
  // One flipped bit in the committed slot is corrected by the slot check of the
  // next rollback, which counts the slot once. The flip waits until no checkpoint
  // is open, because a checkpoint whose commit falls in the start cycle S of the
  // rollback stands and is the one restored.
  if (h.slots_attached() && !h.commits.empty()) {
    h.run(300);
    c.expect(h.run_until(3000, [&] { return !acked && !h.pins().main_ctrl.snap_req; }),
             "no checkpoint open before the slot flip (stimulus)");
    const size_t flipped_commits = h.commits.size();
    h.flip_slot_bit(h.commits.back().slot, 5, 17);
    size_t restores = h.restore_cycles.size();
    h.plan_fault({h.cycle(), false, S_RETIRE});
    c.expect(h.run_until(5000, [&] { return h.restore_cycles.size() > restores; }), "rollback with a corrected slot");
    c.expect(h.commits.size() == flipped_commits, "a checkpoint committed after the slot flip (stimulus)");
    h.run(100);
    mismatches++;
    rollbacks++;
    uint32_t corrected = apb_read(h, FLM_REG_CNT_CORRECTED).data;
    c.expect(corrected == 1, "CNT_CORRECTED " + num(corrected) + " after a single-bit slot upset");
    c.expect((apb_read(h, FLM_REG_IRQ_STATUS).data & FLM_IRQ_CORRECTED) != 0, "IRQ_CORRECTED set");
    uint32_t torn_count = apb_read(h, FLM_REG_CNT_TORN).data;
    c.expect(torn_count == torn_expected, "CNT_TORN " + num(torn_count) + ", " + num(torn_expected) +
                                              " rollbacks abandoned a checkpoint after its snap_ack");
  } else {
    c.expect(false, "slot RAMs not reachable for the corrected-word case");
  }

  // LOCK
  c.expect(!apb_write(h, FLM_REG_KEY, FLM_KEY_LOCK), "KEY_LOCK accepted");
  model.write(FLM_REG_KEY, FLM_KEY_LOCK, 0xf);
  c.expect(apb_read(h, FLM_REG_KEY).data == model.key(), "KEY reads locked");
  c.expect((apb_read(h, FLM_REG_STATUS).data & (FLM_STATUS_CONFIG_OPEN | FLM_STATUS_CONFIG_LOCKED)) ==
               FLM_STATUS_CONFIG_LOCKED,
           "STATUS shows configuration locked");
  c.expect(apb_write(h, FLM_REG_FTTI, 77) && apb_read(h, FLM_REG_FTTI).data == model.value(FLM_REG_FTTI),
           "locked configuration write refused");
  c.expect(apb_write(h, FLM_REG_KEY, FLM_KEY_OPEN) && apb_read(h, FLM_REG_KEY).data == model.key(),
           "KEY_OPEN refused while locked");
  c.expect(!apb_write(h, FLM_REG_IRQ_ENABLE, 0), "IRQ_ENABLE writable while locked");

  // MISMATCH DURING A ROLLBACK, FATAL
  h.run(500);
  h.plan_fault({h.cycle(), false, S_RETIRE});
  c.expect(h.run_until(2000, [&] { return h.main_in_reset(); }), "half reset of the rollback");
  h.run_until(2000, [&] { return !h.main_in_reset(); });
  h.run(4);
  h.plan_fault({h.cycle(), false, S_READY});
  h.run(60);
  mismatches += 2;
  rollbacks++;
  c.expect(h.rst_req(), "reset request after the second mismatch");
  c.expect(apb_read(h, FLM_REG_FAULT_CAUSE).data == FLM_CAUSE_RB_MISMATCH, "FAULT_CAUSE is CAUSE_RB_MISMATCH");
  c.expect((apb_read(h, FLM_REG_STATUS).data & FLM_STATUS_FATAL) != 0, "STATUS shows the fatal fault");
  c.expect((apb_read(h, FLM_REG_IRQ_STATUS).data & FLM_IRQ_FATAL) != 0, "IRQ_FATAL set");
  uint32_t mismatch_count = apb_read(h, FLM_REG_CNT_MISMATCH).data;
  uint32_t rollback_count = apb_read(h, FLM_REG_CNT_ROLLBACK).data;
  c.expect(mismatch_count == mismatches, "CNT_MISMATCH " + num(mismatch_count) + ", expected " + num(mismatches));
  c.expect(rollback_count == rollbacks, "CNT_ROLLBACK " + num(rollback_count) + ", expected " + num(rollbacks));

  c.take(axi.errors);
  c.take(tcm.errors);
  c.take(h.errors);
  c.result.detail = num(uint64_t(mismatches)) + " mismatches, " + num(commits) + " counted commits";
  return c.result;
}

// WRITE WAITING AT A SNAPSHOT BOUNDARY
// aw_ready and ar_ready are 0 while snap_req is 1 (the scoreboard checks it in
// every cycle), so a write presented at the boundary is accepted after the
// snap_ack and belongs to the next interval. After the boundary's checkpoint
// commits, a mismatch before the next commit drops that write, and the write
// leaves exactly once, after the re-executed store.
PortsResult ports_snap_ack_write(const HarnessOptions& options) {
  Check c;
  // a slow bus fills the buffer, so writes wait at the port when checkpoints start
  HarnessOptions o = options;
  o.axi_ready_percent = 15;
  o.axi_max_delay = 20;
  Harness h(o);
  if (!c.expect(h.ok(), h.load_error())) return c.result;
  set_traffic(h, Traffic{});
  h.check_release_lag = false;
  AxiBoard axi(h, writes_unmapped());
  TcmBoard tcm(h);
  hook(h, &axi, &tcm);
  reset_block(h);
  h.write_reg(reg::CKPT_TIMER, 150);
  c.expect(h.set_mode(MODE_ROLLBACK), "rollback mode entered");
  c.expect(wait_running(h), "main half runs");
  h.run(1000);
  int rounds = 0;
  for (int round = 0; round < 4; round++) {
    const std::string name = "round " + num(uint64_t(round));
    // a write presented and waiting in the main's snap_ack cycle
    bool found = h.run_until(60000, [&] {
      const HalfOutputs& m = h.main->outputs();
      return m.stat.snap_ack && m.axi.aw_valid;
    });
    c.expect(found, name + ": no write waiting at a snapshot boundary (stimulus)");
    if (!found) break;
    const uint64_t ack = h.cycle();
    const size_t store = h.main->index();
    const size_t position = h.model->writes_before(store).size();
    uint64_t accepted = 0;
    uint64_t aw_before = axi.main_aw;
    h.run_until(200, [&] {
      if (axi.main_aw > aw_before && !accepted) accepted = h.cycle() - 1;
      return accepted != 0;
    });
    c.expect(accepted > ack, name + ": the waiting AW was accepted in " + num(accepted) + ", the snap_ack was in " +
                                 num(ack));
    // the boundary's checkpoint commits, then the mismatch comes before the next commit
    size_t commits = h.commits.size();
    c.expect(h.run_until(3000, [&] { return h.commits.size() > commits; }), name + ": boundary checkpoint committed");
    size_t committed_index = h.commits.empty() ? 0 : h.commits.back().index;
    c.expect(committed_index == store, name + ": committed snapshot at index " + num(committed_index) +
                                           ", the waiting store is " + num(store));
    h.run(3);
    size_t released_at_start = h.device->writes.size();
    size_t restores = h.restore_cycles.size();
    h.plan_fault({h.cycle(), false, S_RETIRE});
    c.expect(h.run_until(5000, [&] { return h.restore_cycles.size() > restores; }), name + ": rollback restored");
    c.expect(h.commits.size() == commits + 1 && h.commits.back().index == store,
             name + ": rollback restored the boundary's checkpoint");
    // leave enough time for the buffer to drain what the commit released
    c.expect(released_at_start <= position || h.device->writes.size() <= position + 4,
             name + ": the write of the next interval left with the closing interval's writes");
    size_t due_before = h.device->writes.size();
    h.run(2000);
    c.expect(h.device->writes.size() > position, name + ": the re-executed write never left (" + num(due_before) + ")");
    std::printf("  %s: write at store %zu waited at the snap_ack in %" PRIu64 ", accepted in %" PRIu64
                ", released as beat %zu once\n",
                name.c_str(), store, ack, accepted, position);
    rounds++;
  }
  size_t due = drain(h, 4000);
  c.expect(h.device->writes.size() >= due, "device saw " + num(h.device->writes.size()) + " writes, " + num(due) + " due");
  std::string order = h.model->check_device_writes(h.device->writes, h.commits.empty() ? 0 : h.commits.back().index, true);
  c.expect(order.empty(), order);
  c.expect(!h.rst_req(), "no escalation");
  c.take(axi.errors);
  c.take(tcm.errors);
  c.take(h.errors);
  c.result.detail = num(uint64_t(rounds)) + " writes waiting at a boundary";
  return c.result;
}

// READS HELD BY A PAGE OR A SIDE-EFFECTING WINDOW
// With no checkpoint timer, only the held reads, the full buffer and the log
// request checkpoints, so the run advances only if a held read waits at the
// port and its checkpoint completes. Every read to a page must come after the
// bus B of every earlier write to that page (accepted from b+3), and a
// side-effecting read only after every earlier write's B, a checkpoint whose
// snap_ack came while it was presented, and never while snap_req is 1.
namespace {

struct SeWatch {
  std::vector<uint64_t> snap_acks;
  bool presented = false;
  uint64_t since = 0;
  std::vector<std::string> errors;
  uint64_t accepted = 0;
};

PortsResult held_reads_run(const HarnessOptions& options, Mode mode, const char* label) {
  Check c;
  HarnessOptions o = options;
  o.axi_max_delay = 10;
  o.axi_ready_percent = 50;
  Harness h(o);
  if (!c.expect(h.ok(), h.load_error())) return c.result;
  AxiBoard::Options board;
  board.se_enabled = mode == MODE_ROLLBACK;
  AxiBoard axi(h, board);
  TcmBoard tcm(h);
  SeWatch se;
  h.tcm.undefined_collisions = true;
  h.cycle_hook = [&](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    axi.sample(cycle, in, out);
    tcm.sample(cycle, in, out, axi.after_start(cycle), axi.in_start(cycle));
    if (in.main_stat.snap_ack) se.snap_acks.push_back(cycle);
    const AxiReq& m = in.main_axi;
    // presented from any mode, checked when accepted in rollback mode
    bool fifo = m.ar_valid && in_fifo(m.ar.addr);
    if (fifo && !se.presented) se.since = cycle;
    se.presented = fifo && !out.main_axi.ar_ready;
    if (fifo && out.main_axi.ar_ready && h.mode == MODE_ROLLBACK) {
      se.accepted++;
      auto text = [&](const std::string& t) {
        if (se.errors.size() < 10) se.errors.push_back("cycle " + num(cycle) + ": side-effecting read " + t);
      };
      if (out.main_ctrl.snap_req) text("accepted with snap_req at 1");
      if (axi.bus_b < axi.main_aw) text("accepted before the bus B of every earlier write");
      size_t first = 0;
      while (first < se.snap_acks.size() && se.snap_acks[first] < se.since) first++;
      // the harness sees a commit in the cycle after the header write
      bool committed = first < se.snap_acks.size() && first < h.commits.size() && h.commits[first].cycle <= cycle;
      if (!committed) text("accepted without a committed checkpoint whose snap_ack came while it waited");
    }
  };
  reset_block(h);
  h.configure_windows();
  h.write_reg(reg::CKPT_TIMER, 0);
  if (mode != MODE_FAIL_SILENT) c.expect(h.set_mode(mode), std::string(mode_name(mode)) + " mode entered");
  c.expect(wait_running(h), "main half runs");
  uint64_t retired = h.main_retired;
  size_t commits = h.commits.size();
  h.run(25000);
  size_t due = drain(h, 4000);
  std::printf("  %s: %" PRIu64 " retired, %" PRIu64 " reads to pages written before, %" PRIu64
              " side-effecting reads, %zu commits, %" PRIu64 " cycles with a held AR\n",
              label, h.main_retired - retired, axi.page_hits, se.accepted, h.commits.size() - commits,
              axi.held_ar_cycles);
  c.expect(h.main_retired - retired > 2000, std::string(label) + ": the pair stopped advancing");
  if (h.main_log.insns.size() && std::string(label).compare(0, 5, "basic") == 0)
    c.expect(axi.page_hits > 20, std::string(label) + ": page hits " + num(axi.page_hits) + " (stimulus)");
  if (mode == MODE_ROLLBACK) {
    c.expect(se.accepted > 5, std::string(label) + ": side-effecting reads " + num(se.accepted) + " (stimulus)");
    c.expect(h.commits.size() > commits + 5, std::string(label) + ": held reads force checkpoints");
  }
  c.expect(h.device->writes.size() >= due, std::string(label) + ": device saw " + num(h.device->writes.size()) +
                                               " writes, " + num(due) + " due");
  c.expect(h.err_edges.empty() && !h.rst_req(), std::string(label) + ": no fault");
  std::string prefix = std::string(label) + ": ";
  c.take(se.errors, prefix);
  c.take(axi.errors, prefix);
  c.take(tcm.errors, prefix);
  c.take(h.errors, prefix);
  c.result.detail = num(axi.page_hits) + " page hits, " + num(se.accepted) + " side-effecting reads";
  return c.result;
}

}  // namespace

PortsResult ports_held_reads(const HarnessOptions& basic, const HarnessOptions& sewrites) {
  PortsResult all;
  const struct {
    const HarnessOptions* options;
    Mode mode;
    const char* label;
  } runs[] = {{&basic, MODE_ROLLBACK, "basic, rollback"},
              {&basic, MODE_FAIL_SILENT, "basic, fail-silent"},
              {&sewrites, MODE_ROLLBACK, "sewrites, rollback"}};
  for (const auto& run : runs) {
    PortsResult r = held_reads_run(*run.options, run.mode, run.label);
    all.failures.insert(all.failures.end(), r.failures.begin(), r.failures.end());
    all.detail += (all.detail.empty() ? "" : "; ") + std::string(run.label) + " " + r.detail;
  }
  return all;
}

// RESET IN MID-TRAFFIC
// rst_ni is asserted with a write waiting on the bus, with reads outstanding
// and a response waiting for the main, with a store being written, in the
// access phase of an APB read and in the middle of a rollback's replay. After
// each reset a TCM store is presented in the first cycle of the main out of
// reset (R0+1) and again to the checker STAGGER cycles later, an APB read is
// set up in the first cycle with rst_ni at 1 or in R0, and the program's first
// TCM store and bus write must be accepted in their first cycle.
PortsResult ports_reset(const HarnessOptions& options) {
  Check c;
  HarnessOptions o = options;
  o.axi_max_delay = 10;
  o.axi_ready_percent = 40;
  Harness h(o);
  if (!c.expect(h.ok(), h.load_error())) return c.result;
  set_traffic(h, Traffic{4, 4, 20, 20});
  AxiBoard axi(h, writes_unmapped());
  TcmBoard tcm(h);
  hook(h, &axi, &tcm);
  h.check_reset_values = true;

  // the injected store, the same on both halves STAGGER cycles apart
  uint64_t inject_main = ~0ull;
  bool injected_seen = false;
  const uint64_t spare = 0x7fff;  // last doubleword, zero and never used by the program
  h.port_hook = [&](bool is_main, BitVec&, BitVec& tcm_bits, BitVec&, BitVec&, BitVec&) {
    uint64_t when = is_main ? inject_main : inject_main + STAGGER;
    if (h.cycle() != when) return;
    TcmReq q;
    q.valid = true;
    q.write = true;
    q.addr = spare;
    q.wdata = 0;
    q.strb = 0xff;
    tcm_bits = pack(q);
  };
  std::function<void(uint64_t, const BlockIn&, const BlockOut&)> boards = h.cycle_hook;
  h.cycle_hook = [&](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    boards(cycle, in, out);
    if (cycle == inject_main) {
      injected_seen = true;
      if (!out.main_rst_n) c.expect(false, "main_rst_no is 0 in R0+1");
      if (!out.main_tcm.ready) c.expect(false, "TCM store presented in R0+1 not accepted");
    }
  };

  auto restart = [&](int low_cycles, bool setup_in_r0, const std::string& name) {
    h.set_reset(true);
    h.run(uint64_t(low_cycles));
    h.set_reset(false);
    const uint64_t first = h.cycle();  // first cycle with rst_ni at 1
    inject_main = first + 3;           // R0 = first + 2, main_rst_no rises in R0+1
    h.restart_program();
    h.mode = MODE_FAIL_SILENT;
    size_t requests = h.first_requests.size();
    if (setup_in_r0) h.run(2);
    uint64_t setup = h.cycle();
    uint64_t waits = h.apb_waits;
    Access a = apb_read(h, FLM_REG_ID);
    uint64_t done = h.cycle() - 1;
    c.expect(a.data == FLM_ID_VALUE && !a.slverr, name + ": ID read after the reset returned " + hex(a.data));
    c.expect(done == first + 3, name + ": APB read set up in " + (setup_in_r0 ? std::string("R0") : "R0-2") +
                                    " completed " + num(done - first) + " cycles after rst_ni rose, expected in R0+1");
    c.expect(setup_in_r0 ? h.apb_waits == waits : h.apb_waits > waits, name + ": APB wait states");
    h.run(300);
    c.expect(h.main_rst_rise == first + 3 && h.chk_rst_rise == first + 3 + STAGGER,
             name + ": half resets released in " + num(h.main_rst_rise - first) + " and " + num(h.chk_rst_rise - first) +
                 " cycles after rst_ni rose, expected R0+1 and R0+1+STAGGER");
    c.expect(injected_seen, name + ": TCM store in R0+1 not injected");
    injected_seen = false;
    int firsts = 0;
    for (size_t i = requests; i < h.first_requests.size(); i++) {
      const Harness::FirstRequest& q = h.first_requests[i];
      if (q.kind == 'r') continue;
      firsts++;
      c.expect(q.accepted, name + ": the first " + (q.kind == 't' ? std::string("TCM request") : "write") +
                               " after the reset waited");
    }
    c.expect(firsts == 2, name + ": first TCM store and write seen");
    h.configure_windows();
  };

  reset_block(h);
  h.run(100);
  h.configure_windows();
  h.write_reg(reg::CKPT_TIMER, 400);
  c.expect(h.set_mode(MODE_ROLLBACK), "rollback mode entered");
  c.expect(wait_running(h), "main half runs");
  h.run(2000);

  // in the middle of a rollback's replay
  h.plan_fault({h.cycle(), false, S_RETIRE});
  h.run_until(2000, [&] { return h.main_in_reset(); });
  h.run(20);
  c.expect(h.main_in_reset() || h.pins().main_ctrl.halt, "rollback under way");
  restart(3, false, "during a rollback");
  c.expect((apb_read(h, FLM_REG_MODE).data & FLM_MODE_MASK) == FLM_MODE_FAIL_SILENT, "fail-silent after the reset");

  // a write waiting on the bus
  h.run(500);
  bool reached = h.run_until(20000, [&] { return h.pins().axi.aw_valid && !h.device->outputs().aw_ready; });
  c.expect(reached, "a write waiting on the bus (stimulus)");
  restart(2, true, "write on the bus");

  // reads outstanding and an R waiting for the main
  h.run(500);
  reached = h.run_until(20000, [&] { return axi.reads_on_bus() > 0 && h.pins().main_axi.r_valid; });
  c.expect(reached, "reads outstanding with an R waiting for the main (stimulus)");
  restart(4, false, "reads outstanding");

  // a store accepted in the cycle before, written in this one
  h.run(500);
  reached = h.run_until(20000, [&] { return h.pins().tcm_mem.we; });
  c.expect(reached, "a TCM store being written (stimulus)");
  restart(2, true, "store being written");

  // the access phase of an APB read
  h.run(500);
  {
    uint64_t asserted = 0, released = 0;
    std::function<void(uint64_t, const BlockIn&, const BlockOut&)> before = h.cycle_hook;
    h.cycle_hook = [&](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
      before(cycle, in, out);
      if (in.apb.psel && !in.apb.penable && !asserted) {
        asserted = cycle + 1;
        h.set_reset(true);
      }
      if (asserted && cycle == asserted + 2) {
        released = cycle + 1;
        h.set_reset(false);
        inject_main = released + 3;
      }
    };
    Access a = apb_read(h, FLM_REG_ID);
    uint64_t done = h.cycle() - 1;
    h.cycle_hook = before;
    h.restart_program();
    c.expect(a.data == FLM_ID_VALUE && !a.slverr, "APB read across a reset returned " + hex(a.data));
    c.expect(released && done == released + 3, "APB read whose access phase met a reset completed " +
                                                   num(done - released) + " cycles after rst_ni rose, expected in R0+1");
    h.mode = MODE_FAIL_SILENT;
    h.run(300);
    c.expect(injected_seen, "after the APB reset: TCM store in R0+1 not injected");
  }

  h.run(3000);
  size_t due = drain(h, 4000);
  c.expect(h.device->writes.size() >= due, "device saw " + num(h.device->writes.size()) + " writes, " + num(due) + " due");
  c.expect(!h.rst_req(), "no reset request after the resets");
  c.take(axi.errors);
  c.take(tcm.errors);
  c.take(h.errors);
  c.result.detail = "6 resets";
  return c.result;
}

// WRITE WAITING AT THE BOUNDARY OF A MODE CHANGE INTO ROLLBACK MODE
// In fail-silent mode a write is released once compared. A write waiting at
// the boundary of the mode-change checkpoint belongs to the next interval, but
// it can be accepted and released after the snap_ack and before that
// checkpoint commits. A mismatch after the change, before the next commit,
// restores the snapshot taken before its store, and the re-executed store must
// not reach the bus a second time.
PortsResult ports_mode_change_write(const HarnessOptions& options) {
  Check c;
  HarnessOptions o = options;
  o.axi_ready_percent = 30;
  Harness h(o);
  if (!c.expect(h.ok(), h.load_error())) return c.result;
  set_traffic(h, Traffic{});
  h.check_release_lag = false;
  AxiBoard axi(h, writes_unmapped());
  TcmBoard tcm(h);
  hook(h, &axi, &tcm);
  uint64_t ack = 0, accepted = 0;
  size_t store = 0;
  std::function<void(uint64_t, const BlockIn&, const BlockOut&)> boards = h.cycle_hook;
  h.cycle_hook = [&](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    boards(cycle, in, out);
    if (in.main_stat.snap_ack && in.main_axi.aw_valid && !ack) {
      ack = cycle;
      store = h.main->index();
    }
    if (ack && !accepted && in.main_axi.aw_valid && out.main_axi.aw_ready) accepted = cycle;
  };
  reset_block(h);
  h.write_reg(reg::CKPT_TIMER, 0);
  c.expect(wait_running(h), "main half runs");
  h.run(200);

  // The bus stops taking AWs, so the buffer fills and the next write waits at
  // the port. The mode change starts while it waits.
  h.device->hold_aw = true;
  uint64_t waiting = 0;
  bool full = h.run_until(20000, [&] {
    waiting = h.main->outputs().axi.aw_valid && !h.pins().main_axi.aw_ready ? waiting + 1 : 0;
    return waiting > 20;
  });
  c.expect(full, "write waiting at a full buffer in fail-silent mode (stimulus)");
  h.write_reg(reg::KEY, reg::KEY_OPEN_VALUE);
  h.write_reg(reg::MODE, MODE_ROLLBACK);
  c.expect(h.run_until(3000, [&] { return ack != 0; }), "no write waited at the mode-change boundary (stimulus)");
  h.device->hold_aw = false;
  bool changed = h.run_until(5000, [&] { return !h.pins().main_ctrl.halt && !h.main_in_reset(); });
  c.expect(changed && (h.read_reg(reg::MODE) & 3) == MODE_ROLLBACK, "rollback mode entered");
  h.mode = MODE_ROLLBACK;
  if (!ack) {
    c.take(h.errors);
    return c.result;
  }
  size_t restored = h.commits.empty() ? 0 : h.commits.back().index;
  size_t position = h.model->writes_before(store).size();
  std::printf("  write of store %zu waited at the mode-change snap_ack in %" PRIu64 ", accepted in %" PRIu64
              ", snapshot index %zu, %zu write beats on the bus\n",
              store, ack, accepted, restored, h.device->writes.size());
  c.expect(restored == store, "mode-change snapshot at index " + num(restored) + ", the waiting store is " + num(store));
  size_t restores = h.restore_cycles.size();
  h.plan_fault({h.cycle(), false, S_RETIRE});
  c.expect(h.run_until(5000, [&] { return h.restore_cycles.size() > restores; }), "rollback restored");
  c.expect(!h.commits.empty() && h.commits.back().index == restored, "rollback restored the mode-change checkpoint");
  h.run(3000);
  size_t due = drain(h, 6000);
  c.expect(h.device->writes.size() >= due, "device saw " + num(h.device->writes.size()) + " writes, " + num(due) + " due");
  c.expect(h.device->writes.size() > position, "the waiting write never left");
  c.expect(!h.rst_req(), "no escalation");
  c.take(axi.errors);
  c.take(tcm.errors);
  c.take(h.errors);
  c.result.detail = "store " + num(store) + " waited at the boundary";
  return c.result;
}

// TCM HANDSHAKES AT THE ROLLBACK EDGES
// A dry run finds a load, or a store, accepted right after a store to the same
// doubleword. The same stimulus then gets a mismatch whose rollback starts in
// that cycle, so the request is discarded in S. It is neither written nor
// answered in S+1, and it is not logged, so the replay writes back exactly the
// stores accepted after the restored snap_ack and before S. At the release a
// store to a spare doubleword is presented in H, the cycle in which the main's
// halt falls, and STAGGER cycles later to the checker. It must be accepted at
// once, because the log is empty after the rollback.
namespace {

struct TcmHandshake {
  uint64_t cycle = 0;
  bool write = false;
  uint64_t addr = 0;
};

struct TcmEdgeRun {
  std::unique_ptr<Harness> h;
  std::unique_ptr<AxiBoard> axi;
  std::unique_ptr<TcmBoard> tcm;
  std::vector<TcmHandshake> taken;  // every TCM handshake of the main
  std::vector<uint64_t> snap_acks;
  // the store presented at the release
  bool armed = false, halt_seen = false;
  uint64_t release = 0;  // H
  bool release_taken = false, chk_release_ready = false;
  uint64_t spare_data = 0;
};

constexpr uint64_t SPARE_DOUBLEWORD = 0x7fff;

void tcm_edge_setup(TcmEdgeRun& run, const HarnessOptions& options) {
  run.h = std::make_unique<Harness>(options);
  Harness& h = *run.h;
  if (!h.ok()) return;
  run.axi = std::make_unique<AxiBoard>(h, AxiBoard::Options{});
  run.tcm = std::make_unique<TcmBoard>(h);
  hook(h, run.axi.get(), run.tcm.get());
  std::function<void(uint64_t, const BlockIn&, const BlockOut&)> boards = h.cycle_hook;
  TcmEdgeRun* r = &run;
  h.cycle_hook = [r, boards](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    boards(cycle, in, out);
    if (in.main_stat.snap_ack) r->snap_acks.push_back(cycle);
    if (in.main_tcm.valid && out.main_tcm.ready) r->taken.push_back({cycle, in.main_tcm.write, in.main_tcm.addr});
    if (r->release && cycle == r->release)
      r->release_taken = in.main_tcm.valid && in.main_tcm.addr == SPARE_DOUBLEWORD && out.main_tcm.ready;
    if (r->release && cycle == r->release + STAGGER)
      r->chk_release_ready = in.chk_tcm.valid && out.chk_tcm.ready;
  };
  h.port_hook = [r](bool is_main, BitVec&, BitVec& tcm_bits, BitVec&, BitVec&, BitVec&) {
    Harness& hh = *r->h;
    if (!r->armed) return;
    bool present = false;
    if (is_main && !r->release) {
      if (hh.main_halt_now()) r->halt_seen = true;
      else if (r->halt_seen && !hh.main_in_reset()) {
        r->release = hh.cycle();
        r->spare_data = hh.tcm.mem[SPARE_DOUBLEWORD];
        present = true;
      }
    } else if (!is_main && r->release && hh.cycle() == r->release + STAGGER) {
      present = true;
    }
    if (!present) return;
    TcmReq q;
    q.valid = true;
    q.write = true;
    q.addr = SPARE_DOUBLEWORD;
    q.wdata = r->spare_data;
    q.strb = 0xff;
    tcm_bits = pack(q);
  };
  reset_block(h);
  h.write_reg(reg::CKPT_TIMER, 240);
  h.set_mode(MODE_ROLLBACK);
  wait_running(h);
  h.run(2000);
}

// Runs one rollback whose start meets a TCM load (store = false) or store
// after a store to the same doubleword.
void tcm_edge_case(Check& c, const HarnessOptions& options, bool store, uint64_t& found_replays) {
  const std::string name = store ? "store in S" : "load in S";
  // DRY RUN
  uint64_t x = 0;
  {
    TcmEdgeRun dry;
    tcm_edge_setup(dry, options);
    if (!c.expect(dry.h->ok(), dry.h->load_error())) return;
    Harness& h = *dry.h;
    // the mismatch is planned two cycles ahead, and the seed skips to a later pair
    const uint64_t settled = h.cycle() + 10 + SeedDraw(options.seed, store ? 20 : 19).pick(0, 3000);
    bool found = h.run_until(20000, [&] {
      size_t n = dry.taken.size();
      if (n < 2) return false;
      const TcmHandshake& now = dry.taken[n - 1];
      const TcmHandshake& before = dry.taken[n - 2];
      if (now.cycle + 1 != h.cycle() || before.cycle + 1 != now.cycle) return false;
      if (now.cycle < settled || now.write != store || !before.write || now.addr != before.addr) return false;
      // keep clear of snapshots and commits, so the restored checkpoint is plain
      uint64_t last_ack = dry.snap_acks.empty() ? 0 : dry.snap_acks.back();
      uint64_t last_commit = h.commits.empty() ? 0 : h.commits.back().cycle;
      return last_ack + 40 < now.cycle && last_commit + 40 < now.cycle && !h.commits.empty();
    });
    c.expect(found, name + ": no request after a store to its doubleword (stimulus)");
    if (!found) return;
    x = dry.taken.back().cycle;
  }

  // ROLLBACK STARTING IN X
  TcmEdgeRun run;
  tcm_edge_setup(run, options);
  Harness& h = *run.h;
  const uint64_t d = x - 2;
  h.run_until(40000, [&] { return h.cycle() == d; });
  h.plan_fault({d, false, S_RETIRE});
  run.armed = true;
  size_t restores = h.restore_cycles.size();
  bool released = h.run_until(5000, [&] { return run.release && h.restore_cycles.size() > restores; });
  c.expect(released, name + ": rollback not released");
  h.run(200);
  c.expect(!h.faults.empty() && h.faults[0].diverge_cycle == d, name + ": mismatch not injected at D");
  c.expect(run.axi->starts.size() == 1 && run.axi->starts[0] == x, name + ": rollback start not in the planned cycle");

  // the handshake in S
  const TcmHandshake* in_s = nullptr;
  for (const TcmHandshake& t : run.taken)
    if (t.cycle == x) in_s = &t;
  c.expect(in_s && in_s->write == store, name + ": the dry run's handshake is not repeated in S (stimulus)");
  c.expect((store ? run.tcm->discarded_stores : run.tcm->discarded_loads) == 1,
           name + ": the scoreboard saw no discarded handshake in S");

  // replay writes: the stores after the restored snap_ack and before S
  uint64_t commit = 0;
  for (const CommitRecord& r : h.commits)
    if (r.cycle < x) commit = r.cycle;
  uint64_t ack = 0;
  for (uint64_t a : run.snap_acks)
    if (a < commit) ack = a;
  uint64_t live = 0;
  for (const TcmHandshake& t : run.taken)
    if (t.write && t.cycle > ack && t.cycle < x) live++;
  c.expect(ack > 0, name + ": no snap_ack before the restored commit");
  c.expect(run.tcm->replay_writes == live, name + ": the replay wrote " + num(run.tcm->replay_writes) +
                                               " doublewords, expected the " + num(live) +
                                               " stores after the restored snap_ack and before S");
  found_replays += run.tcm->replay_writes;

  // the store presented in H
  c.expect(run.release > 0, name + ": the main's halt never fell");
  c.expect(run.release_taken, name + ": TCM store presented in H, the cycle the main's halt falls, not accepted");
  c.expect(run.chk_release_ready, name + ": checker's TCM store in H+STAGGER not accepted");
  c.expect(!h.rst_req(), name + ": no escalation");
  std::printf("  %s: S = %" PRIu64 ", H = S+%" PRIu64 ", %" PRIu64 " replay writes\n", name.c_str(), x,
              run.release - x, run.tcm->replay_writes);
  c.take(run.axi->errors, name + ": ");
  c.take(run.tcm->errors, name + ": ");
  c.take(h.errors, name + ": ");
}

}  // namespace

PortsResult ports_tcm_rollback(const HarnessOptions& options) {
  Check c;
  uint64_t replays = 0;
  tcm_edge_case(c, options, false, replays);
  tcm_edge_case(c, options, true, replays);
  c.result.detail = "load and store discarded in S, " + num(replays) + " replay writes";
  return c.result;
}
