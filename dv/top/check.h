#pragma once

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "flm_regs.h"
#include "harness.h"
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

// MODE ENTRY
// Fail-silent is the mode after reset and takes no request.
template <typename Result>
bool enter_mode(ResultCheck<Result>& check, Harness& h, Mode mode, const std::string& when) {
  return mode == MODE_FAIL_SILENT ||
         check.expect(h.set_mode(mode), "mode " + num(mode) + " not entered" + (when.empty() ? "" : " ") + when);
}

// FATAL EVENT
// One fatal CAUSE_CB_UE event seen in E (seen, 0 when E is not predicted) with
// IRQ_FATAL the only enabled interrupt. edges and rises are those since the
// case began, and first_irq is 0 when irq_o has not risen.
template <typename Result>
void expect_fatal_event(ResultCheck<Result>& check, Harness& h, uint64_t seen, const std::vector<uint64_t>& edges,
                        const std::vector<uint64_t>& rises, uint64_t first_irq, const std::string& when) {
  check.expect(!edges.empty(), "err_o never moved " + when);
  uint64_t pin = seen ? seen + 1 : edges.empty() ? 0 : edges.front();
  if (!edges.empty()) {
    PinModel expected;
    expected.event(pin, PinModel::Kind::FATAL);
    std::vector<uint64_t> want = expected.edges(h.cycle() - 1, 0, false);
    std::string text = "err_o edges " + when + " at";
    for (size_t i = 0; i < edges.size() && i < 4; i++) text += " " + num(edges[i]);
    check.expect(want == edges, text + ", one fatal pattern from " + num(pin) + " expected");
  }
  check.expect(rises.size() == 1 && rises.front() == pin,
               "rst_req_o rises in " + (rises.empty() ? std::string("no cycle") : num(rises.front())) + " " + when +
                   ", expected " + num(pin));
  // irq_o is loaded from IRQ_STATUS, so it rises one cycle after the pin (E+2)
  check.expect(first_irq == pin + 1,
               "irq_o (IRQ_FATAL) rises in " + (first_irq ? num(first_irq) : std::string("no cycle")) + " " + when +
                   ", expected " + num(pin + 1));
  uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
  check.expect(cause == FLM_CAUSE_CB_UE, "FAULT_CAUSE is " + num(cause) + " " + when + ", expected CAUSE_CB_UE (10)");
  check.expect(h.read_reg(reg::IRQ_STATUS) & FLM_IRQ_FATAL, "IRQ_FATAL not set " + when);
  check.expect(h.read_reg(reg::STATUS) & FLM_STATUS_FATAL, "STATUS fatal bit not set " + when);
}
