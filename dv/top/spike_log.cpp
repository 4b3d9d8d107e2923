#include "spike_log.h"

#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <sstream>

bool SpikeLog::read(const std::string& path, std::string& error) {
  std::ifstream in(path);
  if (!in) {
    error = "cannot open " + path;
    return false;
  }
  std::string line;
  while (std::getline(in, line)) {
    // core   0: 3 0x<pc> (0x<insn>) [x<rd> 0x<value>] [mem 0x<addr> [0x<value>]]
    if (line.compare(0, 4, "core") != 0) continue;
    std::istringstream fields(line);
    std::string word;
    Insn insn;
    fields >> word >> word >> word;  // core, hart, privilege
    fields >> word;
    insn.pc = std::stoull(word, nullptr, 16);
    fields >> word;
    insn.bits = uint32_t(std::stoul(word.substr(1, word.size() - 2), nullptr, 16));
    if (!in_tcm(insn.pc)) continue;  // boot ROM
    while (fields >> word) {
      if (word[0] == 'x') {
        insn.rd = std::stoi(word.substr(1));
        fields >> word;
        insn.rd_value = std::stoull(word, nullptr, 16);
        insn.rd_we = insn.rd != 0;
      } else if (word == "mem") {
        fields >> word;
        insn.addr = std::stoull(word, nullptr, 16);
      } else if (word.compare(0, 2, "0x") == 0) {
        insn.store_value = std::stoull(word, nullptr, 16);
      }
    }
    uint32_t opcode = insn.bits & 0x7f;
    uint32_t funct3 = (insn.bits >> 12) & 7;
    if (opcode == 0x03) {
      insn.load = true;
      insn.size = 1 << (funct3 & 3);
      insn.sign = (funct3 & 4) == 0;
    } else if (opcode == 0x23) {
      insn.store = true;
      insn.size = 1 << (funct3 & 3);
      insn.rs2 = (insn.bits >> 20) & 0x1f;
    }
    insns.push_back(insn);
  }
  if (insns.empty()) {
    error = "no instructions in " + path;
    return false;
  }
  return true;
}

uint64_t lane_strb(uint64_t addr, int size) {
  uint64_t ones = (size == 8) ? 0xff : ((1u << size) - 1);
  return (ones << (addr & 7)) & 0xff;
}

uint64_t lane_data(uint64_t addr, uint64_t value) { return value << (8 * (addr & 7)); }

uint64_t load_extract(uint64_t dword, uint64_t addr, int size, bool sign) {
  uint64_t value = dword >> (8 * (addr & 7));
  if (size == 8) return value;
  int bits = size * 8;
  value &= (1ull << bits) - 1;
  if (sign && ((value >> (bits - 1)) & 1)) value |= ~((1ull << bits) - 1);
  return value;
}
