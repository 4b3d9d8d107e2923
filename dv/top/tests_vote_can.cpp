#include "tests_vote_can.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "canfd.h"
#include "check.h"
#include "flm_regs.h"

namespace {

using Check = ResultCheck<CanResult&>;

// Voting registers
constexpr uint32_t REG_CNT_VOTED = 0x094;
constexpr uint32_t REG_VOTE_STATUS = 0x098;
constexpr uint32_t VOTE_ODD_OUT = 1u << 3;
constexpr uint32_t CAN_DBT0 = 0x0A0;
constexpr uint64_t FTTI_CYCLES = 6000;
constexpr int LOOP_DELAY = 14;
constexpr int IDLE_BITS = 11;

FdRates rates_for(int kbit, int data_kbit) {
  if (data_kbit == 8000) return rates_1m_8m();
  FdTiming nominal{kbit == 125 ? 39 : kbit == 500 ? 9 : 4, 6, 3, 3, 0};
  return {std::to_string(kbit) + " kbit/s", nominal, nominal};
}

bool channel_ready(Harness& h, int channel, uint64_t not_before, uint64_t limit) {
  const uint64_t end = h.cycle() + limit;
  while (h.cycle() < end) {
    if (h.cycle() >= not_before) {
      const uint32_t status = h.read_reg(reg::STATUS);
      const bool armed = (status >> (FLM_STATUS_CAN_ARMED_SHIFT + channel)) & 1;
      if (armed && !(status & FLM_STATUS_RB_ACTIVE)) return true;
    }
    h.run(40);
  }
  return false;
}

size_t count(const std::vector<FdNode::Received>& list, const FdFrame& frame, size_t from) {
  size_t n = 0;
  for (size_t i = from; i < list.size(); i++) n += same_frame(list[i].frame, frame);
  return n;
}

size_t count(const std::vector<FdFrame>& list, const FdFrame& frame, size_t from) {
  size_t n = 0;
  for (size_t i = from; i < list.size(); i++) n += same_frame(list[i], frame);
  return n;
}

// The first cycle from first on in which the three copies do not all agree
uint64_t first_difference(const FdBench& bench, uint64_t first, uint64_t last) {
  for (uint64_t t = std::max<uint64_t>(first, STAGGER); t <= last; t++) {
    const int main = bench.main_tx(0, t - STAGGER);
    if (main != bench.chk_tx(0, t) || main != bench.thd_tx(0, t)) return t;
  }
  return 0;
}

void setup(Harness& h, FdBench& bench, Check& c) {
  reset_block(h);
  h.configure_windows();
  bench.write_timing(0);
  h.write_reg(reg::RB_LIMIT, 0);
  h.write_reg(reg::CKPT_TIMER, 2500);
  h.write_reg(reg::FTTI, uint32_t(FTTI_CYCLES));
  h.fault_window = true;
  c.expect(h.set_mode(MODE_ROLLBACK), "rollback mode entered");
}

void check_no_fatal(Check& c, Harness& h, const std::string& name) {
  const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
  c.expect(!h.rst_req() && cause == FLM_CAUSE_NONE, name + ": fatal fault, FAULT_CAUSE " + num(cause));
}

}  // namespace

