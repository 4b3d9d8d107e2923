#pragma once

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "ports.h"

// FAILURE COLLECTION
// Result is the test's own result type, or a reference to it. Every failure line
// is printed as it is found, so a test that later hangs still shows it.
template <typename Result>
struct ResultCheck {
  Result result;
  std::string prefix;  // put before every failure line

  bool expect(bool condition, const std::string& text) {
    if (!condition) {
      result.failures.push_back(prefix + text);
      std::printf("  FAIL: %s%s\n", prefix.c_str(), text.c_str());
    }
    return condition;
  }

  // The first ten of a list of scoreboard errors, and their remaining count
  void take(const std::vector<std::string>& errors, const std::string& lead = "") {
    constexpr size_t shown = 10;
    for (size_t i = 0; i < errors.size() && i < shown; i++) expect(false, lead + errors[i]);
    if (errors.size() > shown) expect(false, lead + std::to_string(errors.size() - shown) + " further errors");
  }
};

// TEXT
inline std::string num(uint64_t value) { return std::to_string(value); }

inline std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "%" PRIx64, value);
  return text;
}

// AXI4 ADDRESS FIELDS
inline bool same_ax(const AxiAx& a, const AxiAx& b) {
  return a.id == b.id && a.addr == b.addr && a.len == b.len && a.size == b.size && a.burst == b.burst &&
         a.lock == b.lock && a.cache == b.cache && a.prot == b.prot && a.qos == b.qos;
}

inline std::string ax_text(const AxiAx& a) {
  return "id " + num(a.id) + " addr " + hex(a.addr) + " len " + num(a.len) + " size " + num(a.size) + " burst " +
         num(a.burst) + " lock " + num(a.lock) + " cache " + num(a.cache) + " prot " + num(a.prot) + " qos " +
         num(a.qos);
}
