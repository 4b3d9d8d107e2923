#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "ports.h"
#include "spike_log.h"

// TCM MACRO
// One read and one write port, read data registered and held until the next read.
class TcmMacro {
 public:
  TcmMacro() : mem(32768, 0) {}
  void load_image(const std::vector<uint8_t>& image);
  uint64_t rdata() const { return rdata_; }
  void clock(const TcmMemReq& req);
  std::vector<uint64_t> mem;
  uint64_t reads = 0, writes = 0;
  // A read of the address written in the same cycle returns a value that is
  // neither the old nor the new content, which the macro leaves undefined.
  bool undefined_collisions = false;
  uint64_t collisions = 0;

 private:
  uint64_t rdata_ = 0;
};

// AXI4 PERIPHERAL
// RAM-like registers, a popping FIFO in the side-effecting window and an error page.
struct DeviceWrite {
  uint64_t addr, data, strb;
};

class AxiPeripheral {
 public:
  AxiPeripheral(const char* name, uint64_t seed);
  void set_latency(int max_delay, int ready_percent) {
    max_delay_ = max_delay;
    ready_percent_ = ready_percent;
  }
  // R latency drawn from this range instead of the write latency
  void set_read_latency(int min_cycles, int max_cycles) {
    read_min_ = min_cycles;
    read_max_ = max_cycles;
  }
  // A data register that every read anywhere in [base, base + bytes) pops, as a
  // receive FIFO's does. Its reads answer OKAY with data_value of their count and
  // are kept apart from the FIFO's pops.
  void add_data_register(uint64_t base, uint64_t bytes) {
    data_base_ = base;
    data_bytes_ = bytes;
  }
  bool in_data_register(uint64_t addr) const { return addr - data_base_ < data_bytes_; }
  struct DataRead {
    uint64_t addr, value;
  };
  std::vector<DataRead> data_reads;  // in the order they took effect
  static uint64_t data_value(uint64_t n) { return 0xda7a000000000000ull | (n + 1); }
  const AxiRsp& outputs() const { return out_; }
  void clock(const AxiReq& req, bool rst_n);

  std::vector<DeviceWrite> writes;  // in the order they took effect
  std::vector<uint64_t> pops;       // values popped from the FIFO
  std::vector<uint64_t> reads;      // AR addresses in acceptance order
  bool hold_ar = false;             // keeps ar_ready at 0
  bool hold_aw = false;             // keeps aw_ready at 0
  // B responses across IDs in any order: the first one due whose ID has no
  // older B waiting, and those of slow_b_id come slow_b_extra cycles late
  bool b_any_order = false;
  int slow_b_id = -1;
  int slow_b_extra = 0;
  bool hold_b = false;              // keeps b_valid at 0
  std::string protocol_error;
  static uint64_t fifo_value(uint64_t n) { return 0xf1f0000000000000ull | n; }

 private:
  struct Pending {
    uint64_t id, addr, len, size;
    int beats_left;
    uint64_t due;
    uint64_t resp;
  };
  void drive();
  uint64_t read_word(uint64_t addr);

  std::string name_;
  std::mt19937_64 rng_;
  int max_delay_ = 8, ready_percent_ = 70;
  int read_min_ = 0, read_max_ = 0;  // 0: reads use max_delay_
  uint64_t data_base_ = 0, data_bytes_ = 0;
  uint64_t cycle_ = 0;
  std::vector<uint64_t> ram_;
  std::deque<Pending> aw_q_, b_q_, ar_q_;
  std::deque<std::pair<uint64_t, AxiRsp>> r_q_;  // due cycle, beat
  AxiRsp out_;
  size_t b_pick_ = 0;
  bool aw_ready_ = false, w_ready_ = false, ar_ready_ = false;
};