CanResult vote_can_upsets(const HarnessOptions& options, int kbit, int data_kbit, const std::string& vcd) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  const FdRates rates = rates_for(kbit, data_kbit);
  const bool fd = data_kbit != 0;
  FdBench bench(h, rates, 1u, vcd, LOOP_DELAY);
  bench.voting = true;
  FdBench::Channel& ch = bench.channel(0);
  // both nodes are added before either is referenced, because adding moves them
  const int sender_index = bench.add_node(0), receiver_index = bench.add_node(0);
  FdNode& sender = bench.node(0, sender_index);
  FdNode& receiver = bench.node(0, receiver_index);
  const uint64_t nominal = uint64_t(rates.nominal.clocks());

  setup(h, bench, c);
  c.expect(h.set_mode(MODE_VOTING, 400000), "voting mode entered");
  c.expect((h.read_reg(reg::MODE) & FLM_MODE_MASK) == 3, "MODE reads voting");
  // the entry reset every copy, which take part in frames once they have integrated
  h.run((IDLE_BITS + 1) * nominal);

  // An upset in the receive path makes a copy drop the frame, so it sends no ACK and
  // flags after the ACK delimiter, where the other copies acknowledge. An upset in the
  // transmit path inverts one identifier bit of the copies' own frame.
  struct Upset {
    int copy;  // 0 main, 1 checker, 2 third
    bool receive;
  };
  const std::vector<Upset> upsets = {{0, true}, {1, true}, {2, true}, {0, false}, {1, false}, {2, false}};
  static const char* const copies[] = {"main", "checker", "third"};
  uint64_t last_d = 0;
  int flags = 0, received_flags = 0;
  int64_t offset_min = INT64_MAX, offset_max = INT64_MIN;
  for (size_t n = 0; n < upsets.size(); n++) {
    const Upset& u = upsets[n];
    const std::string name = rates.name + ", " + (u.receive ? "receive" : "transmit") + " upset of the " +
                             copies[u.copy] + " copy";
    const uint64_t not_before = last_d ? last_d + FTTI_CYCLES + 64 : 0;
    if (!c.expect(channel_ready(h, 0, not_before, FTTI_CYCLES + 400 * nominal), name + ": channel not Armed")) break;
    FdNode* nodes[] = {&ch.main, &ch.checker, &ch.third};
    FdNode& upset = *nodes[u.copy];
    std::array<size_t, 3> received{}, sent{};
    for (int k = 0; k < 3; k++) {
      received[k] = nodes[k]->received.size();
      sent[k] = nodes[k]->sent.size();
    }
    const size_t receiver_before = receiver.received.size(), decoded_before = ch.decoder.received.size();
    const size_t d_before = h.disagree_cycles[0].size(), f_before = h.flag_starts[0].size();
    const uint32_t voted = h.read_reg(REG_CNT_VOTED) & 0xffff;
    const uint64_t start = h.cycle() + 2 * nominal;
    const FdFrame frame = fd ? fd_frame(uint32_t(0x240 + n), 8, true, false, uint32_t(90 + n))
                             : classical_frame(uint32_t(0x240 + n), 4, false, uint32_t(90 + n));
    if (u.receive) {
      sender.queue(frame, start);
      upset.upset_rx(FdField::DATA, 3);
    } else {
      bench.queue(0, frame, start);
      upset.flip(FdField::ID, 4);
    }
    bool done = h.run_until(FTTI_CYCLES + 1000 * nominal, [&] {
      return bench.settled(0) && !sender.pending() && h.cycle() > start + 40 * nominal;
    });
    h.run(12 * nominal);
    c.expect(done, name + ": the bus did not settle");

    // DISAGREEMENT AND FLAG
    const uint64_t d = first_difference(bench, start, h.cycle() - 1);
    if (!c.expect(d != 0 && h.disagree_cycles[0].size() > d_before, name + ": the copies never differed")) continue;
    c.expect(h.disagree_cycles[0][d_before] == d,
             name + ": the harness saw the disagreement in " + num(h.disagree_cycles[0][d_before]) + ", expected " + num(d));
    last_d = d;
    if (!c.expect(h.flag_starts[0].size() > f_before, name + ": no error flag on TXD")) continue;
    const uint64_t f = h.flag_starts[0][f_before];
    // The copies differ from the first clock of a bit of their own frame, or from the
    // first clock of the ACK slot of a received frame, so the next bit boundary is one
    // nominal bit later.
    // In the copies' own frame they differ from the first clock of a bit, so the next
    // boundary is one nominal bit later. In a received frame the boundary follows the
    // delayed RX and falls within one bit.
    flags++;
    std::printf("  %s: copies differ in %" PRIu64 ", flag at D+%" PRIu64 "\n", name.c_str(), d, f - d);
    if (u.receive) {
      received_flags++;
      c.expect(f > d && f <= d + nominal, name + ": flag at D+" + num(f - d) + ", not within one bit of the difference");
    } else {
      const int64_t offset = int64_t(f) - int64_t(d + nominal);
      offset_min = std::min(offset_min, offset);
      offset_max = std::max(offset_max, offset);
      c.expect(offset == 0, name + ": flag at D+" + num(f - d) + ", expected D+" + num(nominal));
    }

    // ONE OUTCOME
    for (int k = 1; k < 3; k++) {
      c.expect(count(nodes[k]->received, frame, received[k]) == count(nodes[0]->received, frame, received[0]),
               name + ": the " + copies[k] + " copy received the frame a different number of times from the main");
      c.expect(count(nodes[k]->sent, frame, sent[k]) == count(nodes[0]->sent, frame, sent[0]),
               name + ": the " + copies[k] + " copy sent the frame a different number of times from the main");
    }
    c.expect(count(receiver.received, frame, receiver_before) == 1,
             name + ": the other node read the frame " + num(count(receiver.received, frame, receiver_before)) +
                 " times");
    c.expect(count(ch.decoder.received, frame, decoded_before) == 1,
             name + ": the harness decoder read the frame " + num(count(ch.decoder.received, frame, decoded_before)) +
                 " times");
    c.expect((h.read_reg(REG_CNT_VOTED) & 0xffff) == voted, name + ": CNT_VOTED moved, a half was outvoted");
    c.expect(!(h.read_reg(REG_VOTE_STATUS) & VOTE_ODD_OUT), name + ": a half is out of the compare");
    check_no_fatal(c, h, name);
  }
  bench.close_vcd();

  const FdBench::Delay& delay = bench.delay[0];
  std::printf("guardian flag in voting at %s: offsets %+" PRId64 " to %+" PRId64 " from the next bit boundary over %d "
              "transmit upsets, %d receive upsets flagged within one bit, transmit delay %d to %d clocks over %" PRIu64
              " edges\n",
              rates.name.c_str(), offset_min, offset_max, flags - received_flags, received_flags, delay.min, delay.max,
              delay.edges);
  c.expect(flags == int(upsets.size()), num(uint64_t(flags)) + " of " + num(upsets.size()) + " upsets flagged");
  c.expect(delay.edges > 0 && delay.min == STAGGER && delay.max == STAGGER,
           "transmit delay from " + std::to_string(delay.min) + " to " + std::to_string(delay.max) + " clocks");
  c.expect(h.txd_violations == 0, num(uint64_t(h.txd_violations)) + " cycles of TXD outside the gate rule");
  c.take(h.errors, "harness: ");
  result.detail = num(uint64_t(flags)) + " upsets, delay " + std::to_string(delay.min) + " to " + std::to_string(delay.max);
  return result;
}

