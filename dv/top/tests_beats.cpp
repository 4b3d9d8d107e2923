#include "tests_beats.h"

#include <algorithm>
#include <cstdio>

#include "check.h"

namespace {

constexpr uint32_t IRQ_FATAL = 1u << 1;
constexpr uint32_t IRQ_CORRECTED = 1u << 3;

// writes of one round of the program beats, and their beats
constexpr int ROUND_WRITES = 6;
constexpr int ROUND_BEATS[ROUND_WRITES] = {4, 1, 8, 1, 16, 3};
constexpr int BEAT_DATA = 0;
constexpr int BEAT_STRB = HeldBeatModel::STRB_BIT;
constexpr int BEAT_CHECK = HeldBeatModel::CHECK_BIT;

using Check = ResultCheck<BeatsResult>;

// PORT RECORD
struct Beat {
  uint64_t data = 0, strb = 0;
  bool last = false;
};
struct Aw {
  uint64_t cycle = 0;
  AxiAx ax;
};

struct PortLog {
  std::vector<Aw> main_aw, bus_aw, bus_aw_shown;  // accepted, accepted, first cycle presented
  std::vector<Beat> main_w, bus_w;
  std::vector<uint64_t> main_b_resp;
  std::vector<uint64_t> ckpt_last;  // L of every checkpoint
  std::vector<uint64_t> irq_rises, rst_req_rises;
  bool aw_waiting = false, irq = false, rst_req = false;

  void clear() { *this = PortLog(); }

  void sample(uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    const AxiReq& main = in.main_axi;
    if (main.aw_valid && out.main_axi.aw_ready) main_aw.push_back({cycle, main.aw});
    if (main.w_valid && out.main_axi.w_ready) main_w.push_back({main.w_data, main.w_strb, main.w_last});
    if (out.main_axi.b_valid && main.b_ready) main_b_resp.push_back(out.main_axi.b_resp);
    if (in.main_stat.ckpt_valid && in.main_stat.ckpt_last && out.main_ctrl.ckpt_ready) ckpt_last.push_back(cycle);

    const AxiReq& bus = out.axi;
    if (bus.aw_valid && !aw_waiting) bus_aw_shown.push_back({cycle, bus.aw});
    aw_waiting = bus.aw_valid && !in.axi_rsp.aw_ready;
    if (bus.aw_valid && in.axi_rsp.aw_ready) bus_aw.push_back({cycle, bus.aw});
    if (bus.w_valid && in.axi_rsp.w_ready) bus_w.push_back({bus.w_data, bus.w_strb, bus.w_last});

    if (out.irq && !irq) irq_rises.push_back(cycle);
    irq = out.irq;
    if (out.rst_req && !rst_req) rst_req_rises.push_back(cycle);
    rst_req = out.rst_req;
  }
};

// Handshakes are compared in order, first difference only
void compare_aw(Check& check, const std::vector<Aw>& seen, const std::vector<Aw>& sent, size_t count,
                const std::string& where) {
  check.expect(seen.size() == count, num(seen.size()) + " AWs " + where + ", expected " + num(count));
  for (size_t k = 0; k < count && k < seen.size() && k < sent.size(); k++)
    if (!same_ax(seen[k].ax, sent[k].ax)) {
      check.expect(false, "AW " + num(k) + " " + where + " is " + ax_text(seen[k].ax) + ", the main sent " +
                              ax_text(sent[k].ax));
      return;
    }
}

void compare_beats(Check& check, const std::vector<Beat>& seen, const std::vector<Beat>& sent, size_t count,
                   const std::string& where) {
  check.expect(seen.size() == count, num(seen.size()) + " W beats " + where + ", expected " + num(count));
  for (size_t i = 0; i < count && i < seen.size() && i < sent.size(); i++) {
    const Beat& a = seen[i];
    const Beat& b = sent[i];
    if (a.data != b.data || a.strb != b.strb || a.last != b.last) {
      check.expect(false, "W beat " + num(i) + " " + where + " is " + hex(a.data) + "/" + hex(a.strb) + "/" +
                              num(a.last) + ", the main wrote " + hex(b.data) + "/" + hex(b.strb) + "/" +
                              num(b.last));
      return;
    }
  }
}

// HELD BEAT BENCH
// One harness, reset for every case. Writes are numbered from the reset.
struct Bench {
  Harness& h;
  Check& check;
  HeldBeatModel model;
  PortLog log;
  RamView ram;
  uint64_t start_cycle = 0;
  uint32_t corrected_base = 0;

