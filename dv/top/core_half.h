#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "ports.h"
#include "spike_log.h"

constexpr int STATE_WORDS = 96;
constexpr int STATE_PC = 32;
constexpr int STATE_INDEX = 33;
constexpr int STATE_INSTRET = 34;

using ArchState = std::array<uint64_t, STATE_WORDS>;

// Beats of the write burst that starts at the store at index: the run of
// consecutive peripheral stores to consecutive doublewords of one 4 KiB page,
// at most max_beats long
size_t store_burst(const SpikeLog& log, size_t index, int max_beats);

// A peripheral access of the program issued as a burst of the testbench's
// choice: the AW or AR fields, and for a write the data and strobes of each beat
struct BurstOverride {
  AxiAx ax;
  std::vector<uint64_t> data, strb;
};

// Inputs of a half in one cycle, as driven by the block
struct HalfInputs {
  bool rst_n = false;
  CoreCtrl ctrl;
  TcmRsp tcm;
  AxiRsp axi;
};

// Outputs of a half, registered
struct HalfOutputs {
  TcmReq tcm;
  AxiReq axi;
  Retire retire;
  CoreStat stat;
};

// Events of one clock edge, for the scoreboards
struct HalfEvents {
  bool retired = false;
  size_t index = 0;
  uint64_t value = 0;
  bool snapped = false;
  bool shadow_filled = false;  // a posted load wrote its value into the last snapshot
  bool restored = false;
  bool started = false;  // first instruction after a reset or a release
  bool tcm_store = false;
  uint64_t tcm_addr = 0, tcm_data = 0, tcm_strb = 0;
  bool axi_write = false;
  uint64_t axi_addr = 0, axi_data = 0, axi_strb = 0;
  bool fifo_read = false;
  bool read_answer = false;  // an AXI4 read answered to this half
  bool fifo_answer = false;  // the same, for the side-effecting window
  bool switched = false;     // started the program given to switch_program
  bool tcm_unanswered = false;  // no rvalid in the cycle after an accepted load
  std::string protocol_error;
};

// A core half that replays a Spike commit log. Register writes come from the
// log except for loads, which take the data returned by the block, and store
// data comes from the register file, so a corrupted register or TCM word
// reaches the outputs.
class CoreHalf {
 public:
  CoreHalf(const char* name, const SpikeLog& log, uint64_t seed);

  const HalfOutputs& outputs() const { return out_; }
  HalfEvents clock(const HalfInputs& in);

  ArchState state() const;
  ArchState shadow() const { return shadow_; }
  static ArchState initial_state(const SpikeLog& log, uint64_t seed);

  // fault hooks
  void flip_state_bit(int word, int bit);
  void flip_shadow_bit(int word, int bit);

  size_t index() const { return index_; }
  uint64_t snapshots() const { return snapshots_; }
  int stream_pos() const { return streaming_ && stream_hold_ == 0 && !shadow_waits() ? stream_pos_ : -1; }
  void set_stream_delay(int cycles) { stream_delay_ = cycles; }
  // the stream that waits for its delay starts in the next cycle
  void end_stream_delay() {
    if (streaming_ && stream_pos_ == 0) stream_hold_ = 0;
  }
  // ckpt_valid held at 0 for this many cycles before the given words of every
  // stream, word 0 included (after the stream delay)
  void set_stream_gaps(const std::map<int, int>& gaps) { stream_gaps_ = gaps; }
  void set_se_windows(bool active) { se_windows_ = active; }
  bool halted() const { return halted_; }
  bool running() const { return run_ && !halted_; }
  bool in_reset() const { return in_reset_; }
  const SpikeLog& log() const { return *log_; }

  // Another program for the half. A restore continues it at the restored index.
  // Without a restore, the half starts it from its first instruction once it has
  // been released from a halt and has no request left.
  void switch_program(const SpikeLog* log) { next_log_ = log; }

  // Loads to the peripheral that follow one another in the program are issued
  // without waiting for the earlier responses, up to this many at once.
  void set_read_ahead(int reads) { read_ahead_ = reads < 1 ? 1 : reads; }

  // Single-beat peripheral loads do not stall the half. Once its AR is accepted a
  // load leaves the pipeline, younger instructions go on, and the load retires and
  // writes its register when its R beat comes, matched by ID. A younger store, TCM
  // load or writer of a waiting register waits for every such load. A snapshot
  // taken meanwhile follows the loads, so its stream starts once they are answered.
  void set_posted_reads(bool on) { posted_reads_ = on; }

  // Peripheral stores that form a run (see store_burst) are issued as one INCR
  // burst of up to this many beats, answered by one B. Its instructions then
  // retire one per cycle.
  void set_burst_writes(int beats) { burst_max_ = beats < 1 ? 1 : beats; }
  int reads_outstanding() const { return int(reads_.size() + posted_.size()); }

