#include <deque>
#include <sstream>
#include <vector>

#include "hier.h"
#include "vpi_user.h"

// In the netlist a RAM is a set of macro tiles side by side, each with its own
// array. A path names the tiles' arrays joined by '+', lowest bits first, and
// a word is read and written as their concatenation.
namespace {

struct Tile {
  vpiHandle array = nullptr;
  int width = 0;
};

std::deque<std::vector<Tile>> tile_sets;

const std::vector<Tile>& tiles_of(void* handle) { return *static_cast<std::vector<Tile>*>(handle); }

bool read_word(vpiHandle array, int index, int width, uint64_t parts[4]) {
  vpiHandle word = vpi_handle_by_index(array, index);
  if (!word) return false;
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(word, &value);
  for (int i = 0; i < (width + 31) / 32; i++) parts[i] = value.value.vector[i].aval;
  return true;
}

}  // namespace

bool RamView::attach(const std::string& path, int offset) {
  path_ = path;
  offset_ = offset;
  handle_ = nullptr;
  width_ = 0;
  std::vector<Tile> tiles;
  std::stringstream list(path);
  std::string name;
  while (std::getline(list, name, '+')) {
    Tile tile;
    tile.array = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
    if (!tile.array) return false;
    vpiHandle word = vpi_handle_by_index(tile.array, 0);
    if (!word) return false;
    tile.width = vpi_get(vpiSize, word);
    if (tile.width <= 0) return false;
    width_ += tile.width;
    tiles.push_back(tile);
  }
  if (tiles.empty() || width_ > 128) return false;
  tile_sets.push_back(tiles);
  handle_ = &tile_sets.back();
  return true;
}

bool RamView::read(int index, uint64_t& low, uint64_t& high) const {
  if (!handle_) return false;
  low = 0;
  high = 0;
  int offset = 0;
  for (const Tile& tile : tiles_of(handle_)) {
    uint64_t parts[4] = {0, 0, 0, 0};
    if (!read_word(tile.array, offset_ + index, tile.width, parts)) return false;
    for (int bit = 0; bit < tile.width; bit++) {
      uint64_t value = (parts[bit / 32] >> (bit % 32)) & 1;
      int target = offset + bit;
      if (target < 64) low |= value << target;
      else high |= value << (target - 64);
    }
    offset += tile.width;
  }
  return true;
}

bool RamView::write(int index, uint64_t low, uint64_t high) {
  if (!handle_) return false;
  int offset = 0;
  for (const Tile& tile : tiles_of(handle_)) {
    vpiHandle word = vpi_handle_by_index(tile.array, offset_ + index);
    if (!word) return false;
    std::vector<s_vpi_vecval> vec((tile.width + 31) / 32);
    for (s_vpi_vecval& chunk : vec) {
      chunk.aval = 0;
      chunk.bval = 0;
    }
    for (int bit = 0; bit < tile.width; bit++) {
      int source = offset + bit;
      uint64_t value = source < 64 ? (low >> source) & 1 : (high >> (source - 64)) & 1;
      vec[bit / 32].aval |= uint32_t(value) << (bit % 32);
    }
    s_vpi_value value;
    value.format = vpiVectorVal;
    value.value.vector = vec.data();
    vpi_put_value(word, &value, nullptr, vpiNoDelay);
    offset += tile.width;
  }
  return true;
}

bool RamView::flip(int index, int bit) {
  uint64_t low, high;
  if (!read(index, low, high)) return false;
  if (bit < 64) low ^= 1ull << bit;
  else high ^= 1ull << (bit - 64);
  return write(index, low, high);
}

// Every macro array below the top, one entry per tile
static void walk(vpiHandle scope, std::vector<RamInfo>& found, int depth_left) {
  if (depth_left == 0) return;
  for (PLI_INT32 kind : {vpiModule, vpiInternalScope}) {
    vpiHandle modules = vpi_iterate(kind, scope);
    if (!modules) continue;
    while (vpiHandle module = vpi_scan(modules)) {
      const char* name = vpi_get_str(vpiFullName, module);
      for (const char* array : {"memory", "mem_arr"}) {
        if (!name) break;
        // Scope names come without the TOP prefix that name lookup needs.
        std::string path = std::string(name) + "." + array;
        vpiHandle mem = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
        if (!mem) {
          path = "TOP." + path;
          mem = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
        }
        bool seen = false;
        for (const RamInfo& ram : found) seen |= ram.path == path;
        if (!mem || seen) continue;
        RamInfo info;
        info.path = path;
        info.depth = vpi_get(vpiSize, mem);
        vpiHandle word = vpi_handle_by_index(mem, 0);
        info.width = word ? vpi_get(vpiSize, word) : 0;
        found.push_back(info);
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

// PER-ENTRY FLAGS
// The netlist has no named flag registers, so the flag upset tests cannot attach.
bool EntryBits::attach(const std::string& path, int) {
  path_ = path;
  return false;
}

bool EntryBits::read(int, bool&) const { return false; }

bool EntryBits::flip(int) { return false; }
