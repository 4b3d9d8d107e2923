#include "core_half.h"

#include <algorithm>
#include <cstdio>

CoreHalf::CoreHalf(const char* name, const SpikeLog& log, uint64_t seed)
    : name_(name), log_(&log), seed_(seed) {
  reset_state();
  drive();
}

size_t store_burst(const SpikeLog& log, size_t index, int max_beats) {
  if (index >= log.insns.size()) return 0;
  const Insn& first = log.insns[index];
  if (!first.store || in_tcm(first.addr)) return 0;
  uint64_t base = first.addr & ~7ull;
  size_t beats = 1;
  while (beats < size_t(max_beats) && index + beats < log.insns.size()) {
    const Insn& next = log.insns[index + beats];
    if (!next.store || in_tcm(next.addr) || (next.addr & ~7ull) != base + 8 * beats) break;
    if ((next.addr >> 12) != (first.addr >> 12)) break;
    beats++;
  }
  return beats;
}

ArchState CoreHalf::initial_state(const SpikeLog& log, uint64_t seed) {
  ArchState s{};
  s[STATE_PC] = log.insns.empty() ? 0 : log.insns[0].pc;
  s[STATE_INDEX] = 0;
  s[STATE_INSTRET] = 0;
  uint64_t value = seed * 0x9e3779b97f4a7c15ull + 1;
  for (int i = STATE_INSTRET + 1; i < STATE_WORDS; i++) {
    value ^= value << 13;
    value ^= value >> 7;
    value ^= value << 17;
    s[i] = value;
  }
  return s;
}

void CoreHalf::reset_state() {
  load_state(initial_state(*log_, seed_));
  op_ = Op::IDLE;
  aw_done_ = w_done_ = false;
  burst_beats_ = 1;
  w_beats_ = 0;
  retire_left_ = 0;
  outstanding_b_ = 0;
  r_beats_left_ = 0;
  reads_.clear();
  posted_.clear();
  stray_ = Stray::NONE;
  start_next_ = false;
  snap_ack_ = streaming_ = false;
  stream_pos_ = 0;
  stream_hold_ = 0;
  restore_pos_ = 0;
  ready_clock_ = 0;
  halted_ = halt_ack_ = false;
  run_ = false;
  suppress_issue_ = false;
}

void CoreHalf::load_state(const ArchState& s) {
  for (int i = 0; i < 32; i++) x_[i] = s[i];
  x_[0] = 0;
  index_ = s[STATE_INDEX];
  extra_[0] = s[STATE_INSTRET];
  for (int i = STATE_INSTRET + 1; i < STATE_WORDS; i++) extra_[i - STATE_INSTRET] = s[i];
}

ArchState CoreHalf::state() const {
  ArchState s{};
  for (int i = 0; i < 32; i++) s[i] = x_[i];
  s[STATE_PC] = index_ < log_->insns.size() ? log_->insns[index_].pc : 0;
  s[STATE_INDEX] = index_;
  for (int i = STATE_INSTRET; i < STATE_WORDS; i++) s[i] = extra_[i - STATE_INSTRET];
  return s;
}

void CoreHalf::flip_state_bit(int word, int bit) {
  if (word < 32) x_[word] ^= 1ull << bit;
  else if (word >= STATE_INSTRET) extra_[word - STATE_INSTRET] ^= 1ull << bit;
}

void CoreHalf::flip_shadow_bit(int word, int bit) { shadow_[word] ^= 1ull << bit; }

bool CoreHalf::waiting_unaccepted() const {
  if (op_ == Op::AXI_WRITE) return !aw_done_ && w_beats_ == 0;
  if (op_ == Op::AXI_READ) return reads_.empty();
  return op_ == Op::TCM_ISSUE;
}

// Another peripheral load may be presented behind the accepted ones
bool CoreHalf::read_follows(const HalfInputs& in) const {
  if (reads_.size() >= size_t(read_ahead_) || stray_ != Stray::NONE) return false;
  if (in.ctrl.snap_req || in.ctrl.halt || snap_ack_) return false;
  if (read_index() >= log_->insns.size()) return false;
  const Insn& next = log_->insns[read_index()];
  return next.load && !in_tcm(next.addr) && !in_fifo(next.addr);
}