  Bench(Harness& harness, Check& c)
      : h(harness), check(c), model(program_writes(harness.main_log, HeldBeatModel::MAX_BURST)) {
    h.cycle_hook = [this](uint64_t cycle, const BlockIn& in, const BlockOut& out) { log.sample(cycle, in, out); };
  }
  ~Bench() { h.cycle_hook = nullptr; }

  const std::vector<ProgramWrite>& writes() const { return model.writes(); }

  size_t position(size_t write) const {
    size_t beats = 0;
    for (size_t k = 0; k < write && k < writes().size(); k++) beats += size_t(writes()[k].beats);
    return beats;
  }

  // device writes of the program's first count writes
  std::vector<DeviceWrite> device_writes(size_t count) const {
    size_t index = count < writes().size() ? writes()[count].first : h.main_log.insns.size();
    return h.model->writes_before(index);
  }

  bool begin(Mode mode, uint32_t irq_enable) {
    h.set_reset(true);
    h.run(8);
    h.set_reset(false);
    h.restart_program();
    log.clear();
    model.clear_flips();
    h.mode = MODE_FAIL_SILENT;
    h.device->set_latency(8, 70);
    h.configure_windows();
    if (!enter_mode(check, h, mode, "")) return false;
    h.run(200);
    h.write_reg(reg::IRQ_STATUS, 0x3ff);
    h.write_reg(reg::IRQ_ENABLE, irq_enable);
    corrected_base = h.read_reg(reg::CNT_CORRECTED) & 0xffff;
    start_cycle = h.cycle();
    check.expect(log.main_aw.empty(), "the program wrote before the mode was set, so beat words are unknown");
    return log.main_aw.empty();
  }

  bool wait_round(int round) {
    size_t count = size_t(ROUND_WRITES * (round + 1));
    size_t beats = position(count);
    bool done = h.run_until(20000, [&] { return log.main_aw.size() >= count && log.main_w.size() >= beats; });
    check.expect(done, "round " + num(round) + ": the main did not post its writes");
    // the last beat reaches the beat RAM within a few cycles of its acceptance
    h.run(10);
    return done;
  }

  // In rollback mode nothing of the round has left before its commit.
  void expect_held(int round) {
    size_t first = size_t(ROUND_WRITES * round);
    check.expect(log.bus_aw_shown.size() == first, "round " + num(round) + ": " + num(log.bus_aw_shown.size()) +
                                                       " AWs presented on axi_req_o before its commit, expected " +
                                                       num(first));
  }

  // The words hold {check, strb, data} of the beats as the main wrote them.
  // Beats posted again after a rollback come later in the record.
  void expect_words(size_t first, size_t last, size_t again = 0) {
    for (size_t k = first; k < last; k++)
      for (int beat = 0; beat < writes()[k].beats; beat++) {
        int word = model.word(k, beat);
        size_t at = position(k) + size_t(beat) + again;
        uint64_t low = 0, high = 0;
        if (word < 0 || at >= log.main_w.size() || !ram.read(word, low, high)) {
          check.expect(false, "beat " + num(beat) + " of write " + num(k) + " has no word to read");
          return;
        }
        const Beat& sent = log.main_w[at];
        if (low != sent.data || (high & 0xff) != sent.strb) {
          check.expect(false, "beat RAM word " + num(word) + " holds " + hex(high & 0xff) + "/" + hex(low) +
                                  ", write " + num(k) + " beat " + num(beat) + " was " + hex(sent.strb) + "/" +
                                  hex(sent.data));
          return;
        }
      }
  }

