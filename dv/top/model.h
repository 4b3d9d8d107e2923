#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "core_half.h"
#include "devices.h"
#include "spike_log.h"

// Transaction-level reference model of the block. It knows the program (the
// Spike log and the TCM image) and predicts what the block must show at its
// ports: memory and state after a rollback, the writes and side-effecting reads
// the peripheral sees, and the error pin.
class RefModel {
 public:
  RefModel(const SpikeLog& log, const std::vector<uint8_t>& image, uint64_t core_seed);

  // a reset of the block restarts the program, and its reads with it
  void restart() { fifo_values_.clear(); }
  // The value that the load at index must return, for a device register whose
  // reads the Spike log cannot know
  void expect_load(size_t index, uint64_t value) { known_loads_[index] = value; }

  // PROGRAM VIEW
  std::vector<uint64_t> tcm_at(size_t index) const;
  ArchState state_at(size_t index) const;
  std::vector<DeviceWrite> writes_before(size_t index) const;
  size_t write_count_before(size_t index) const;
  size_t fifo_reads_before(size_t index) const;
  size_t fifo_read_index(size_t rank) const { return rank < fifo_index_.size() ? fifo_index_[rank] : ~size_t(0); }

  // CHECKS, each returns an empty string when the outcome is the predicted one
  std::string check_retire(size_t index, uint64_t value);
  std::string check_device_writes(const std::vector<DeviceWrite>& seen, size_t committed_index,
                                  bool committed_known) const;
  std::string check_fifo(const std::vector<uint64_t>& pops, size_t reached_index) const;
  std::string check_restore(const ArchState& restored, size_t committed_index) const;
  std::string check_tcm(const std::vector<uint64_t>& mem, size_t index) const;

 private:
  const SpikeLog& log_;
  std::vector<uint8_t> image_;
  uint64_t core_seed_;
  std::vector<size_t> fifo_index_;          // log indices of side-effecting reads
  std::vector<DeviceWrite> writes_;         // peripheral writes of the whole program
  std::vector<size_t> write_index_;         // log index of each of them
  std::map<size_t, uint64_t> fifo_values_;  // value seen by each of them
  std::map<size_t, uint64_t> known_loads_;
};

// Error pin expectation: edges at D+3 of every fault event, then the pattern
class PinModel {
 public:
  enum class Kind { NONE, RECOVERABLE, FATAL };
  void event(uint64_t pin_cycle, Kind kind) {
    start_ = pin_cycle;
    kind_ = kind;
    events_.push_back({pin_cycle, kind, 0});
  }
  // the rollback of the last event released the main
  void released(uint64_t cycle) {
    if (!events_.empty()) events_.back().release = cycle;
  }
  Kind kind() const { return kind_; }
  uint64_t start() const { return start_; }
  // toggle cycles are start + k * half_period
  int half_period() const { return kind_ == Kind::FATAL ? 2 : 8; }
  // Every edge of the events so far, up to and including cycle until. A
  // recoverable pattern ends after its release (release stands in for the last
  // event's when that is not given), and settle_edge says whether an inversion
  // in the settle cycle itself is made.
  std::vector<uint64_t> edges(uint64_t until, uint64_t release, bool settle_edge) const;

 private:
  struct Event {
    uint64_t start;
    Kind kind;
    uint64_t release;
  };
  Kind kind_ = Kind::NONE;
  uint64_t start_ = 0;
  std::vector<Event> events_;
};

// SELF-TEST
// Targets in injection order: the eight comparator slices, then the four
// guardian channels. Injection k of a self-test is in cycle A+3+k, where A is
// the main's snap_ack cycle.
enum SelftestTarget {
  ST_AW, ST_AR, ST_W, ST_READY, ST_TCM, ST_RETIRE, ST_CAN, ST_CKPT,
  ST_GUARD0, ST_GUARD1, ST_GUARD2, ST_GUARD3, ST_TARGETS
};
extern const char* const SELFTEST_TARGET_NAMES[ST_TARGETS];