void CoreHalf::complete(uint64_t value, HalfEvents& ev) {
  const Insn& insn = log_->insns[index_];
  Retire r;
  r.valid = true;
  r.pc = insn.pc;
  r.rd = insn.rd;
  r.rd_we = insn.rd_we;
  r.rd_wdata = insn.rd_we ? value : 0;
  if (insn.rd_we) x_[insn.rd] = value;
  out_.retire = r;
  ev.retired = true;
  ev.index = index_;
  ev.value = value;
  extra_[0]++;
  index_++;
  op_ = Op::IDLE;
}

// A posted load answered: it retires in this cycle and writes its register, in the
// shadow too when the last snapshot followed it
void CoreHalf::retire_posted(size_t slot, uint64_t data, HalfEvents& ev) {
  const PostedRead read = posted_[slot];
  posted_.erase(posted_.begin() + std::ptrdiff_t(slot));
  const Insn& load = log_->insns[read.index];
  uint64_t value = load_extract(data, load.addr, load.size, load.sign);
  Retire r;
  r.valid = true;
  r.pc = load.pc;
  r.rd = load.rd;
  r.rd_we = load.rd_we;
  r.rd_wdata = load.rd_we ? value : 0;
  if (load.rd_we) {
    x_[load.rd] = value;
    if (read.in_shadow) shadow_[load.rd] = value;
    ev.shadow_filled = read.in_shadow;
  }
  out_.retire = r;
  ev.retired = true;
  ev.index = read.index;
  ev.value = value;
  ev.read_answer = true;
  ev.fifo_answer = in_fifo(load.addr);
}

bool CoreHalf::waits_for_posted(const Insn& insn) const {
  if (posted_.empty()) return false;
  if (insn.store || (insn.load && in_tcm(insn.addr))) return true;
  for (const PostedRead& read : posted_) {
    const Insn& load = log_->insns[read.index];
    if (insn.rd_we && load.rd_we && insn.rd == load.rd) return true;
  }
  return false;
}

bool CoreHalf::shadow_waits() const {
  for (const PostedRead& read : posted_)
    if (read.in_shadow) return true;
  return false;
}

void CoreHalf::issue(HalfEvents& ev) {
  if (index_ >= log_->insns.size()) return;
  const Insn& insn = log_->insns[index_];
  if (waits_for_posted(insn)) return;
  if (insn.load || insn.store) {
    if (in_tcm(insn.addr)) op_ = Op::TCM_ISSUE;
    else if (insn.store) op_ = Op::AXI_WRITE;
    else op_ = Op::AXI_READ;
    aw_done_ = w_done_ = false;
    w_beats_ = 0;
    burst_beats_ = op_ == Op::AXI_WRITE && burst_max_ > 1 ? int(store_burst(*log_, index_, burst_max_)) : 1;
    if (const BurstOverride* burst = burst_at(index_))
      if (op_ == Op::AXI_WRITE) burst_beats_ = int(burst->ax.len) + 1;
  } else {
    op_ = Op::EXEC;
  }
  if (just_released_) {
    ev.started = true;
    just_released_ = false;
  }
}

