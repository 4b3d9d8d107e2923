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

  // PROGRAM VIEW
  std::vector<uint64_t> tcm_at(size_t index) const;
  ArchState state_at(size_t index) const;
  std::vector<DeviceWrite> writes_before(size_t index) const;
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
  std::map<size_t, uint64_t> fifo_values_;  // value seen by each of them
};

// Error pin expectation: edges at D+3 of every fault event, then the pattern
class PinModel {
 public:
  enum class Kind { NONE, RECOVERABLE, FATAL };
  void event(uint64_t pin_cycle, Kind kind) {
    start_ = pin_cycle;
    kind_ = kind;
  }
  Kind kind() const { return kind_; }
  uint64_t start() const { return start_; }
  // toggle cycles are start + k * half_period
  int half_period() const { return kind_ == Kind::FATAL ? 2 : 8; }

 private:
  Kind kind_ = Kind::NONE;
  uint64_t start_ = 0;
};

uint32_t slot_crc(const std::vector<uint64_t>& words, uint64_t header0);