// Fault outputs of one self-test miss
struct MissOutcome {
  bool fatal = false;       // fatal in S (CAUSE_SELFTEST)
  bool rollback = false;    // a rollback starts in S
  bool escalates = false;   // that rollback escalates in S+1 (CAUSE_RB_REPEAT)
  uint64_t seen = 0;        // S = T+2
  uint64_t pin = 0;         // first err_o edge, S+1
  uint64_t fatal_pin = 0;   // err_o edge of the fatal pattern, 0 without one
  uint32_t cause = 0;       // FAULT_CAUSE afterwards
  uint32_t irq_status = 0;  // IRQ_STATUS bits the miss sets
  int cnt_rollback = 0;     // CNT_ROLLBACK increment
  int cnt_mismatch = 0;     // CNT_MISMATCH increment
};

// Bit rotation and repeat rule. P counts the self-tested checkpoints that
// committed since reset, and each slice or channel has a repeat flag.
class SelftestModel {
 public:
  static int width(int target);
  static uint64_t inject_cycle(uint64_t snap_ack, int target) { return snap_ack + 3 + target; }
  // bit of the packed port value (axi_req_t, tcm_req_t, retire_t, core_stat_t
  // or the CAN TX vector) that holds bit b of a slice
  static int port_bit(int target, int bit);

  void reset() {
    passed_ = 0;
    flags_ = 0;
  }
  uint64_t passed() const { return passed_; }
  int bit(int target) const { return int(passed_ % uint64_t(width(target))); }
  bool repeat_flag(int target) const { return (flags_ >> target) & 1; }

  // a self-tested checkpoint committed, so every check passed
  void commit() {
    passed_++;
    flags_ = 0;
  }
  void pass(int target) { flags_ &= ~(1u << target); }
  // a miss of the injection in cycle inject; rollbacks is the count of released
  // rollbacks to the last committed checkpoint
  MissOutcome miss(int target, uint64_t inject, bool rollback_mode, unsigned rollbacks, unsigned rb_limit);

 private:
  uint64_t passed_ = 0;
  uint32_t flags_ = 0;
};

uint32_t slot_crc(const std::vector<uint64_t>& words, uint64_t header0);

// SLOT CONTENT
// The words of each slot as the checkpoint streams left them, and the sequence
// numbers. A slot keeps the header of its last commit until header word 0 of a
// later checkpoint is written, so it stays valid while every word written since
// then equals the committed one. A slot that holds no commit seen since the
// model's reset, or that a test spoiled, is not valid.
class SlotModel {
 public:
  // what a slot check finds
  struct Check {
    bool valid[2] = {false, false};
    uint32_t seq[2] = {0, 0};  // SLOTn_SEQ, 0 for an invalid slot
    int newest = -1;           // -1 with no valid slot
    int torn = 0;              // CNT_TORN increments
    uint32_t next_seq = 1;
    int target = 0;
  };

  void reset();  // nothing known, as at power-up
  void spoil(int slot);  // an uncorrectable word put into the slot by the test
  // snap_req rises: the checkpoint takes the next sequence number and the target
  void request();
  // snap_ack of the main: the stream goes to the slot without the newest commit
  void snap();
  void word(uint64_t data);  // a stream word accepted from the main
  void header0();            // header word 0 of the target was written
  void commit(int slot);     // header word 1 of the slot was written
  // A rollback restores the newest commit alone and abandons a checkpoint in
  // progress. It returns the CNT_TORN increment, 1 when the abandoned checkpoint
  // had its snap_ack. The caller leaves out a snap_ack in the rollback start
  // cycle, which the block discards.
  int rollback();
  // rst_ni: a checkpoint in progress is lost and the slot check runs
  Check block_reset();

  int target() const { return newest_ < 0 ? 0 : 1 - newest_; }
  int newest() const { return newest_; }
  bool in_progress() const { return in_progress_; }
  uint32_t sequence() const { return current_seq_; }  // of the last request
  uint32_t next_seq() const { return next_seq_; }
  bool torn(int slot) const;
  uint32_t seq(int slot) const { return seq_[slot]; }
  static bool newer(uint32_t a, uint32_t b) { return a - b >= 1 && a - b <= 0x7fffffffu; }

 private:
  std::vector<uint64_t> words_[2], committed_[2];
  bool known_[2] = {false, false};
  bool spoiled_[2] = {false, false};
  bool header0_[2] = {false, false};
  uint32_t seq_[2] = {0, 0};
  int newest_ = -1;
  int slot_ = 0;
  size_t position_ = 0;
  bool in_progress_ = false;
  bool acked_ = false;
  uint32_t current_seq_ = 0;
  uint32_t next_seq_ = 1;
};

