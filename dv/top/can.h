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

// A controller copy that only transmits: it starts a frame after its own RX
// has been idle for eleven bits and its start cycle has come, checks each bit
// it sends, and drops the frame on a bit error.
class CanCopy {
 public:
  CanCopy(int clocks_per_bit) : bit_clocks_(clocks_per_bit) {}
  void set_bit_clocks(int clocks) { bit_clocks_ = clocks; }
  void queue(const CanFrame& frame, uint64_t start_cycle) { pending_.push_back({frame, start_cycle}); }
  int tx() const { return tx_; }
  void clock(uint64_t cycle, int rx, bool restart);
  bool sending() const { return sending_; }
  size_t pending() const { return pending_.size(); }
  std::vector<CanFrame> sent, failed;
  int bit_errors = 0;
  void flip_next_bit() { flip_ = true; }
  // first cycle of the current frame's SOF on this copy's TX, and its length in bits
  // (0 once a restart has ended the frame)
  uint64_t frame_start = 0;
  size_t frame_length = 0;

 private:
  struct Job {
    CanFrame frame;
    uint64_t start;
  };
  int bit_clocks_;
  std::deque<Job> pending_;
  std::vector<int> bits_;
  int ack_slot_ = 0;
  bool sending_ = false;
  size_t bit_ = 0;
  int phase_ = 0;
  int idle_clocks_ = 0;
  int tx_ = 1;
  bool flip_ = false;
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

 private:
  void sample(int bit);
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
