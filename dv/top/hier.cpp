#include "hier.h"

#include <vector>

#include "vpi_user.h"

bool RamView::attach(const std::string& path, int offset) {
  path_ = path;
  offset_ = offset;
  handle_ = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
  if (!handle_) return false;
  vpiHandle word = vpi_handle_by_index(static_cast<vpiHandle>(handle_), 0);
  if (!word) {
    handle_ = nullptr;
    return false;
  }
  width_ = vpi_get(vpiSize, word);
  return width_ > 0 && width_ <= 128;
}

bool RamView::read(int index, uint64_t& low, uint64_t& high) const {
  if (!handle_) return false;
  vpiHandle word = vpi_handle_by_index(static_cast<vpiHandle>(handle_), offset_ + index);
  if (!word) return false;
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(word, &value);
  int chunks = (width_ + 31) / 32;
  uint64_t parts[4] = {0, 0, 0, 0};
  for (int i = 0; i < chunks; i++) parts[i] = value.value.vector[i].aval;
  low = parts[0] | (parts[1] << 32);
  high = parts[2] | (parts[3] << 32);
  return true;
}

bool RamView::write(int index, uint64_t low, uint64_t high) {
  if (!handle_) return false;
  vpiHandle word = vpi_handle_by_index(static_cast<vpiHandle>(handle_), offset_ + index);
  if (!word) return false;
  int chunks = (width_ + 31) / 32;
  std::vector<s_vpi_vecval> vec(chunks);
  uint64_t parts[4] = {low & 0xffffffff, low >> 32, high & 0xffffffff, high >> 32};
  for (int i = 0; i < chunks; i++) {
    vec[i].aval = uint32_t(parts[i]);
    vec[i].bval = 0;
  }
  s_vpi_value value;
  value.format = vpiVectorVal;
  value.value.vector = vec.data();
  vpi_put_value(word, &value, nullptr, vpiNoDelay);
  return true;
}

bool RamView::flip(int index, int bit) {
  uint64_t low, high;
  if (!read(index, low, high)) return false;
  if (bit < 64) low ^= 1ull << bit;
  else high ^= 1ull << (bit - 64);
  return write(index, low, high);
}

bool EntryBits::attach(const std::string& path, int entries) {
  path_ = path;
  vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
  if (!handle) return false;
  PLI_INT32 type = vpi_get(vpiType, handle);
  if (type == vpiRegArray || type == vpiMemory) return array_.attach(path);
  if (vpi_get(vpiSize, handle) != entries || entries > 32) return false;
  vector_ = handle;
  return true;
}

bool EntryBits::read(int entry, bool& value) const {
  uint64_t low = 0, high = 0;
  if (array_.attached()) {
    if (!array_.read(entry, low, high)) return false;
    value = low & 1;
    return true;
  }
  if (!vector_) return false;
  s_vpi_value word;
  word.format = vpiVectorVal;
  vpi_get_value(static_cast<vpiHandle>(vector_), &word);
  value = (word.value.vector[0].aval >> entry) & 1;
  return true;
}

bool EntryBits::flip(int entry) {
  if (array_.attached()) return array_.flip(entry, 0);
  if (!vector_) return false;
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(static_cast<vpiHandle>(vector_), &value);
  s_vpi_vecval word = value.value.vector[0];
  word.aval ^= 1u << entry;
  word.bval = 0;
  value.value.vector = &word;
  vpi_put_value(static_cast<vpiHandle>(vector_), &value, nullptr, vpiNoDelay);
  return true;
}

static void walk(vpiHandle scope, std::vector<RamInfo>& found, int depth_left) {
  if (depth_left == 0) return;
  // generate blocks are internal scopes, instances are modules
  for (PLI_INT32 kind : {vpiModule, vpiInternalScope}) {
  vpiHandle modules = vpi_iterate(kind, scope);
  if (!modules) continue;
  while (vpiHandle module = vpi_scan(modules)) {
    const char* name = vpi_get_str(vpiFullName, module);
    if (name) {
      // Verilator gives scope names without the TOP prefix that name lookup needs.
      std::string mem_path = std::string(name) + ".mem";
      vpiHandle mem = vpi_handle_by_name(const_cast<PLI_BYTE8*>(mem_path.c_str()), nullptr);
      if (!mem) {
        mem_path = "TOP." + mem_path;
        mem = vpi_handle_by_name(const_cast<PLI_BYTE8*>(mem_path.c_str()), nullptr);
      }
      bool seen = false;
      for (const RamInfo& ram : found) seen |= ram.path == mem_path;
      if (mem && !seen) {
        RamInfo info;
        info.path = mem_path;
        info.depth = vpi_get(vpiSize, mem);
        vpiHandle word = vpi_handle_by_index(mem, 0);
        info.width = word ? vpi_get(vpiSize, word) : 0;
        found.push_back(info);
      }
    }
    walk(module, found, depth_left - 1);
  }
  }
}

std::vector<RamInfo> find_rams() {
  std::vector<RamInfo> found;
  walk(nullptr, found, 12);
  return found;
}