  // b_ready and r_ready held at 0 from the next cycle until released
  void hold_ready(bool b, bool r) {
    hold_b_ready_ = b;
    hold_r_ready_ = r;
  }

  // b_ready and r_ready are 0 in about this share of cycles. The pattern is drawn
  // from the half's own count of cycles out of reset, so the checker repeats the
  // main's pattern STAGGER cycles later.
  void set_ready_low(int b_percent, int r_percent) {
    b_low_percent_ = b_percent;
    r_low_percent_ = r_percent;
  }

  // An AR of no instruction, presented once the AR channel is free. Its
  // response is waited for before anything else, so the half never again
  // reaches an instruction boundary.
  void inject_read(uint64_t addr) {
    stray_ar_ = AxiAx{};
    stray_ar_.addr = addr;
    stray_ar_.size = 3;
    stray_ar_.burst = 1;
    stray_ = Stray::WAITING;
  }
  bool stray_presented() const { return stray_ == Stray::PRESENTED; }

  // Peripheral stores and loads at these log indices are issued with the
  // table's burst instead of their own single beat. A write retires its one
  // instruction at the B, and a read at its last R beat, with one read
  // outstanding at a time. The table must outlive the half.
  void set_bursts(const std::map<size_t, BurstOverride>* table) { bursts_ = table; }

  // Every setting above of another half, taken over each cycle by a half that
  // sees the same inputs (the third half follows the checker's)
  void follow_settings(const CoreHalf& other);

 private:
  // TCM_LOST: a load got no rvalid, and the half waits for its reset
  enum class Op { IDLE, EXEC, TCM_ISSUE, TCM_WAIT, TCM_LOST, AXI_WRITE, AXI_BWAIT, AXI_READ, AXI_WAIT, RETIRE };
  enum class Stray { NONE, WAITING, PRESENTED, ACCEPTED };

  void reset_state();
  void load_state(const ArchState& s);
  bool waiting_unaccepted() const;
  size_t read_index() const { return index_ + reads_.size(); }  // instruction of the presented AR
  bool read_follows(const HalfInputs& in) const;
  void issue(HalfEvents& ev);
  void complete(uint64_t value, HalfEvents& ev);
  bool waits_for_posted(const Insn& insn) const;
  void retire_posted(size_t slot, uint64_t data, HalfEvents& ev);
  bool shadow_waits() const;
  void drive();

  std::string name_;
  const SpikeLog* log_;
  const SpikeLog* next_log_ = nullptr;
  uint64_t seed_;
  HalfOutputs out_;

  bool in_reset_ = true;
  bool run_ = false;
  bool halted_ = false;
  bool halt_ack_ = false;
  size_t index_ = 0;
  std::array<uint64_t, 32> x_{};
  std::array<uint64_t, STATE_WORDS - STATE_INSTRET> extra_{};
  Op op_ = Op::IDLE;
  bool aw_done_ = false, w_done_ = false;
  int burst_max_ = 1;
  int burst_beats_ = 1;  // of the write in progress
  int w_beats_ = 0;      // W beats accepted
  int retire_left_ = 0;  // burst instructions still to retire after the B
  bool suppress_issue_ = false;
  int outstanding_b_ = 0;
  std::deque<uint64_t> reads_;  // IDs of the accepted reads, oldest first
  int read_ahead_ = 1;
  struct PostedRead {
    size_t index;
    uint64_t id;
    bool in_shadow;  // older than the last snapshot
  };
  std::deque<PostedRead> posted_;  // accepted loads that have left the pipeline, oldest first
  bool posted_reads_ = false;
  Stray stray_ = Stray::NONE;
  AxiAx stray_ar_;
  bool start_next_ = false;  // released with a program switch armed
  const std::map<size_t, BurstOverride>* bursts_ = nullptr;
  const BurstOverride* burst_at(size_t index) const;
  int r_beats_left_ = 0;  // R beats before the last one of an overridden read

  bool snap_ack_ = false;
  bool streaming_ = false;
  int stream_pos_ = 0;
  int stream_delay_ = 0;  // cycles between snap_ack and the first stream word
  std::map<int, int> stream_gaps_;  // cycles without a word before a word
  int stream_gap(int word) const {
    auto it = stream_gaps_.find(word);
    return it == stream_gaps_.end() ? 0 : it->second;
  }
  int stream_hold_ = 0;
  uint64_t snapshots_ = 0;
  ArchState shadow_{};

  int restore_pos_ = 0;
  ArchState restore_buf_{};
  bool just_released_ = false;
  bool se_windows_ = false;  // side-effecting windows apply (rollback mode)

  // RESPONSE BACKPRESSURE
  bool ready_low(int percent, uint64_t salt) const;
  int b_low_percent_ = 0, r_low_percent_ = 0;
  bool hold_b_ready_ = false, hold_r_ready_ = false;
  uint64_t ready_clock_ = 0;  // cycles out of reset
};