HalfEvents CoreHalf::clock(const HalfInputs& in) {
  HalfEvents ev;
  out_.retire = Retire{};

  if (!in.rst_n) {
    reset_state();
    in_reset_ = true;
    drive();
    return ev;
  }
  ready_clock_++;
  if (in_reset_) {
    // First cycle out of reset: held for a restore, or start from the reset vector
    in_reset_ = false;
    run_ = true;
    halted_ = in.ctrl.halt;
    halt_ack_ = false;
    just_released_ = true;
    drive();
    return ev;
  }

  const Insn* insn = index_ < log_->insns.size() ? &log_->insns[index_] : nullptr;
  const bool ack_cycle = snap_ack_;
  const Op op_start = op_;

  // RESPONSES
  // A store completes with its B response, so that a later read of the same
  // device sees it in every mode.
  if (out_.axi.b_ready && in.axi.b_valid) {
    if (op_start != Op::AXI_BWAIT) {
      ev.protocol_error = name_ + ": B without a write";
    } else {
      bool single = burst_at(index_) != nullptr;
      complete(0, ev);
      retire_left_ = single ? 0 : burst_beats_ - 1;
      if (retire_left_ > 0) op_ = Op::RETIRE;
    }
  }
  // Reads are answered in acceptance order, each with the ID of its AR. A posted
  // load takes the retire port, so no other instruction completes in its cycle.
  bool posted_retired = false;
  if (out_.axi.r_ready && in.axi.r_valid) {
    size_t slot = 0;
    while (slot < posted_.size() && posted_[slot].id != in.axi.r_id) slot++;
    if (slot < posted_.size()) {
      if (!in.axi.r_last) ev.protocol_error = name_ + ": posted single-beat read answered without RLAST";
      retire_posted(slot, in.axi.r_data, ev);
      posted_retired = true;
    } else if (reads_.empty()) {
      ev.protocol_error = name_ + ": R without a read";
    } else if (in.axi.r_id != reads_.front()) {
      ev.protocol_error = name_ + ": R with ID " + std::to_string(in.axi.r_id) + " for a read with ID " +
                          std::to_string(reads_.front());
    } else if (r_beats_left_ > 0) {
      r_beats_left_--;
      if (in.axi.r_last) ev.protocol_error = name_ + ": RLAST before the last beat of the burst";
    } else {
      reads_.pop_front();
      ev.read_answer = true;
      ev.fifo_answer = in_fifo(insn->addr);
      complete(load_extract(in.axi.r_data, insn->addr, insn->size, insn->sign), ev);
      if (op_start == Op::AXI_READ) op_ = Op::AXI_READ;
      else if (!reads_.empty()) op_ = Op::AXI_WAIT;
    }
  }
  switch (op_) {
    case Op::EXEC:
      if (!posted_retired) complete(insn->rd_value, ev);
      break;
    case Op::TCM_ISSUE:
      if (out_.tcm.valid && in.tcm.ready) {
        if (insn->store) {
          ev.tcm_store = true;
          ev.tcm_addr = out_.tcm.addr;
          ev.tcm_data = out_.tcm.wdata;
          ev.tcm_strb = out_.tcm.strb;
          complete(0, ev);
        } else {
          op_ = Op::TCM_WAIT;
        }
      }
      break;
    case Op::TCM_WAIT:
      // A load taken in a rollback start is never answered, so the half stalls
      // until its reset and the harness decides whether the cycle allows it.
      if (!in.tcm.rvalid) {
        ev.tcm_unanswered = true;
        op_ = Op::TCM_LOST;
        break;
      }
      complete(load_extract(in.tcm.rdata, insn->addr, insn->size, insn->sign), ev);
      break;
    case Op::AXI_WRITE:
      aw_done_ |= out_.axi.aw_valid && in.axi.aw_ready;
      if (out_.axi.w_valid && in.axi.w_ready) w_beats_++;
      w_done_ = w_beats_ >= burst_beats_;
      if (aw_done_ && w_done_) {
        ev.axi_write = true;
        ev.axi_addr = out_.axi.aw.addr;
        ev.axi_data = out_.axi.w_data;
        ev.axi_strb = out_.axi.w_strb;
        op_ = Op::AXI_BWAIT;
      }
      break;
    case Op::AXI_READ:
      if (out_.axi.ar_valid && in.axi.ar_ready) {
        const Insn& read = log_->insns[read_index()];
        if (const BurstOverride* burst = burst_at(read_index())) r_beats_left_ = int(burst->ax.len);
        const bool posted = posted_reads_ && reads_.empty() && out_.axi.ar.len == 0;
        if (!posted) reads_.push_back(out_.axi.ar.id);
        ev.fifo_read = in_fifo(read.addr);
        // An ordinary read that was already waiting may be taken in the snap_ack
        // cycle, because a rollback re-executes it. A side-effecting one may not.
        if (ack_cycle && ev.fifo_read && se_windows_)
          ev.protocol_error = name_ + ": side-effecting read accepted in the snap_ack cycle";
        if (posted) {
          // the load leaves the pipeline and counts as executed
          posted_.push_back({index_, out_.axi.ar.id, false});
          extra_[0]++;
          index_++;
          op_ = Op::IDLE;
        } else {
          op_ = read_follows(in) ? Op::AXI_READ : Op::AXI_WAIT;
        }
      }
      break;
    case Op::RETIRE:
      if (op_start == Op::RETIRE && !posted_retired) {
        complete(0, ev);
        if (--retire_left_ > 0) op_ = Op::RETIRE;
      }
      break;
    default: break;
  }
  if (stray_ == Stray::PRESENTED && in.axi.ar_ready) stray_ = Stray::ACCEPTED;
  if (op_start != Op::TCM_WAIT && in.tcm.rvalid)
    ev.protocol_error = name_ + ": rvalid without a load accepted the cycle before";

  // CHECKPOINT STREAM
  if (ack_cycle) {
    // Requests accepted in the acknowledge cycle belong to the closing interval,
    // so the shadow is taken at the end of that cycle.
    shadow_ = state();
    for (PostedRead& read : posted_) read.in_shadow = true;
    snap_ack_ = false;
    streaming_ = true;
    stream_pos_ = 0;
    stream_hold_ = stream_delay_ + stream_gap(0);
    snapshots_++;
    ev.snapped = true;
  } else if (streaming_ && stream_hold_ > 0) {
    stream_hold_--;
  } else if (streaming_ && out_.stat.ckpt_valid && in.ctrl.ckpt_ready) {
    if (stream_pos_ == STATE_WORDS - 1) {
      streaming_ = false;
    } else {
      stream_pos_++;
      stream_hold_ = stream_gap(stream_pos_);
    }
  }

  // RESTORE STREAM
  if (out_.stat.restore_ready && in.ctrl.restore_valid) {
    restore_buf_[restore_pos_] = in.ctrl.restore_data;
    if (in.ctrl.restore_last || restore_pos_ == STATE_WORDS - 1) {
      if (restore_pos_ != STATE_WORDS - 1 || !in.ctrl.restore_last)
        ev.protocol_error = name_ + ": restore stream of the wrong length";
      load_state(restore_buf_);
      retire_left_ = 0;
      if (next_log_) log_ = next_log_;
      next_log_ = nullptr;
      start_next_ = false;
      op_ = Op::IDLE;
      restore_pos_ = 0;
      ev.restored = true;
    } else {
      restore_pos_++;
    }
  }

  // HALT AND SNAPSHOT BOUNDARY
  const bool boundary = stray_ == Stray::NONE && (op_ == Op::IDLE || waiting_unaccepted());
  suppress_issue_ = false;
  if (in.ctrl.snap_req && !ack_cycle && !streaming_ && boundary && run_) {
    snap_ack_ = true;
    suppress_issue_ = true;
    if (op_ == Op::TCM_ISSUE) op_ = Op::IDLE;
  }
  if (in.ctrl.halt) {
    if (!halted_ && boundary) halted_ = true;
    if (halted_ && op_ == Op::TCM_ISSUE) op_ = Op::IDLE;
  } else if (halted_) {
    halted_ = false;
    just_released_ = true;
    start_next_ = next_log_ != nullptr;
  }
  halt_ack_ = halted_;

  // PROGRAM SWITCH
  if (start_next_ && op_ == Op::IDLE && !halted_) {
    log_ = next_log_;
    next_log_ = nullptr;
    start_next_ = false;
    load_state(initial_state(*log_, seed_));
    ev.switched = true;
  }

  // NEXT INSTRUCTION
  // Nothing new is issued while a snapshot is requested, so that only a request
  // that was already waiting can be presented in the snap_ack cycle.
  if (op_ == Op::IDLE && run_ && !halted_ && !suppress_issue_ && !in.ctrl.snap_req && stray_ == Stray::NONE)
    issue(ev);
  if (stray_ == Stray::WAITING && op_ != Op::AXI_READ) stray_ = Stray::PRESENTED;

  drive();
  return ev;
}