  void flip(size_t write, int beat, int bit) {
    int word = model.word(write, beat);
    check.expect(word >= 0 && ram.flip(word, bit), "beat RAM word of write " + num(write) + " not flipped");
    model.flip(write, beat, bit);
  }

  // R of the interval closed by a software checkpoint
  uint64_t commit() {
    size_t before = log.ckpt_last.size();
    h.write_reg(reg::CKPT_REQ, 1);
    bool done = h.run_until(5000, [&] { return log.ckpt_last.size() > before; });
    check.expect(done, "no checkpoint stream after CKPT_REQ");
    return done ? HeldBeatModel::rollback_release(log.ckpt_last[before]) : 0;
  }

  // the released writes are on the bus, then nothing more comes
  void drain(size_t count) {
    size_t due = device_writes(count).size();
    h.run_until(20000, [&] { return h.device->writes.size() >= due; });
    h.run(400);
  }

  // dropped: writes the main posted and a rollback dropped, ahead of the ones that count
  void expect_bus(size_t count, const std::string& when, size_t dropped = 0) {
    std::vector<Aw> sent(log.main_aw.begin() + std::min(dropped, log.main_aw.size()), log.main_aw.end());
    std::vector<Beat> beats(log.main_w.begin() + std::min(position(dropped), log.main_w.size()), log.main_w.end());
    compare_aw(check, log.bus_aw_shown, sent, count, "presented on axi_req_o " + when);
    compare_aw(check, log.bus_aw, sent, count, "accepted on axi_req_o " + when);
    compare_beats(check, log.bus_w, beats, position(count), "on axi_req_o " + when);
    std::vector<DeviceWrite> due = device_writes(count);
    check.expect(h.device->writes.size() == due.size(),
                 "device saw " + num(h.device->writes.size()) + " beats " + when + ", expected " + num(due.size()));
    std::string e = h.model->check_device_writes(h.device->writes, 0, false);
    check.expect(e.empty(), e + " " + when);
  }

  void expect_corrected(int total, const std::string& when) {
    uint32_t count = h.read_reg(reg::CNT_CORRECTED) & 0xffff;
    check.expect(count == corrected_base + uint32_t(total),
                 "CNT_CORRECTED rose by " + num(count - corrected_base) + " " + when + ", expected " + num(total));
  }

  std::vector<uint64_t> err_edges() const { return h.err_edges_from(start_cycle); }

  void expect_quiet(const std::string& when) {
    check.expect(err_edges().empty(), "err_o moved " + when);
    check.expect(log.rst_req_rises.empty(), "rst_req_o raised " + when);
    uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
    check.expect(cause == 0, "FAULT_CAUSE is " + num(cause) + " " + when);
  }

  void expect_fatal(uint64_t seen, const std::string& when) {
    uint64_t irq = log.irq_rises.empty() ? 0 : log.irq_rises.front();
    expect_fatal_event(check, h, seen, err_edges(), log.rst_req_rises, irq, when);
  }

  // The release stops at an uncorrectable beat with the writes before it gone.
  // first is the first write of the interval, seen the E of the beat.
  void expect_stop(const HeldBeatModel::Release& release, size_t first, uint64_t seen, const std::string& when) {
    drain(first + release.leave);
    expect_bus(first + release.leave, when);
    expect_fatal(seen, when);
    expect_corrected(release.corrected, when);
  }

  void take_errors(const std::string& when) {
    for (size_t i = 0; i < h.errors.size() && i < 5; i++) check.expect(false, h.errors[i] + " (" + when + ")");
    h.errors.clear();
  }
};

struct Flip {
  int write;  // within the round
  int beat;
  int bit;
};

}  // namespace

