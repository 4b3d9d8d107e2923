#pragma once

#include <cstdint>
#include <string>
#include <vector>

// MEMORY MAP OF THE TEST PROGRAMS
constexpr uint64_t TCM_BASE = 0x80000000ull;
constexpr uint64_t TCM_BYTES = 256 * 1024;
constexpr uint64_t PERIPH_BASE = 0x40000000ull;
constexpr uint64_t PERIPH_BYTES = 64 * 1024;
constexpr uint64_t FIFO_BASE = 0x40008000ull;  // side-effecting window, 4 KiB
constexpr uint64_t ERROR_BASE = 0x4000f000ull;  // answers SLVERR, 4 KiB

inline bool in_tcm(uint64_t a) { return a >= TCM_BASE && a < TCM_BASE + TCM_BYTES; }
inline bool in_periph(uint64_t a) { return a >= PERIPH_BASE && a < PERIPH_BASE + PERIPH_BYTES; }
inline bool in_fifo(uint64_t a) { return a >= FIFO_BASE && a < FIFO_BASE + 0x1000; }

// One committed instruction of a Spike log
struct Insn {
  uint64_t pc = 0;
  uint32_t bits = 0;
  int rd = 0;
  bool rd_we = false;
  uint64_t rd_value = 0;
  bool load = false, store = false;
  uint64_t addr = 0;
  uint64_t store_value = 0;
  int size = 0;  // bytes
  bool sign = false;
  int rs2 = 0;
};

class SpikeLog {
 public:
  bool read(const std::string& path, std::string& error);
  std::vector<Insn> insns;
};

// Load and store helpers shared by the core model and the reference model
uint64_t lane_strb(uint64_t addr, int size);
uint64_t lane_data(uint64_t addr, uint64_t value);
uint64_t load_extract(uint64_t dword, uint64_t addr, int size, bool sign);