// AXI4 BURSTS
// Address of beat n of a burst as AXI4 defines it for FIXED, INCR and WRAP, and
// the byte lanes of a 64-bit bus that the beat may use. A WRAP burst must start
// aligned to its size and have 2, 4, 8 or 16 beats.
uint64_t axi_beat_addr(const AxiAx& ax, int beat);
uint64_t axi_beat_lanes(const AxiAx& ax, int beat);
bool axi_wrap_legal(const AxiAx& ax);
// Address bits 11:0 of beat n of a CAN window burst. A burst outside AXI4's
// rules (reserved type 3, a WRAP of another length or unaligned) is stepped as
// INCR, a SIZE above 3 as it stands, and the step wraps within the 4 KiB.
uint64_t window_beat_addr(const AxiAx& ax, int beat);
// Byte lanes of a 64-bit bus that a beat of 2^size bytes at addr may use
uint64_t axi_lanes(uint64_t addr, uint64_t size);

// HELD WRITE BEATS
// A peripheral write as the core halves issue it
struct ProgramWrite {
  size_t first = 0;  // log index of its first store
  int beats = 1;
  uint64_t addr = 0;  // AWADDR
};
// Every peripheral write of the program, in issue order, with stores joined
// into bursts of up to max_beats (1 for single-beat writes)
std::vector<ProgramWrite> program_writes(const SpikeLog& log, int max_beats);

// Beat RAM words, upsets and what the release of the held writes shows. Writes
// are numbered in acceptance order from the first one after reset, with no drop.
class HeldBeatModel {
 public:
  static constexpr int WORDS = 128;
  static constexpr int MAX_BURST = 16;
  static constexpr int STRB_BIT = 64;   // {check, strb, data} word layout
  static constexpr int CHECK_BIT = 72;
  static constexpr int WORD_BITS = 80;

  explicit HeldBeatModel(const std::vector<ProgramWrite>& writes) : writes_(writes) {}
  const std::vector<ProgramWrite>& writes() const { return writes_; }

  // beat RAM word of a beat, -1 for a write that stores no beats (error burst)
  int word(size_t write, int beat) const;
  void flip(size_t write, int beat, int bit);
  void clear_flips() { flips_.clear(); }

  // Release of writes first to last - 1, in release order
  struct Release {
    size_t leave = 0;        // writes that leave in full, from first
    int corrected = 0;       // CNT_CORRECTED increments
    bool uncorrectable = false;
    size_t bad_write = 0;    // write with the uncorrectable beat
    int bad_beat = 0;
    std::string unspecified;  // upsets the specification gives no outcome for
  };
  Release release(size_t first, size_t last) const;

  // Timing when the write is the first to leave from cycle r with no older
  // write waiting: the command is taken in r, beat i is read in r+2+i and seen
  // by fault collection in E = r+i+5, and the AW is presented in r+AWLEN+6
  static uint64_t seen_cycle(uint64_t r, int beat) { return r + uint64_t(beat) + 5; }
  static uint64_t aw_cycle(uint64_t r, int beats) { return r + uint64_t(beats) + 5; }
  // R in rollback mode, from L, the cycle of the main's accepted ckpt_last word:
  // the commit is in L+8 and R follows it
  static uint64_t rollback_release(uint64_t last_word) { return last_word + 9; }

 private:
  std::vector<ProgramWrite> writes_;
  std::map<std::pair<size_t, int>, std::pair<uint64_t, uint64_t>> flips_;  // low and high bits
};

// HELD WRITE COMMANDS
// Upsets in the command words and beats of held writes, and the release that
// follows. Writes are numbered in acceptance order from reset, error bursts
// included, with no drop.
class HeldCommandModel {
 public:
  static constexpr int ENTRIES = 32;
  static constexpr int WORD_BITS = 80;

  static int entry(size_t write) { return int(write % ENTRIES); }
  void flip_command(size_t write, int bit);
  void flip_beat(size_t write, int beat, int bit);
  void clear() {
    commands_.clear();
    beats_.clear();
  }