void CoreHalf::follow_settings(const CoreHalf& other) {
  stream_delay_ = other.stream_delay_;
  stream_gaps_ = other.stream_gaps_;
  se_windows_ = other.se_windows_;
  read_ahead_ = other.read_ahead_;
  posted_reads_ = other.posted_reads_;
  burst_max_ = other.burst_max_;
  bursts_ = other.bursts_;
  b_low_percent_ = other.b_low_percent_;
  r_low_percent_ = other.r_low_percent_;
  hold_b_ready_ = other.hold_b_ready_;
  hold_r_ready_ = other.hold_r_ready_;
}

const BurstOverride* CoreHalf::burst_at(size_t index) const {
  if (!bursts_) return nullptr;
  auto it = bursts_->find(index);
  return it == bursts_->end() ? nullptr : &it->second;
}

bool CoreHalf::ready_low(int percent, uint64_t salt) const {
  if (percent <= 0) return false;
  uint64_t x = ready_clock_ * 4 + salt + seed_ * 0x9e3779b97f4a7c15ull;
  x ^= x >> 30;
  x *= 0xbf58476d1ce4e5b9ull;
  x ^= x >> 27;
  x *= 0x94d049bb133111ebull;
  x ^= x >> 31;
  return int(x % 100) < percent;
}