BeatsResult held_beat_upset(const HarnessOptions& options) {
  Check check;
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return check.result;
  h.main->set_burst_writes(HeldBeatModel::MAX_BURST);
  h.chk->set_burst_writes(HeldBeatModel::MAX_BURST);
  Bench bench(h, check);

  // BEAT RAM
  std::vector<std::string> found;
  for (const RamInfo& ram : find_rams())
    if (ram.depth == HeldBeatModel::WORDS && ram.width == HeldBeatModel::WORD_BITS) found.push_back(ram.path);
  check.expect(found.size() == 1, num(found.size()) + " RAM arrays of 128 words of 80 bits, expected the beat RAM alone");
  if (found.size() != 1 || !bench.ram.attach(found.front())) return check.result;
  std::printf("  beat RAM %s\n", found.front().c_str());

  // PROGRAM
  const std::vector<ProgramWrite>& writes = bench.writes();
  bool planned = writes.size() >= size_t(ROUND_WRITES * 4);
  for (size_t k = 0; planned && k < size_t(ROUND_WRITES * 4); k++) planned = writes[k].beats == ROUND_BEATS[k % ROUND_WRITES];
  check.expect(planned, "the program does not post its rounds of 4, 1, 8, 1, 16 and 3 beats");
  if (!planned) return check.result;

  // CORRECTED BEATS, ROLLBACK MODE
  // Four rounds of single flips in data, strobe and check bits. Round 3 wraps
  // round the beat RAM. The first flip of each round is in beat 2 of its first
  // write, so its E is predicted.
  const std::vector<std::vector<Flip>> single = {
      {{0, 2, BEAT_DATA + 37}, {1, 0, BEAT_CHECK + 7}, {2, 0, BEAT_STRB + 3}, {3, 0, BEAT_STRB + 1},
       {4, 15, BEAT_CHECK + 5}, {5, 2, BEAT_DATA + 63}},
      {{0, 2, BEAT_STRB + 7}, {2, 7, BEAT_DATA + 0}, {4, 8, BEAT_CHECK + 0}, {5, 0, BEAT_STRB + 0}},
      {{0, 2, BEAT_CHECK + 3}, {3, 0, BEAT_DATA + 1}, {4, 0, BEAT_DATA + 50}},
      {{0, 2, BEAT_DATA + 20}, {4, 15, BEAT_STRB + 5}, {5, 0, BEAT_CHECK + 6}, {5, 2, BEAT_DATA + 10}},
  };
  int corrected = 0;
  if (bench.begin(MODE_ROLLBACK, IRQ_CORRECTED)) {
    for (int round = 0; round < int(single.size()); round++) {
      std::string when = "(single flips, round " + num(round) + ")";
      if (!bench.wait_round(round)) break;
      size_t first = size_t(ROUND_WRITES * round);
      size_t last = first + ROUND_WRITES;
      bench.expect_held(round);
      bench.expect_words(first, last);
      for (const Flip& f : single[round]) bench.flip(first + size_t(f.write), f.beat, f.bit);
      uint64_t r = bench.commit();
      check.expect(bench.log.main_aw.size() == last, "writes of the next round accepted before the commit " + when);

      HeldBeatModel::Release release = bench.model.release(first, last);
      check.expect(!release.uncorrectable && release.unspecified.empty() && release.leave == size_t(ROUND_WRITES),
                   "model: round of single flips does not leave in full " + when);
      bench.drain(last);
      bench.expect_bus(last, when);

      // timing of the first write of the interval
      uint64_t aw_due = HeldBeatModel::aw_cycle(r, writes[first].beats);
      uint64_t aw_seen = bench.log.bus_aw_shown.size() > first ? bench.log.bus_aw_shown[first].cycle : 0;
      check.expect(aw_seen == aw_due, "first AW presented " + num(aw_seen - r) + " cycles after R, expected " +
                                          num(aw_due - r) + " " + when);
      uint64_t irq_due = HeldBeatModel::seen_cycle(r, single[round].front().beat) + 2;
      uint64_t irq_seen = 0;
      for (uint64_t c : bench.log.irq_rises)
        if (c >= r && !irq_seen) irq_seen = c;
      check.expect(irq_seen == irq_due, "irq_o (IRQ_CORRECTED) rises " + (irq_seen ? num(irq_seen - r) : std::string("never")) +
                                            " cycles after R, expected " + num(irq_due - r) + " " + when);

      corrected += release.corrected;
      bench.expect_corrected(corrected, when);
      check.expect(h.read_reg(reg::IRQ_STATUS) & IRQ_CORRECTED, "IRQ_CORRECTED not set " + when);
      h.write_reg(reg::IRQ_STATUS, IRQ_CORRECTED);
    }
    bench.expect_quiet("(single flips)");
  }
  bench.take_errors("single flips");

  // UNCORRECTABLE IN THE FIRST WRITE OF AN INTERVAL
  // Two data bits in beat 1 of the first write, with E = R+6. A single flip in
  // a younger write is never read or counted.
  if (bench.begin(MODE_ROLLBACK, IRQ_FATAL) && bench.wait_round(0)) {
    std::string when = "(two data bits, first write)";
    bench.expect_held(0);
    bench.expect_words(0, ROUND_WRITES);
    bench.flip(0, 1, BEAT_DATA + 5);
    bench.flip(0, 1, BEAT_DATA + 40);
    bench.flip(2, 3, BEAT_DATA + 9);
    uint64_t r = bench.commit();
    HeldBeatModel::Release release = bench.model.release(0, ROUND_WRITES);
    check.expect(release.uncorrectable && release.bad_write == 0 && release.leave == 0, "model: first write stays " + when);
    bench.expect_stop(release, 0, HeldBeatModel::seen_cycle(r, release.bad_beat), when);
  }
  bench.take_errors("first write uncorrectable");

  // UNCORRECTABLE BEHIND OLDER WRITES
  // Round 0 leaves clean. In round 1, against a slow bus, strobe and data bits
  // of beat 9 of the 16-beat write. The older writes leave in full, a single
  // flip before it is counted, one after it is not.
  if (bench.begin(MODE_ROLLBACK, IRQ_FATAL) && bench.wait_round(0)) {
    std::string when = "(strobe and data bits, behind older writes)";
    bench.commit();
    bench.drain(ROUND_WRITES);
    bench.expect_bus(ROUND_WRITES, "(clean round)");
    if (bench.wait_round(1)) {
      size_t first = ROUND_WRITES;
      bench.expect_held(1);
      bench.expect_words(first, first + ROUND_WRITES);
      bench.flip(first + 2, 3, BEAT_DATA + 9);
      bench.flip(first + 4, 9, BEAT_STRB + 6);
      bench.flip(first + 4, 9, BEAT_DATA + 12);
      bench.flip(first + 5, 1, BEAT_CHECK + 3);
      h.device->set_latency(8, 25);
      bench.commit();
      HeldBeatModel::Release release = bench.model.release(first, first + ROUND_WRITES);
      check.expect(release.uncorrectable && release.bad_write == first + 4 && release.corrected == 1,
                   "model: write 4 of the round stays " + when);
      bench.expect_stop(release, first, 0, when);
    }
  }
  bench.take_errors("uncorrectable behind older writes");

  // UNCORRECTABLE CHECK BITS IN THE LAST WRITE
  if (bench.begin(MODE_ROLLBACK, IRQ_FATAL) && bench.wait_round(0)) {
    std::string when = "(two check bits, last write)";
    bench.flip(4, 15, BEAT_DATA + 33);
    bench.flip(5, 0, BEAT_CHECK + 1);
    bench.flip(5, 0, BEAT_CHECK + 4);
    bench.commit();
    HeldBeatModel::Release release = bench.model.release(0, ROUND_WRITES);
    check.expect(release.uncorrectable && release.bad_write == 5 && release.corrected == 1, "model: last write stays " + when);
    bench.expect_stop(release, 0, 0, when);
  }
  bench.take_errors("uncorrectable check bits");

  // UPSETS IN WRITES THAT A ROLLBACK DROPS
  // Two flipped bits and one flipped bit in round 0, then a mismatch. The
  // rollback restores the mode-change checkpoint, so the round is posted again
  // into the same words and leaves clean. Nothing is counted or reported.
  if (bench.begin(MODE_ROLLBACK, IRQ_FATAL | IRQ_CORRECTED) && bench.wait_round(0)) {
    std::string when = "(upsets in dropped writes)";
    bench.flip(0, 1, BEAT_DATA + 3);
    bench.flip(0, 1, BEAT_DATA + 30);
    bench.flip(2, 0, BEAT_STRB + 4);
    size_t restores = h.restore_cycles.size();
    h.fault_window = true;
    h.plan_fault({h.cycle(), false, S_RETIRE});
    bool restored = h.run_until(5000, [&] { return h.restore_cycles.size() > restores; });
    check.expect(restored, "no rollback after the mismatch " + when);
    h.run(200);
    h.fault_window = false;
    size_t posted = bench.log.main_aw.size();
    check.expect(posted == ROUND_WRITES, num(posted) + " writes posted before the rollback " + when);
    bench.model.clear_flips();
    if (restored && posted == ROUND_WRITES && bench.wait_round(1)) {
      size_t again = bench.position(ROUND_WRITES);
      bench.expect_words(0, ROUND_WRITES, again);
      bench.commit();
      bench.drain(ROUND_WRITES);
      bench.expect_bus(ROUND_WRITES, when, ROUND_WRITES);
      bench.expect_corrected(0, when);
      check.expect(bench.log.rst_req_rises.empty(), "rst_req_o raised " + when);
      uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & 0xf;
      check.expect(cause == 0, "FAULT_CAUSE is " + num(cause) + " " + when);
      uint32_t irq = h.read_reg(reg::IRQ_STATUS);
      check.expect(!(irq & (IRQ_FATAL | IRQ_CORRECTED)), "IRQ_STATUS " + hex(irq) + " " + when);
    }
  }
  bench.take_errors("dropped writes");

  // FAIL-SILENT MODE
  // The bus takes nothing while the round is posted, so at most 20 checked
  // beats wait and beats from position 26 on are still unread when flipped.
  // A single flip in beat 12 of the 16-beat write (position 26) and strobe and
  // check bits in beat 1 of the last write (position 31).
  if (bench.begin(MODE_FAIL_SILENT, IRQ_FATAL)) {
    std::string when = "(fail-silent)";
    h.device->set_latency(8, 0);
    if (bench.wait_round(0)) {
      bench.expect_words(0, ROUND_WRITES);
      bench.flip(4, 12, BEAT_DATA + 44);
      bench.flip(5, 1, BEAT_STRB + 2);
      bench.flip(5, 1, BEAT_CHECK + 2);
      h.device->set_latency(8, 70);
      HeldBeatModel::Release release = bench.model.release(0, ROUND_WRITES);
      check.expect(release.uncorrectable && release.bad_write == 5 && release.corrected == 1, "model: last write stays " + when);
      bench.expect_stop(release, 0, 0, when);
    }
  }
  bench.take_errors("fail-silent");

  check.result.detail = num(corrected) + " corrected beats, 4 uncorrectable cases, " + num(h.cycle()) + " cycles";
  return check.result;
}