  // Release of writes first to last - 1, with beats[k] beats for write k
  struct Release {
    size_t leave = 0;  // writes that leave in full, from first
    int corrected = 0;  // CNT_CORRECTED increments
    bool uncorrectable = false;
    size_t bad_write = 0;
    bool bad_command = false;  // the release stops at a command, not at a beat
    std::string unspecified;   // upsets whose outcome depends on timing the model leaves out
  };
  Release release(const std::vector<int>& beats, size_t first, size_t last) const;

 private:
  using Flips = std::pair<uint64_t, uint64_t>;  // low and high bits
  static void toggle(Flips& flips, int bit);
  static int count(const Flips& flips);
  std::map<size_t, Flips> commands_;
  std::map<std::pair<size_t, int>, Flips> beats_;
};

// VOTING
// Compare pairs of voting mode, in the order of flm_pair_e, and the odd half
// as VOTE_STATUS reports it (flm_odd_e)
enum VotePair { PAIR_MAIN_CHK, PAIR_MAIN_THD, PAIR_CHK_THD, NUM_PAIRS };
enum OddHalf { ODD_NONE = 0, ODD_CHECKER = 1, ODD_THIRD = 2 };

enum class VoteOutcome { NONE, OUTVOTE, ROLLBACK, FATAL };
extern const char* const VOTE_OUTCOME_NAMES[4];

// Decision of one event and the state it leaves. A fault is given as the
// compared slices in which each half drives a value that differs from the
// fault-free one in cycle D (bit k for slice k of the Slice order, the main's
// value as the comparator sees it, two cycles late). Two halves that both
// differ in one slice are taken to differ from each other.
class VoteModel {
 public:
  static constexpr int CAN_SLICE = 6;  // S_CAN, kept out of the odd-half decision

  // the pairs whose stage-2 flags are set, as a mask of VotePair bits
  uint32_t flags(const uint32_t slices[3]) const;
  VoteOutcome decide(const uint32_t slices[3], OddHalf* odd = nullptr) const;

  // STATE
  void reset() { *this = VoteModel{}; }
  void outvote(OddHalf odd) {
    mismatches_++;
    odd_out_ = odd;
    last_odd_ = odd;
    resync_ = true;
    voted_++;
  }
  // the resynchronization released the halves with all three pairs re-armed
  void resync_done() {
    odd_out_ = ODD_NONE;
    resync_ = false;
  }
  // A rollback restores all three halves and cancels a pending resynchronization.
  // From its re-arm to its release every mismatch is fatal. A self-test miss is
  // no comparator mismatch and is not counted as one.
  void rollback_start(bool mismatch = true) {
    mismatches_ += mismatch;
    odd_out_ = ODD_NONE;
    resync_ = false;
    in_rollback_ = true;
    rollbacks_++;
  }
  void rollback_released() { in_rollback_ = false; }

  bool resync_pending() const { return resync_; }
  OddHalf odd_out() const { return odd_out_; }
  uint32_t cnt_voted() const { return voted_; }
  uint32_t cnt_rollback() const { return rollbacks_; }
  uint32_t cnt_mismatch() const { return mismatches_; }
  // VOTE_STATUS: [1:0] last odd half, [2] resynchronization pending or under way,
  // [3] an odd half is out of the compare
  uint32_t vote_status() const {
    return uint32_t(last_odd_) | (resync_ ? 4u : 0u) | (odd_out_ != ODD_NONE ? 8u : 0u);
  }

 private:
  OddHalf odd_out_ = ODD_NONE, last_odd_ = ODD_NONE;
  bool resync_ = false, in_rollback_ = false;
  uint32_t voted_ = 0, rollbacks_ = 0, mismatches_ = 0;
};

// Self-test of voting mode: 32 injections, one per cycle in T = A+3+k. The first
// twelve are those of the lockstep modes (the main-checker tree of every slice,
// then the guardians' checker inputs), then every slice in the main-third tree,
// every slice in the checker-third tree and the guardians' third inputs. The
// injections into the two trees of an odd half out of the compare are not made,
// and their cycles stay empty.
constexpr int VOTE_INJECTIONS = 32;
struct VoteInjection {
  int target;     // SelftestTarget
  VotePair pair;  // for a guardian, PAIR_MAIN_CHK is the checker input and PAIR_MAIN_THD the third
  bool made;
};
std::vector<VoteInjection> vote_selftest_order(OddHalf odd_out);