void CoreHalf::drive() {
  HalfOutputs o;
  o.retire = out_.retire;
  if (in_reset_) {
    out_ = HalfOutputs{};
    return;
  }
  const Insn* insn = index_ < log_->insns.size() ? &log_->insns[index_] : nullptr;
  o.axi.b_ready = !hold_b_ready_ && !ready_low(b_low_percent_, 1);
  o.axi.r_ready = !hold_r_ready_ && !ready_low(r_low_percent_, 2);
  if (insn && op_ == Op::TCM_ISSUE) {
    o.tcm.valid = true;
    o.tcm.write = insn->store;
    o.tcm.addr = ((insn->addr - TCM_BASE) >> 3) & 0x7fff;
    if (insn->store) {
      o.tcm.wdata = lane_data(insn->addr, x_[insn->rs2]);
      o.tcm.strb = lane_strb(insn->addr, insn->size);
    }
  }
  if (insn && op_ == Op::AXI_WRITE) {
    AxiAx aw;
    aw.addr = insn->addr;
    aw.size = insn->size == 8 ? 3 : insn->size == 4 ? 2 : insn->size == 2 ? 1 : 0;
    aw.len = 0;
    aw.burst = 1;
    if (burst_beats_ > 1) {
      aw.addr = insn->addr & ~7ull;
      aw.size = 3;
      aw.len = burst_beats_ - 1;
    }
    o.axi.aw = aw;
    o.axi.aw_valid = !aw_done_;
    // after the last beat its fields stay on the channel
    int beat = w_beats_ < burst_beats_ ? w_beats_ : burst_beats_ - 1;
    const Insn& store = log_->insns[std::min(index_ + size_t(beat), log_->insns.size() - 1)];
    o.axi.w_data = lane_data(store.addr, x_[store.rs2]);
    o.axi.w_strb = lane_strb(store.addr, store.size);
    o.axi.w_last = beat == burst_beats_ - 1;
    o.axi.w_valid = !w_done_;
    if (const BurstOverride* burst = burst_at(index_)) {
      o.axi.aw = burst->ax;
      size_t k = size_t(beat);
      o.axi.w_data = k < burst->data.size() ? burst->data[k] : 0;
      o.axi.w_strb = k < burst->strb.size() ? burst->strb[k] : 0;
    }
  }
  if (op_ == Op::AXI_READ && read_index() < log_->insns.size()) {
    const Insn& read = log_->insns[read_index()];
    AxiAx ar;
    ar.id = read_ahead_ > 1 ? read_index() & 3 : 0;
    ar.addr = read.addr;
    ar.size = read.size == 8 ? 3 : read.size == 4 ? 2 : read.size == 2 ? 1 : 0;
    ar.burst = 1;
    if (const BurstOverride* burst = burst_at(read_index())) ar = burst->ax;
    o.axi.ar = ar;
    o.axi.ar_valid = true;
  } else if (stray_ == Stray::PRESENTED) {
    o.axi.ar = stray_ar_;
    o.axi.ar_valid = true;
  }
  o.stat.halt_ack = halt_ack_;
  o.stat.snap_ack = snap_ack_;
  const bool streaming = streaming_ && stream_hold_ == 0 && !shadow_waits();
  o.stat.ckpt_valid = streaming;
  o.stat.ckpt_last = streaming && stream_pos_ == STATE_WORDS - 1;
  o.stat.ckpt_data = streaming ? shadow_[stream_pos_] : 0;
  o.stat.restore_ready = halted_;
  out_ = o;
}
