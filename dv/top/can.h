#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

struct CanFrame {
  uint32_t id = 0;
  std::vector<uint8_t> data;
};

// Stuffed bit sequence of a classical base frame, from SOF to the end of EOF,
// with the index of the ACK slot.
std::vector<int> can_frame_bits(const CanFrame& frame, int* ack_slot);

// Clocks from a copy's bit start on its TX to the same bit start of the
// harness's bus node coming back on the copy's RX: STAGGER, four cycles to the
// bus, four back to can_rxd_i and the two-flop synchronizer.
constexpr int CAN_LOOP_CLOCKS = 12;
constexpr int CAN_INTERMISSION_BITS = 3;

// Resynchronization on a recessive-to-dominant edge of a node's RX in the clock
// at phase of its bit (0 is the first clock), as ISO 11898-1 gives it in quanta:
// within the jump width the next clock starts a bit, beyond it phase segment 1 is
// lengthened or phase segment 2 shortened by the jump width. A late edge is
// ignored while the node sends dominant. Every such edge is the one
// synchronization of its bit, also when it moves nothing.
struct CanSync {
  enum Kind { NONE, RESTART, LENGTHEN, SHORTEN } kind = NONE;
  int clocks = 0;
  bool late = false;  // before or at the sample point
};
CanSync can_resync(int phase, int bit_clocks, int sample_clock, int quantum, int sjw_quanta, bool sending_dominant);
// Clocks by which the grid origin moves, the bit's start being phase clocks back
int can_resync_shift(const CanSync& sync, int phase, int bit_clocks);

// A controller copy that only transmits: it starts a frame after its own RX
// has been idle for eleven bits and its start cycle has come, checks each bit
// it sends, and drops the frame on a bit error. It resynchronizes on the
// recessive-to-dominant edges of its RX while it sends, the ACK included.
class CanCopy {
 public:
  CanCopy(int clocks_per_bit) { set_bit_clocks(clocks_per_bit); }
  // Sixteen quanta per bit, the sample point after 12 of them and a jump width
  // of one quantum, as CAN_BTc sets them in the tests
  void set_bit_clocks(int clocks) {
    bit_clocks_ = clocks;
    quantum_ = clocks / 16 > 0 ? clocks / 16 : 1;
    sample_clock_ = clocks * 12 / 16 - 1;
  }
  void set_sjw(int quanta) { sjw_quanta_ = quanta; }
  int sjw_clocks() const { return sjw_quanta_ * quantum_; }
  int quantum() const { return quantum_; }
  void queue(const CanFrame& frame, uint64_t start_cycle) { pending_.push_back({frame, start_cycle}); }
  int tx() const { return tx_; }
  void clock(uint64_t cycle, int rx, bool restart);
  bool sending() const { return sending_; }
  size_t pending() const { return pending_.size(); }
  std::vector<CanFrame> sent, failed;
  int bit_errors = 0;
  void flip_next_bit() { flip_ = true; }
  // Invert one bit of the next frame sent, counted from SOF, where the three
  // intermission bits follow the last EOF bit
  void flip_bit(size_t index) { flip_index_ = int(index); }
  // Dominant TX for a number of clocks from a cycle, whatever the copy sends
  void glitch(uint64_t first, uint64_t clocks) {
    glitch_first_ = first;
    glitch_end_ = first + clocks;
  }
  // Bit index of the next frame ends clocks early, as after a resynchronization on an
  // edge that the guardian does not see
  void shorten_bit(size_t index, int clocks) {
    short_bit_ = int(index);
    short_clocks_ = clocks;
  }
  // The same, offset clocks after the start of bit index of the next frame
  void glitch_in_bit(size_t index, int offset, int clocks) {
    pulse_bit_ = int(index);
    pulse_offset_ = offset;
    pulse_clocks_ = clocks;
  }
  // A pending frame starts right after the intermission, as ISO 11898-1 has an
  // error-active node do, instead of after eleven recessive bits
  bool back_to_back = false;
  // Origin of the current frame's bit grid on this copy's TX: the first cycle of
  // SOF, moved by every resynchronization since. Its length in bits counts the
  // intermission, and is 0 once a restart has ended the frame.
  uint64_t frame_start = 0;
  size_t frame_length = 0;
  // bit starts of the current frame on this copy's TX, intermission included
  std::vector<uint64_t> bit_starts;
  struct Resync {
    uint64_t cycle;
    size_t bit;
    int shift;
  };
  std::vector<Resync> resyncs;

 private:
  struct Job {
    CanFrame frame;
    uint64_t start;
  };
  void step(uint64_t cycle, int rx, bool restart);
  void start_frame(uint64_t cycle);
  void end_frame();
  uint64_t glitch_first_ = 0, glitch_end_ = 0;
  int pulse_bit_ = -1, pulse_offset_ = 0, pulse_clocks_ = 0;
  int short_bit_ = -1, short_clocks_ = 0;
  int bit_clocks_ = 80, quantum_ = 5, sample_clock_ = 59, sjw_quanta_ = 1;
  std::deque<Job> pending_;
  std::vector<int> bits_;
  size_t frame_bits_ = 0;  // SOF to the last EOF bit
  int ack_slot_ = 0;
  bool sending_ = false;
  bool intermission_ = false;
  size_t bit_ = 0;
  int phase_ = 0;
  int bit_end_ = 80;  // length of the current bit after resynchronization
  int sample_at_ = 59;
  int last_rx_ = 1;
  int sampled_rx_ = 1;       // RX at the last sample point
  bool synchronized_ = false;  // a synchronization edge since the last sample point
  int idle_clocks_ = 0;
  int tx_ = 1;
  bool flip_ = false;
  int flip_index_ = -1;
  bool flipped_bit_ = false;
};

// Another node on the bus: samples after hard sync on SOF, destuffs, drives the
// ACK slot and records every frame it read in full.
class CanNode {
 public:
  CanNode(int clocks_per_bit) : bit_clocks_(clocks_per_bit) {}
  void set_bit_clocks(int clocks) { bit_clocks_ = clocks; }
  int tx() const { return tx_; }
  void clock(int bus);
  std::vector<CanFrame> received;
  int stuff_errors = 0;
  // Clocks from the transmitting copies' ACK slot start to the ACK's falling edge
  // on their RX, negative when it comes early. The node's own timing gives the
  // loop delay.
  int ack_offset = CAN_LOOP_CLOCKS;

 private:
  void sample(int bit);
  uint64_t now_ = 0;
  uint64_t ack_start_ = 0, ack_end_ = 0;
  int bit_clocks_;
  int tx_ = 1;
  int last_bus_ = 1;
  int idle_clocks_ = 0;
  bool active_ = false;
  int phase_ = 0;
  int run_ = 0, run_value_ = -1;
  std::vector<int> fields_;  // destuffed bits
  int ack_countdown_ = -1;
  int expected_ = 0;
  int after_crc_ = -1;
};

// VCD capture of the TXD and RXD pins, one time unit per clock
class PinVcd {
 public:
  bool open(const std::string& path, int channels);
  void sample(uint64_t cycle, const int* txd, const int* rxd);
  void close();

 private:
  FILE* file_ = nullptr;
  int channels_ = 0;
  uint64_t last_cycle_ = 0;
  std::vector<int> last_txd_, last_rxd_;
};
