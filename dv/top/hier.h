#pragma once

#include <cstdint>
#include <string>
#include <vector>

// Access to the simulation arrays (named mem) of the RAM wrappers, by VPI name.
class RamView {
 public:
  // offset is the first word of the view, for a region of a larger array
  bool attach(const std::string& path, int offset = 0);
  bool attached() const { return handle_ != nullptr; }
  const std::string& path() const { return path_; }
  // word of up to 128 bits as two halves
  bool read(int index, uint64_t& low, uint64_t& high) const;
  bool write(int index, uint64_t low, uint64_t high);
  bool flip(int index, int bit);

 private:
  std::string path_;
  void* handle_ = nullptr;
  int width_ = 0;
  int offset_ = 0;
};

// undo log RAM array, below the testbench top or the netlist wrapper
inline bool attach_log_ram(RamView& ram) {
  return ram.attach("TOP.flm_top.u_log.u_ram.mem") || ram.attach("u_log.u_ram.mem");
}

// One bit per commit buffer entry, kept as an unpacked array of one-bit words
// or as one vector with bit i for entry i
class EntryBits {
 public:
  bool attach(const std::string& path, int entries);
  bool attached() const { return array_.attached() || vector_ != nullptr; }
  const std::string& path() const { return path_; }
  bool read(int entry, bool& value) const;
  bool flip(int entry);

 private:
  std::string path_;
  RamView array_;
  void* vector_ = nullptr;
};

// Every public RAM array under the top, found by walking the VPI hierarchy
struct RamInfo {
  std::string path;
  int depth = 0;
  int width = 0;
};
std::vector<RamInfo> find_rams();