CanResult vote_entry_exit_frames(const HarnessOptions& options, const std::string& vcd) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  // A long extended frame at 125 kbit/s spans the mode-change checkpoint.
  const FdRates rates = rates_for(125, 0);
  FdBench bench(h, rates, 1u, vcd, LOOP_DELAY);
  FdBench::Channel& ch = bench.channel(0);
  FdNode& receiver = bench.node(0, bench.add_node(0));
  const uint64_t nominal = uint64_t(rates.nominal.clocks());
  setup(h, bench, c);

  struct Change {
    Mode from, to;
  };
  const std::vector<Change> changes = {
      {MODE_ROLLBACK, MODE_VOTING},    {MODE_VOTING, MODE_ROLLBACK}, {MODE_FAIL_SILENT, MODE_VOTING},
      {MODE_VOTING, MODE_FAIL_SILENT}, {MODE_SPLIT, MODE_VOTING},    {MODE_VOTING, MODE_SPLIT},
  };
  static const char* const names[] = {"fail-silent", "rollback", "split", "voting"};
  std::vector<FdFrame> frames;
  for (size_t n = 0; n < changes.size(); n++) {
    const Change& m = changes[n];
    const std::string name = std::string(names[m.from]) + " to " + names[m.to];
    if (h.mode != m.from) c.expect(h.set_mode(m.from, 400000), name + ": " + names[m.from] + " entered");
    bench.voting = h.mode == MODE_VOTING;
    const bool ready = h.mode == m.from && (h.mode == MODE_SPLIT || channel_ready(h, 0, 0, 400 * nominal));
    if (!c.expect(ready, name + ": channel not ready")) break;
    const size_t flags = h.flag_starts[0].size(), d_before = h.disagree_cycles[0].size();
    const size_t got = receiver.received.size();
    const FdFrame frame = classical_frame(uint32_t(0x0123456 + n), 8, true, uint32_t(120 + n));
    frames.push_back(frame);
    const uint64_t start = h.cycle() + 2 * nominal;
    bench.queue(0, frame, start);
    h.run_until(40 * nominal, [&] { return ch.main.sending(); });
    h.run(10 * nominal);
    // MODE is written ten bits into the frame, and the change completes after it.
    c.expect(h.set_mode(m.to, 800000), name + ": " + names[m.to] + " entered");
    bench.voting = h.mode == MODE_VOTING;
    h.run_until(400 * nominal, [&] { return bench.settled(0) && receiver.received.size() > got; });
    h.run(12 * nominal);
    const size_t read = count(receiver.received, frame, got);
    std::printf("  %s: the frame from %" PRIu64 " read %zu times by the other node\n", name.c_str(), start, read);
    c.expect(read == 1, name + ": the other node read the frame " + num(read) + " times");
    c.expect(h.flag_starts[0].size() == flags, name + ": error flag on TXD");
    c.expect(h.disagree_cycles[0].size() == d_before, name + ": the copies disagreed");
    c.expect(count(ch.main.sent, frame, 0) == 1, name + ": the main copy sent the frame " +
                                                      num(count(ch.main.sent, frame, 0)) + " times");
    check_no_fatal(c, h, name);
  }
  bench.close_vcd();

  // SIGROK
  SigrokRead read = sigrok_read(bench.vcd_path(), 0, rates);
  c.expect(read.ran, "sigrok-cli: " + read.error);
  if (read.ran) {
    for (const FdFrame& frame : frames) {
      int seen = 0, clean = 0;
      for (const SigrokFrame& s : read.frames) {
        if (s.id != frame.id || s.data != frame.data) continue;
        seen++;
        clean += s.clean;
      }
      c.expect(seen == 1 && clean == 1, "sigrok read " + frame_text(frame) + " " + num(uint64_t(seen)) + " times, " +
                                            num(uint64_t(clean)) + " clean");
    }
    c.expect(read.flagged == 0, "sigrok flagged " + num(uint64_t(read.flagged)) + " pieces");
    std::printf("  sigrok read %zu frames in %d pieces, %d flagged\n", read.frames.size(), read.pieces, read.flagged);
  }
  c.take(h.errors, "harness: ");
  result.detail = num(changes.size()) + " mode changes with a frame on the bus";
  return result;
}