BeatsResult split_long_burst(const HarnessOptions& options) {
  Check check;
  Harness h(options);
  if (!check.expect(h.ok(), h.load_error())) return check.result;
  const int longest = 256;
  h.main->set_burst_writes(longest);
  h.chk->set_burst_writes(longest);
  PortLog log;
  h.cycle_hook = [&log](uint64_t cycle, const BlockIn& in, const BlockOut& out) { log.sample(cycle, in, out); };

  // PROGRAM
  // Two rounds of bursts of 17, 32 and 256 beats
  const int lengths[3] = {17, 32, 256};
  const size_t count = 6;
  std::vector<ProgramWrite> writes = program_writes(h.main_log, longest);
  bool planned = writes.size() > count;
  for (size_t k = 0; planned && k < count; k++) planned = writes[k].beats == lengths[k % 3];
  check.expect(planned, "the program does not post bursts of 17, 32 and 256 beats");
  if (!planned) {
    h.cycle_hook = nullptr;
    return check.result;
  }
  size_t beats = 0;
  for (size_t k = 0; k < count; k++) beats += size_t(writes[k].beats);

  h.set_reset(true);
  h.run(8);
  h.set_reset(false);
  check.expect(h.set_mode(MODE_SPLIT), "split mode entered");
  check.expect(log.main_aw.empty(), "the program wrote before split mode was entered");
  uint32_t corrected = h.read_reg(reg::CNT_CORRECTED) & 0xffff;
  uint64_t start = h.cycle();

  // every store of the sixth burst retired, so the main had its B
  size_t last_store = writes[count - 1].first + size_t(writes[count - 1].beats);
  bool done = h.run_until(40000, [&] { return h.main_max_index >= last_store; });
  check.expect(done, "the main did not complete the six bursts (reached index " + num(h.main_max_index) + " of " +
                         num(last_store) + ")");
  uint64_t took = h.cycle() - start;
  h.run(200);

  // PASS-THROUGH
  std::vector<Aw> main_aw(log.main_aw.begin(), log.main_aw.begin() + std::min(count, log.main_aw.size()));
  std::vector<Aw> bus_aw(log.bus_aw.begin(), log.bus_aw.begin() + std::min(count, log.bus_aw.size()));
  compare_aw(check, bus_aw, main_aw, count, "accepted on axi_req_o");
  for (size_t k = 0; k < main_aw.size(); k++)
    check.expect(main_aw[k].ax.len == uint64_t(lengths[k % 3] - 1) && main_aw[k].ax.size == 3,
                 "the main's AW " + num(k) + " is " + ax_text(main_aw[k].ax));
  std::vector<Beat> main_w(log.main_w.begin(), log.main_w.begin() + std::min(beats, log.main_w.size()));
  std::vector<Beat> bus_w(log.bus_w.begin(), log.bus_w.begin() + std::min(beats, log.bus_w.size()));
  compare_beats(check, bus_w, main_w, beats, "on axi_req_o");
  bool okay = log.main_b_resp.size() >= count;
  for (size_t k = 0; okay && k < count; k++) okay = log.main_b_resp[k] == 0;
  check.expect(okay, num(log.main_b_resp.size()) + " B responses to the main, the first six must be OKAY");

  // the device and the checker's own device saw the program's stores
  size_t due = h.model->writes_before(writes[count].first).size();
  check.expect(h.device->writes.size() >= due, "device saw " + num(h.device->writes.size()) + " beats, expected " + num(due));
  std::string e = h.model->check_device_writes(h.device->writes, 0, false);
  check.expect(e.empty(), e);
  check.expect(h.chk_device->writes.size() >= due,
               "checker device saw " + num(h.chk_device->writes.size()) + " beats, expected " + num(due));
  e = h.model->check_device_writes(h.chk_device->writes, 0, false);
  check.expect(e.empty(), "checker: " + e);

  // no check, no fault
  bool quiet = true;
  for (uint64_t c : h.err_edges) quiet &= c < start;
  check.expect(quiet, "err_o moved in split mode");
  check.expect(log.rst_req_rises.empty(), "rst_req_o raised in split mode");
  check.expect((h.read_reg(reg::FAULT_CAUSE) & 0xf) == 0, "FAULT_CAUSE set in split mode");
  check.expect((h.read_reg(reg::CNT_CORRECTED) & 0xffff) == corrected, "CNT_CORRECTED moved in split mode");
  for (size_t i = 0; i < h.errors.size() && i < 5; i++) check.expect(false, h.errors[i]);

  h.cycle_hook = nullptr;
  check.result.detail = num(count) + " bursts, " + num(beats) + " beats in " + num(took) + " cycles";
  return check.result;
}
