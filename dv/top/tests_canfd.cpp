#include "tests_canfd.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>

#include "check.h"
#include "draw.h"
#include "flm_regs.h"

namespace {

using Check = ResultCheck<CanResult&>;

constexpr uint32_t CAN_DBT0 = 0x0A0;
constexpr uint64_t FTTI_CYCLES = 6000;
constexpr int FLAG_BITS = 6;
constexpr int LOOP_DELAY = 14;  // can_txd_o to can_rxd_i
constexpr uint64_t WINNER_LEAD = 5;

// CASES
enum class Kind {
  CLEAN,
  FLIP,        // one copy inverts one bit of its own frame
  LOST,        // another node wins arbitration, and one copy may invert a bit of that frame
  NODE_ERROR,  // another node flags an error in the copies' frame, and one copy may invert a bit of the retry
};

enum class Phase { NONE, ARBITRATION, CONTROL, DATA, CRC, END };

struct FdCase {
  std::string name;
  Kind kind;
  FdFrame frame;
  bool flip_main = false;
  FdField field = FdField::SOF;
  int index = -1;  // -1: no bit inverted
  FdFrame other;   // the other node's frame, or the field of its error flag below
  FdField error_field = FdField::DATA;
  int error_index = 0;
  // With index -1: the copy inverts the first bit that starts this many nominal
  // bits after the main copy's own error flag
  double after_flag = 0;
  int node_start_after = 11;
};

Phase phase_of(const FdBits& bits, int k) {
  FdField f = bits.bits[k].field;
  if (k <= bits.arbitration_last) return Phase::ARBITRATION;
  if (f == FdField::STUFF_COUNT || f == FdField::FIXED_STUFF || f == FdField::CRC || f == FdField::CRC_DELIMITER)
    return Phase::CRC;
  if (f == FdField::DATA || (f == FdField::STUFF && bits.bits[k - 1].field == FdField::DATA)) return Phase::DATA;
  if (k > bits.crc_delimiter) return Phase::END;
  return Phase::CONTROL;
}

// Clocks from the first clock of bit k of the frame to the next bit boundary,
// by the rules of the data phase. The bit in which the copies disagree is taken
// as TXD shows it, which is recessive, so a BRS bit of either value switches.
uint64_t bit_clocks(const FdRates& rates, const FdBits& bits, int k, bool disagreed) {
  if (k >= int(bits.bits.size())) return uint64_t(rates.nominal.clocks());
  const FdBit& bit = bits.bits[k];
  bool fd = bits.find(FdField::BRS, 0) >= 0;
  if (bit.field == FdField::BRS && (bits.brs >= 0 || disagreed)) return uint64_t(rates.brs_clocks());
  if (fd && bits.brs < 0) return uint64_t(rates.nominal.clocks());
  if (bits.brs >= 0 && k == bits.crc_delimiter) return uint64_t(rates.crc_delimiter_clocks());
  if (bits.data_bit(k)) return uint64_t(rates.data.clocks());
  return uint64_t(rates.nominal.clocks());
}

// The last agreed edge up to cycle d and after cycle from, 0 when there is none
uint64_t last_agreed_edge(const FdBench& bench, int c, uint64_t d, uint64_t from) {
  for (uint64_t t = d; t > from + STAGGER + 1; t--) {
    int main_now = bench.main_tx(c, t - STAGGER), main_before = bench.main_tx(c, t - STAGGER - 1);
    int chk_now = bench.chk_tx(c, t), chk_before = bench.chk_tx(c, t - 1);
    if (main_now != main_before && chk_now != chk_before && main_now == chk_now) return t;
  }
  return 0;
}

bool channel_ready(Harness& h, int channel, uint64_t not_before, uint64_t limit) {
  uint64_t end = h.cycle() + limit;
  while (h.cycle() < end) {
    if (h.cycle() >= not_before) {
      uint32_t status = h.read_reg(reg::STATUS);
      bool armed = (status >> (FLM_STATUS_CAN_ARMED_SHIFT + channel)) & 1;
      if (armed && !(status & FLM_STATUS_RB_ACTIVE)) return true;
    }
    h.run(40);
  }
  return false;
}

template <typename List>
bool contains(const List& list, const FdFrame& frame) {
  for (const auto& item : list)
    if (same_frame(item, frame)) return true;
  return false;
}

bool received(const std::vector<FdNode::Received>& list, const FdFrame& frame, size_t from) {
  for (size_t i = from; i < list.size(); i++)
    if (same_frame(list[i].frame, frame)) return true;
  return false;
}

std::vector<FdCase> rate_pair_cases() {
  std::vector<FdCase> cases;
  auto clean = [&](const std::string& name, const FdFrame& frame) {
    FdCase c{name, Kind::CLEAN, frame};
    cases.push_back(c);
  };
  auto flip = [&](const FdFrame& frame, bool main, FdField field, int index) {
    FdCase c{"", Kind::FLIP, frame, main, field, index};
    c.name = std::string(main ? "main" : "checker") + " " + field_name(field) + " " + std::to_string(index) + " of " +
             frame_text(frame);
    cases.push_back(c);
  };

  // lengths, formats and BRS
  clean("FD base, 0 bytes, BRS", fd_frame(0x123, 0, true));
  clean("FD base, 8 bytes, BRS", fd_frame(0x0a5, 8, true, false, 2));
  clean("FD extended, 12 bytes, BRS", fd_frame(0x1234567, 12, true, true, 3));
  clean("FD base, 16 bytes, no BRS", fd_frame(0x321, 16, false, false, 4));
  clean("FD base, 20 bytes, BRS", fd_frame(0x2f0, 20, true, false, 5));
  clean("FD extended, 64 bytes, BRS", fd_frame(0x0badcafe & 0x1fffffff, 64, true, true, 6));
  clean("classical base, 8 bytes", classical_frame(0x1a2, 8, false, 7));
  clean("classical extended, 3 bytes", classical_frame(0x00abcdef, 3, true, 8));

  // a data field with dynamic stuff bits in it
  FdFrame zeros = fd_frame(0x155, 12, true);
  zeros.data.assign(12, 0x00);
  FdFrame ones = fd_frame(0x2aa, 24, true, false, 9);
  ones.data.assign(24, 0xff);

  // arbitration and control fields
  flip(fd_frame(0x3c5, 8, true, false, 10), false, FdField::ID, 2);
  flip(fd_frame(0x3c5, 8, true, false, 11), true, FdField::ID, 9);
  flip(fd_frame(0x1234567, 8, true, true, 12), false, FdField::EXT_ID, 5);
  flip(fd_frame(0x0e1, 8, true, false, 13), true, FdField::FDF, 0);
  flip(fd_frame(0x0e1, 12, true, false, 14), false, FdField::BRS, 0);
  flip(fd_frame(0x0e2, 12, false, false, 15), true, FdField::BRS, 0);
  flip(fd_frame(0x0e3, 12, true, false, 16), true, FdField::ESI, 0);
  flip(fd_frame(0x0e4, 12, true, false, 17), false, FdField::DLC, 1);

  // data phase
  flip(fd_frame(0x2b4, 8, true, false, 18), false, FdField::DATA, 0);
  flip(fd_frame(0x2b5, 64, true, true, 19), true, FdField::DATA, 300);
  flip(zeros, false, FdField::STUFF, 4);
  flip(ones, true, FdField::STUFF, 10);
  flip(fd_frame(0x2b6, 16, false, false, 20), false, FdField::DATA, 40);
  flip(classical_frame(0x2b7, 8, false, 21), true, FdField::DATA, 20);

  // CRC field
  flip(fd_frame(0x1c1, 8, true, false, 22), true, FdField::STUFF_COUNT, 1);
  flip(fd_frame(0x1c2, 8, true, false, 23), false, FdField::FIXED_STUFF, 0);
  flip(fd_frame(0x1c3, 32, true, false, 24), true, FdField::FIXED_STUFF, 3);
  flip(fd_frame(0x1c4, 8, true, false, 25), false, FdField::CRC, 16);
  flip(fd_frame(0x1c5, 48, true, false, 26), true, FdField::CRC, 20);
  flip(fd_frame(0x1c6, 8, true, false, 27), false, FdField::CRC_DELIMITER, 0);
  flip(fd_frame(0x1c7, 8, false, false, 28), true, FdField::CRC_DELIMITER, 0);

  // ACK field and EOF after a data phase
  flip(fd_frame(0x1d0, 8, true, false, 29), true, FdField::ACK_DELIMITER, 0);
  flip(fd_frame(0x1d1, 8, true, false, 30), false, FdField::END_OF_FRAME, 6);

  // another node wins arbitration with an FD frame, and a copy inverts a bit
  // of that frame in its data phase and at its CRC delimiter
  FdCase lost{"arbitration lost to an FD frame", Kind::LOST, fd_frame(0x345, 8, true, false, 31)};
  lost.other = fd_frame(0x344, 16, true, false, 32);
  cases.push_back(lost);
  FdCase lost_data = lost;
  lost_data.name = "arbitration lost, checker DATA 5 of the winner";
  lost_data.frame = fd_frame(0x346, 8, true, false, 33);
  lost_data.other = fd_frame(0x340, 20, true, false, 34);
  lost_data.field = FdField::DATA;
  lost_data.index = 5;
  cases.push_back(lost_data);
  FdCase lost_delimiter = lost;
  lost_delimiter.name = "arbitration lost, main CRC delimiter of the winner";
  lost_delimiter.frame = fd_frame(0x5a0, 8, true, false, 37);
  lost_delimiter.other = fd_frame(0x595, 12, true, false, 38);
  lost_delimiter.flip_main = true;
  lost_delimiter.field = FdField::CRC_DELIMITER;
  lost_delimiter.index = 0;
  cases.push_back(lost_delimiter);

  // another node's error flag at several bits of the data phase, then a
  // disagreement in the retry, in the copies' error delimiter and in intermission
  FdCase node_error{"error flag of another node at DATA 12", Kind::NODE_ERROR, fd_frame(0x0f1, 20, true, false, 35)};
  node_error.error_field = FdField::DATA;
  node_error.error_index = 12;
  cases.push_back(node_error);
  FdCase retry_flip = node_error;
  retry_flip.name = "error flag of another node at ESI, then main DATA 100 of the retry";
  retry_flip.frame = fd_frame(0x0f2, 20, true, false, 36);
  retry_flip.error_field = FdField::ESI;
  retry_flip.error_index = 0;
  retry_flip.flip_main = true;
  retry_flip.field = FdField::DATA;
  retry_flip.index = 100;
  cases.push_back(retry_flip);
  FdCase in_delimiter = node_error;
  in_delimiter.name = "error flag of another node at CRC 3, then checker in the error delimiter";
  in_delimiter.frame = fd_frame(0x0f3, 8, true, false, 39);
  in_delimiter.error_field = FdField::CRC;
  in_delimiter.error_index = 3;
  in_delimiter.after_flag = 9.5;
  cases.push_back(in_delimiter);
  FdCase in_intermission = node_error;
  in_intermission.name = "error flag of another node at stuff count 2, then main in intermission";
  in_intermission.frame = fd_frame(0x0f4, 12, true, false, 40);
  in_intermission.error_field = FdField::STUFF_COUNT;
  in_intermission.error_index = 2;
  in_intermission.flip_main = true;
  in_intermission.after_flag = 15.5;
  cases.push_back(in_intermission);

  // another node, whose timing leads, starts a frame in the third bit of
  // intermission after an error frame, the copies join it and lose, and the
  // checker copy inverts a data bit of it
  FdCase third_bit{"frame in the third intermission bit, checker DATA 3 of it", Kind::LOST,
                   fd_frame(0x3f0, 8, true, false, 41)};
  third_bit.other = fd_frame(0x0f0, 12, true, false, 42);
  third_bit.error_field = FdField::DATA;
  third_bit.error_index = 20;
  third_bit.node_start_after = 10;
  third_bit.field = FdField::DATA;
  third_bit.index = 3;
  cases.push_back(third_bit);
  return cases;
}

// sigrok-cli against the harness decoder: every frame the decoder read is read
// by sigrok too, unless the decoder cannot read it, in which case sigrok must
// not read it clean either. Every flag, given as an RXD cycle, falls in a piece
// that sigrok flags.
void check_sigrok(Check& c, const SigrokRead& read, const FdRates& rates, const std::vector<FdNode::Received>& frames,
                  const std::vector<uint64_t>& flags, const std::string& lead) {
  c.expect(read.ran, lead + "sigrok-cli: " + read.error);
  if (!read.ran) return;
  std::vector<bool> used(read.frames.size(), false);
  auto take = [&](const FdFrame& frame) {
    for (size_t i = 0; i < read.frames.size(); i++) {
      if (used[i] || read.frames[i].id != frame.id || read.frames[i].data != frame.data) continue;
      used[i] = true;
      return true;
    }
    return false;
  };
  int readable = 0, found = 0, unreadable = 0, missing = 0;
  for (const FdNode::Received& r : frames) {
    std::string reason;
    if (!sigrok_can_read(r.frame, rates, &reason)) {
      unreadable++;
      std::printf("  %ssigrok cannot read %s: %s\n", lead.c_str(), frame_text(r.frame).c_str(), reason.c_str());
      c.expect(!take(r.frame), lead + "sigrok read " + frame_text(r.frame) + ", which the harness takes as unreadable");
      continue;
    }
    readable++;
    if (take(r.frame)) found++;
    else if (missing++ < 5) c.expect(false, lead + "sigrok did not read " + frame_text(r.frame));
  }
  if (missing > 5) c.expect(false, lead + num(uint64_t(missing - 5)) + " further frames not read by sigrok");
  int flagged = 0;
  for (uint64_t cycle : flags) {
    const SigrokRead::Span* span = read.span_at(cycle);
    if (span && span->frames > span->clean) flagged++;
    else c.expect(false, lead + "sigrok did not flag the piece with the flag at RXD cycle " + num(cycle));
  }
  std::printf("  %ssigrok read %d of %d readable frames (%d more it cannot read), flagged %d of %zu flags in %d "
              "pieces\n",
              lead.c_str(), found, readable, unreadable, flagged, flags.size(), read.pieces);
}

CanResult run_cases(const HarnessOptions& options, const FdRates& rates, const std::string& vcd,
                    const std::vector<FdCase>& cases);

}  // namespace

CanResult canfd_rate_pair(const HarnessOptions& options, const FdRates& rates, const std::string& vcd) {
  return run_cases(options, rates, vcd, rate_pair_cases());
}

CanResult canfd_cases(const HarnessOptions& options, const std::string& kind, const std::string& vcd) {
  std::vector<FdCase> cases;
  for (const FdCase& fc : rate_pair_cases()) {
    bool third_bit = fc.node_start_after != 11;
    if ((kind == "lost" && fc.kind == Kind::LOST && !third_bit) || (kind == "other_flag" && fc.kind == Kind::NODE_ERROR) ||
        (kind == "third_bit" && third_bit))
      cases.push_back(fc);
  }
  if (cases.empty()) {
    CanResult result;
    result.failures.push_back("no cases of kind " + kind);
    return result;
  }
  return run_cases(options, rates_1m_8m(), vcd, cases);
}

namespace {

CanResult run_cases(const HarnessOptions& options, const FdRates& rates, const std::string& vcd,
                    const std::vector<FdCase>& cases) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  FdBench bench(h, rates, 1u, vcd, LOOP_DELAY);
  FdBench::Channel& ch = bench.channel(0);
  int other = bench.add_node(0);
  FdNode& node = bench.node(0, other);
  const int ch0 = 0;
  const uint64_t nominal = uint64_t(rates.nominal.clocks());

  reset_block(h);
  h.configure_windows();
  bench.write_timing(ch0);
  uint32_t dbt = h.read_reg(CAN_DBT0);
  c.expect(dbt == rates.data.reg(), "CAN_DBT0 reads " + hex(dbt) + " after a write of " + hex(rates.data.reg()));
  h.write_reg(reg::RB_LIMIT, 0);
  h.write_reg(reg::CKPT_TIMER, 2500);
  h.write_reg(reg::FTTI, uint32_t(FTTI_CYCLES));
  c.expect(h.set_mode(MODE_ROLLBACK), "rollback mode entered");
  h.fault_window = true;

  struct Measure {
    int count = 0;
    int64_t min = INT64_MAX, max = INT64_MIN;
    int by_phase[6] = {};
  } flag;
  uint64_t last_d = 0;
  int cases_run = 0, received_flags = 0;
  for (const FdCase& fc : cases) {
    std::string name = fc.name;
    uint64_t not_before = last_d ? last_d + FTTI_CYCLES + 64 : 0;
    if (!c.expect(channel_ready(h, ch0, not_before, FTTI_CYCLES + 400 * nominal), name + ": channel not Armed"))
      break;
    cases_run++;
    size_t sent_before = ch.main.sent.size();
    size_t node_seen = node.received.size();
    size_t decoded = ch.decoder.received.size();
    size_t d_before = h.disagree_cycles[ch0].size();
    size_t f_before = h.flag_starts[ch0].size();
    size_t main_bits = ch.main.bit_starts.size(), chk_bits = ch.checker.bit_starts.size();
    size_t flips_main = ch.main.flipped_bits.size(), flips_chk = ch.checker.flipped_bits.size();
    size_t sofs_before = ch.main.sof_cycles.size();
    int lost_before = ch.main.lost_arbitration;
    uint64_t start = h.cycle() + 2 * nominal;
    std::printf("  case %s from cycle %" PRIu64 "\n", name.c_str(), start);

    bench.queue(ch0, fc.frame, start);
    bool third_bit = fc.node_start_after != 11;
    node.start_after = fc.node_start_after;
    // The winner starts a few clocks ahead on the bus, so the copies see its SOF
    // soon after their own and have less phase error to remove with SJW 0 when
    // they lose arbitration. In the third-bit case it waits for the error frame.
    if (fc.kind == Kind::LOST) node.queue(fc.other, third_bit ? start + 5 * nominal : start - WINNER_LEAD);
    if (fc.kind == Kind::NODE_ERROR || third_bit) node.error_at(fc.error_field, fc.error_index);
    size_t node_flags = node.flag_starts.size(), main_flags = ch.main.flag_starts.size();
    if (third_bit || fc.after_flag > 0) {
      bool flagged = h.run_until(400 * nominal, [&] {
        return third_bit ? node.flag_starts.size() > node_flags : ch.main.flag_starts.size() > main_flags;
      });
      c.expect(flagged, name + ": no error flag of the " + (third_bit ? "other node" : "copies"));
    }
    if (fc.index >= 0) bench.flip(ch0, fc.flip_main, fc.field, fc.index);
    if (fc.after_flag > 0 && ch.main.flag_starts.size() > main_flags) {
      uint64_t at = ch.main.flag_starts[main_flags] + uint64_t(fc.after_flag * double(nominal));
      (fc.flip_main ? ch.main : ch.checker).flip_at(fc.flip_main ? at : at + STAGGER);
    }
    bool inverts = fc.index >= 0 || fc.after_flag > 0;

    // A node that always starts in the third intermission bit keeps the bus from
    // idle, and the guardian from its re-arm, so it does so only until the copy
    // has inverted its bit.
    const FdNode& inverter = fc.flip_main ? ch.main : ch.checker;
    size_t inverted = inverter.flipped_bits.size();
    if (third_bit) h.run_until(1000 * nominal, [&] { return inverter.flipped_bits.size() > inverted; });
    node.start_after = 11;
    bool done = h.run_until(FTTI_CYCLES + 2000 * nominal, [&] {
      return ch.main.sent.size() > sent_before && bench.settled(ch0) && h.cycle() > start + 20 * nominal;
    });
    h.run(4 * nominal);
    c.expect(done, name + ": the copies did not send the frame (main copy: " + ch.main.last_error + ")");
    c.expect(contains(ch.checker.sent, fc.frame), name + ": the checker copy did not send the frame");
    c.expect(received(node.received, fc.frame, node_seen), name + ": the other node did not receive the frame");
    c.expect(received(ch.decoder.received, fc.frame, decoded), name + ": the harness decoder did not read the frame");
    if (fc.kind == Kind::LOST) {
      c.expect(ch.main.lost_arbitration > lost_before, name + ": the copies never lost arbitration");
      c.expect(received(ch.main.received, fc.other, 0), name + ": the main copy did not receive the winner");
      c.expect(received(ch.decoder.received, fc.other, decoded), name + ": the harness decoder did not read the winner");
    }
    if (third_bit) {
      bool joined = false;
      for (size_t n = ch.main.sof_cycles.size(); n-- > sofs_before;) joined |= ch.main.joined[n];
      c.expect(joined, name + ": the copies never took an SOF of the other node as the start of their own frame");
    }

    // DISAGREEMENT AND FLAG
    size_t d_count = h.disagree_cycles[ch0].size() - d_before;
    size_t f_count = h.flag_starts[ch0].size() - f_before;
    if (!inverts) {
      c.expect(d_count == 0 && f_count == 0,
               name + ": " + num(d_count) + " disagreements and " + num(f_count) + " flags on a clean frame");
      continue;
    }
    const FdNode& flipper = fc.flip_main ? ch.main : ch.checker;
    size_t flips = flipper.flipped_bits.size() - (fc.flip_main ? flips_main : flips_chk);
    if (!c.expect(flips == 1, name + ": the copy never reached the bit to invert")) continue;
    if (!c.expect(d_count >= 1 && f_count >= 1,
                  name + ": " + num(d_count) + " disagreements and " + num(f_count) + " flags, expected one of each"))
      continue;
    uint64_t d = h.disagree_cycles[ch0][d_before];
    uint64_t f = h.flag_starts[ch0][f_before];
    // A flag late in the frame can still run when the case has seen its frame sent, and
    // the trace reads recessive past the present cycle.
    if (h.cycle() < f + (FLAG_BITS + 1) * nominal) h.run(f + (FLAG_BITS + 1) * nominal - h.cycle());
    uint64_t dominant = 0;
    for (uint64_t t = f; t < f + FLAG_BITS * nominal; t++) dominant += !bench.txd(ch0, t);
    // On a wrong flag length, the dominant runs of TXD and the agreed edges of the
    // copies from the flag start, for the report
    auto flag_trace = [&] {
      std::string text = "; TXD dominant at";
      uint64_t end = f + 16 * nominal;
      for (uint64_t t = f; t < end; t++)
        if (!bench.txd(ch0, t) && (t == f || bench.txd(ch0, t - 1))) {
          uint64_t u = t;
          while (u < end && !bench.txd(ch0, u)) u++;
          text += " F+" + num(t - f) + " to F+" + num(u - f - 1);
        }
      text += "; agreed edges of the copies at";
      for (uint64_t t = f; t < end; t++) {
        int main_now = bench.main_tx(ch0, t - STAGGER), main_before = bench.main_tx(ch0, t - STAGGER - 1);
        int chk_now = bench.chk_tx(ch0, t), chk_before = bench.chk_tx(ch0, t - 1);
        if (main_now != main_before && chk_now != chk_before && main_now == chk_now)
          text += " F+" + num(t - f) + (main_now ? " up" : " down");
      }
      return text;
    };
    bool ends = bench.txd(ch0, f + FLAG_BITS * nominal) == 1;
    c.expect(dominant == FLAG_BITS * nominal && ends, name + ": flag not dominant for exactly six nominal bits (" +
                                                          num(FLAG_BITS * nominal) + " cycles)" + flag_trace());
    last_d = d;
    uint64_t flipped_at = flipper.flipped_bits.back() + (fc.flip_main ? STAGGER : 0);
    c.expect(d == flipped_at, name + ": disagreement in cycle " + num(d) + ", the inverted bit reaches the guardian in " +
                                  num(flipped_at));
    const FdNode& steady = fc.flip_main ? ch.checker : ch.main;
    size_t from = fc.flip_main ? chk_bits : main_bits;
    uint64_t lead = fc.flip_main ? 0 : STAGGER;
    uint64_t copy_next = ~0ull;
    for (size_t i = from; i < steady.bit_starts.size(); i++)
      if (steady.bit_starts[i].cycle + lead > d) copy_next = std::min(copy_next, steady.bit_starts[i].cycle + lead);
    for (uint64_t start_flag : steady.flag_starts)
      if (start_flag + lead > d) copy_next = std::min(copy_next, start_flag + lead);

    Phase phase = Phase::DATA;
    if (fc.kind == Kind::LOST) {
      // A received frame: the boundaries follow the delayed RX, within one data
      // bit of D in the data phase, and at the end of the delimiter's nominal
      // phase segment 2 there
      FdBits bits = frame_bits(fc.other);
      int k = bits.find(fc.field, fc.index);
      uint64_t length = bit_clocks(rates, bits, k, true);
      c.expect(f > d && f <= d + length, name + ": flag " + std::to_string(int64_t(f - d)) +
                                             " cycles after the disagreement, expected 1 to " + num(length));
      std::printf("  %s: D %" PRIu64 ", flag at D+%" PRId64 ", bit of %" PRIu64 " clocks, steady copy's next bit at D+%" PRId64
                  "\n",
                  name.c_str(), d, int64_t(f - d), length, int64_t(copy_next - d));
      received_flags++;
      continue;
    }

    // Own frame: the count restarts at the last agreed edge E before D and runs
    // the bits from there by the rules, those of the frame when E starts one of
    // its bits and nominal bits otherwise. The copy that did not invert the bit
    // must start its next bit, or its own flag, at the same boundary unless it
    // resynchronized on the ACK or on other nodes' flags.
    FdBits bits = frame_bits(fc.frame);
    bool in_frame = fc.index >= 0;
    int k = in_frame ? bits.find(fc.field, fc.index) : -1;
    phase = in_frame ? phase_of(bits, k) : Phase::END;
    uint64_t one_bit = d + (in_frame ? bit_clocks(rates, bits, k, true) : nominal);
    uint64_t expected = one_bit;
    uint64_t edge = last_agreed_edge(bench, ch0, d, start);
    // Between frames the main TX turning dominant hard-synchronizes the timing,
    // so D is the first clock of a bit.
    bool between = !in_frame && fc.flip_main && flipper.flipped_recessive.back() >= 10;
    if (between) edge = 0;
    if (edge) {
      int m = -1;
      for (size_t i = from; i < steady.bit_starts.size() && in_frame; i++) {
        const FdNode::BitStart& b = steady.bit_starts[i];
        if (b.own && b.cycle + lead == edge) m = bits.find(b.field, b.index);
      }
      uint64_t boundary = edge;
      while (boundary <= d) {
        boundary += m >= 0 ? bit_clocks(rates, bits, m, m == k) : nominal;
        if (m >= 0) m++;
      }
      expected = boundary;
    }
    // From the ACK slot on, the copies move their bits with the receivers' ACK and the
    // channel moves its timing with them, so the boundary is one nominal bit after the
    // steady copy's start of bit k, which the intermission bits follow.
    if (in_frame && k == bits.crc_delimiter + 1 && copy_next != ~0ull) expected = copy_next;
    if (in_frame && k > bits.crc_delimiter + 1) {
      for (size_t i = from; i < steady.bit_starts.size(); i++) {
        const FdNode::BitStart& b = steady.bit_starts[i];
        if (b.own && bits.find(b.field, b.index) == k) {
          expected = b.cycle + lead + nominal;
          break;
        }
      }
    }
    bool resynchronized = !in_frame || k > bits.crc_delimiter + 1;
    bool brs_only_on_txd = in_frame && fc.field == FdField::BRS && bits.brs < 0;
    if (!resynchronized && !brs_only_on_txd)
      c.expect(copy_next == expected, name + ": the steady copy's next bit starts in " + num(copy_next) +
                                          ", the rules give " + num(expected) + " (harness models)");
    if (expected != one_bit)
      std::printf("  %s: the last agreed edge puts the boundary %+" PRId64 " cycles from one bit after D\n",
                  name.c_str(), int64_t(expected) - int64_t(one_bit));
    int64_t offset = int64_t(f) - int64_t(expected);
    std::printf("  %s (%s): D %" PRIu64 ", flag at D+%" PRIu64 ", expected D+%" PRIu64 "\n", name.c_str(),
                flipper.flipped_states.back().c_str(), d, f - d, expected - d);
    c.expect(offset == 0, name + ": flag at D+" + num(f - d) + ", expected D+" + num(expected - d));
    flag.count++;
    flag.min = std::min(flag.min, offset);
    flag.max = std::max(flag.max, offset);
    flag.by_phase[int(phase)]++;
  }
  c.expect(cases_run == int(cases.size()), num(cases.size() - size_t(cases_run)) + " cases not run");
  c.expect(h.txd_violations == 0, num(uint64_t(h.txd_violations)) + " cycles of TXD outside the gate rule");
  c.take(h.errors, "harness: ");
  bench.close_vcd();

  // RESULT LINES
  const FdBench::Delay& delay = bench.delay[ch0];
  std::printf("CAN FD transmit delay at %s: min %d max %d clocks over %" PRIu64 " edges, %" PRIu64
              " in the data phase\n",
              rates.name.c_str(), delay.edges ? delay.min : -1, delay.max, delay.edges, delay.data_edges);
  c.expect(delay.edges > 0 && delay.min == STAGGER && delay.max == STAGGER,
           "transmit delay from " + std::to_string(delay.min) + " to " + std::to_string(delay.max) +
               " clocks, expected 2" + (delay.off.empty() ? "" : ", first main TX edge off in " + num(delay.off[0])));
  c.expect(delay.data_edges > 0, "no edge measured in the data phase");
  if (flag.count)
    std::printf("CAN FD guardian flag at %s: offset min %" PRId64 " max %" PRId64
                " cycles from the first bit boundary over %d disagreements (%d arbitration, %d control, %d data, "
                "%d CRC, %d after the CRC), and %d in received frames\n",
                rates.name.c_str(), flag.min, flag.max, flag.count, flag.by_phase[int(Phase::ARBITRATION)],
                flag.by_phase[int(Phase::CONTROL)], flag.by_phase[int(Phase::DATA)], flag.by_phase[int(Phase::CRC)],
                flag.by_phase[int(Phase::END)], received_flags);
  else
    std::printf("CAN FD guardian flag at %s: no disagreement in an own frame, %d in received frames\n",
                rates.name.c_str(), received_flags);

  // SIGROK
  SigrokRead read = sigrok_read(bench.vcd_path(), ch0, rates);
  std::vector<uint64_t> flag_rxd;
  for (uint64_t f : h.flag_starts[ch0]) flag_rxd.push_back(f + LOOP_DELAY + 1);
  check_sigrok(c, read, rates, ch.decoder.received, flag_rxd, "");
  result.detail = num(uint64_t(cases_run)) + " cases, " + num(uint64_t(flag.count)) + " flags timed, " +
                  num(uint64_t(ch.decoder.received.size())) + " frames decoded";
  return result;
}

}  // namespace

// MODELS ALONE
// A transmitter and a receiver on one bus with the loop of the FD tests, a
// listening decoder, and sigrok-cli on the capture
CanResult canfd_models(const std::string& out) {
  CanResult result;
  Check c{result, ""};

  // The polynomials against the check values of the CRC catalogue (ASCII
  // "123456789", initial value 0, no reflection)
  std::vector<int> check_bits;
  for (char ch : std::string("123456789"))
    for (int i = 7; i >= 0; i--) check_bits.push_back((ch >> i) & 1);
  const std::pair<int, uint32_t> checks[] = {{15, 0x059e}, {17, 0x04f03}, {21, 0x0ed841}};
  for (const auto& [width, value] : checks)
    c.expect(crc_bits(check_bits, width, 0) == value,
             "CRC-" + num(uint64_t(width)) + " check value " + hex(crc_bits(check_bits, width, 0)) + ", expected " +
                 hex(value));

  for (const FdRates& rates : {rates_500k_2m(), rates_1m_5m(), rates_1m_8m()}) {
    std::string vcd = out + "/canfd_models_" + std::to_string(rates.data.clocks()) + ".vcd";
    FdNode sender(rates, "sender"), receiver(rates, "receiver"), rival(rates, "rival"), decoder(rates, "decoder");
    decoder.listen_only = true;
    FdBus bus(LOOP_DELAY);
    PinVcd capture;
    c.expect(capture.open(vcd, 1), "capture " + vcd + " opened");
    const uint64_t nominal = uint64_t(rates.nominal.clocks());

    std::vector<FdFrame> frames;
    for (int bytes : {0, 1, 8, 12, 16, 20, 32, 64})
      for (bool brs : {true, false}) frames.push_back(fd_frame(0x100 + uint32_t(bytes), bytes, brs, bytes % 3 == 1, 40 + uint32_t(bytes)));
    frames.push_back(classical_frame(0x7a, 8));
    frames.push_back(classical_frame(0x1f00aa, 0, true));
    FdFrame zeros = fd_frame(0x155, 12, true);
    zeros.data.assign(12, 0);
    frames.push_back(zeros);

    uint64_t cycle = 0;
    auto run = [&](uint64_t cycles) {
      for (uint64_t i = 0; i < cycles; i++, cycle++) {
        int line = bus.rxd();
        bus.clock(sender.tx(), receiver.tx() & rival.tx());
        sender.clock(cycle, line, false);
        receiver.clock(cycle, bus.bus(), false);
        rival.clock(cycle, bus.bus(), false);
        decoder.clock(cycle, line, false);
        int txd = 1;
        capture.sample(cycle, &txd, &line);
      }
    };
    run(20 * nominal);
    for (const FdFrame& frame : frames) sender.queue(frame, cycle);
    // the rival wins arbitration once, and flags an error in a data phase once
    rival.queue(fd_frame(0x001, 8, true, false, 77), cycle);
    receiver.error_at(FdField::DATA, 30);
    run(uint64_t(frames.size() + 4) * 1200 * nominal / 10);
    for (int guard = 0; guard < 200 && (sender.pending() || !sender.quiet()); guard++) run(100 * nominal);
    capture.close();

    std::string pair = rates.name + ": ";
    c.expect(sender.pending() == 0, pair + num(sender.pending()) + " frames still pending (" + sender.last_error + ")");
    c.expect(sender.lost_arbitration >= 1, pair + "arbitration never lost");
    c.expect(sender.errors >= 1, pair + "no error flag seen by the sender");
    c.expect(rival.sent.size() == 1, pair + "the rival sent " + num(rival.sent.size()) + " frames");
    c.expect(sender.tdc_clocks == LOOP_DELAY, pair + "transmitter delay " + std::to_string(sender.tdc_clocks));
    for (const FdFrame& frame : frames) {
      c.expect(received(receiver.received, frame, 0), pair + "receiver missed " + frame_text(frame));
      c.expect(received(decoder.received, frame, 0), pair + "decoder missed " + frame_text(frame));
    }
    c.expect(received(sender.received, fd_frame(0x001, 8, true, false, 77), 0), pair + "sender missed the rival's frame");

    // the data-phase bits of the sender last one data bit, the switching bits as the rules give
    int checked = 0, wrong = 0;
    for (size_t i = 0; i + 1 < sender.bit_starts.size(); i++) {
      const FdNode::BitStart& a = sender.bit_starts[i];
      const FdNode::BitStart& b = sender.bit_starts[i + 1];
      bool fixed_form = a.field >= FdField::CRC_DELIMITER;
      if (b.field == FdField::SOF || fixed_form || !a.own || !b.own) continue;
      uint64_t length = b.cycle - a.cycle;
      uint64_t want = a.field == FdField::BRS && b.data ? rates.brs_clocks()
                      : a.data                           ? rates.data.clocks()
                                                         : rates.nominal.clocks();
      checked++;
      if (length != want && wrong++ < 3)
        c.expect(false, pair + field_name(a.field) + " bit of " + num(length) + " clocks, expected " + num(want));
    }
    c.expect(checked > 1000, pair + "only " + std::to_string(checked) + " bit lengths checked");

    SigrokRead read = sigrok_read(vcd, 0, rates);
    std::vector<uint64_t> flag_rxd;
    for (uint64_t f : receiver.flag_starts) flag_rxd.push_back(f + LOOP_DELAY / 2 + 1);
    check_sigrok(c, read, rates, decoder.received, flag_rxd, pair);
    std::printf("  %s: %zu frames decoded, transmitter delay %d\n", rates.name.c_str(), decoder.received.size(),
                sender.tdc_clocks);
  }
  return result;
}

// ACK RESYNCHRONIZATION
namespace {

// Clocks by which an ACK edge at offset from the first clock of the ACK slot moves a
// transmitter's grid, from the phase error in quanta (the specification's Bit timing)
int ack_shift(int offset, const FdTiming& t) {
  const int bit = t.clocks(), quantum = t.quantum(), jump = t.sjw + 1;
  const int phase = offset >= 0 ? offset : bit + offset;
  const int error = offset >= 0 ? phase / quantum : phase / quantum - bit / quantum;
  if (error == 0) return 0;
  if (std::abs(error) <= jump) return offset + 1;
  return error > 0 ? jump * quantum : -jump * quantum;
}

// An FD frame whose last two bits before the CRC delimiter are recessive. The delayed
// RX still shows them at the delimiter's sample point, so the receivers' ACK that
// follows is a synchronization edge.
FdFrame ack_frame(uint32_t id, bool brs, uint32_t pattern) {
  for (;; pattern++) {
    FdFrame frame = fd_frame(id, 8, brs, false, pattern);
    const FdBits bits = frame_bits(frame);
    const int k = bits.crc_delimiter;
    if (!brs || (bits.bits[k - 1].value && bits.bits[k - 2].value)) return frame;
  }
}

struct AckCase {
  std::string position;
  FdField field;  // END_OF_FRAME with index 7 to 9 is an intermission bit
  int index;
  int offset;
  bool brs;
  bool glitch;
};

}  // namespace

CanResult canfd_ack_resync(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  const FdRates rates = rates_1m_8m();
  FdBench bench(h, rates, 1u, "", LOOP_DELAY);
  FdBench::Channel& ch = bench.channel(0);
  FdNode& node = bench.node(0, bench.add_node(0));
  const uint64_t nominal = uint64_t(rates.nominal.clocks());
  const int quantum = rates.nominal.quantum(), jump = rates.nominal.sjw + 1;
  SeedDraw draw(options.seed, 53);

  reset_block(h);
  h.configure_windows();
  bench.write_timing(0);
  h.write_reg(reg::RB_LIMIT, 0);
  h.write_reg(reg::CKPT_TIMER, 2500);
  h.write_reg(reg::FTTI, uint32_t(FTTI_CYCLES));
  c.expect(h.set_mode(MODE_ROLLBACK), "rollback mode entered");
  h.fault_window = true;

  // The ACK of a node that follows the bus reaches the copies' RX a loop delay into
  // their ACK slot. A clean frame measures that delay.
  auto ack_start = [](const FdNode& copy, size_t from) {
    for (size_t i = from; i < copy.bit_starts.size(); i++)
      if (copy.bit_starts[i].own && copy.bit_starts[i].field == FdField::ACK_SLOT) return copy.bit_starts[i].cycle;
    return uint64_t(0);
  };
  size_t from = ch.main.bit_starts.size();
  size_t resyncs = ch.main.resyncs.size();
  bench.queue(0, ack_frame(0x2c3, true, 61), h.cycle() + 2 * nominal);
  h.run_until(200 * nominal, [&] { return ch.main.sent.size() == 1 && bench.settled(0); });
  const uint64_t clean_ack = ack_start(ch.main, from);
  int natural = -1;
  // the main copy's RX is can_rxd_i two cycles late
  for (uint64_t t = clean_ack + 3; clean_ack && t < clean_ack + nominal && natural < 0; t++)
    if (!((bench.at(t - 2).rxd) & 1) && ((bench.at(t - 3).rxd) & 1)) natural = int(t - clean_ack);
  c.expect(ch.main.resyncs.size() > resyncs, "the main copy did not resynchronize on the ACK of the clean frame");
  if (!c.expect(natural > 0, "no ACK edge measured on the clean frame")) return result;
  std::printf("  the ACK reaches the copies' RX %d clocks into their ACK slot\n", natural);

  // Late ACKs one quantum beyond the jump width move the copies' grid by the jump
  // width. An early one would fall into the CRC delimiter of a frame with BRS, where
  // the copies' secondary sample point would take it as a bit error, so the early
  // cases use FD frames without BRS. A pulse of one copy in the last intermission bit
  // is followed by the copies' next SOF after an ACK within the jump width.
  const int beyond = (jump + 1) * quantum, early = -(jump * quantum + 1);
  std::vector<AckCase> cases;
  for (int late = 1; late >= 0; late--) {
    const int offset = late ? beyond : early;
    cases.push_back({"ACK delimiter", FdField::ACK_DELIMITER, 0, offset, late == 1, false});
    for (int i = 0; i < 7; i++) cases.push_back({"EOF bit " + num(uint64_t(i)), FdField::END_OF_FRAME, i, offset, late == 1, false});
    for (int i = 0; i < 3; i++)
      cases.push_back({"intermission bit " + num(uint64_t(i)), FdField::END_OF_FRAME, 7 + i, offset, late == 1, false});
    cases.push_back({"pulse in intermission bit 2, then SOF", FdField::END_OF_FRAME, 9, late ? jump * quantum : -jump * quantum,
                     late == 1, true});
  }
  // other seeds draw the offset, late only with BRS
  for (AckCase& ac : cases)
    ac.offset = int(int64_t(draw.value(uint64_t(ac.offset + beyond), ac.brs ? uint64_t(beyond) : 0, 2 * beyond))) - beyond;

  uint64_t last_d = 0;
  int measured = 0;
  int64_t offset_min = INT64_MAX, offset_max = INT64_MIN;
  for (size_t n = 0; n < cases.size(); n++) {
    const AckCase& ac = cases[n];
    const bool flip_main = draw.value(n % 2, 0, 1) == 1;
    const std::string name = rates.name + " " + ac.position + ", " + (ac.brs ? "BRS" : "no BRS") + ", ACK at " +
                             std::to_string(ac.offset) + " clocks, " + (flip_main ? "main" : "checker") + " copy";
    const uint64_t not_before = last_d ? last_d + FTTI_CYCLES + 64 : 0;
    if (!c.expect(channel_ready(h, 0, not_before, FTTI_CYCLES + 400 * nominal), name + ": channel not Armed")) break;
    FdNode& upset = flip_main ? ch.main : ch.checker;
    FdNode& steady = flip_main ? ch.checker : ch.main;
    const uint64_t lead = flip_main ? 0 : STAGGER;
    node.ack_delay = ac.offset - natural;
    const size_t main_from = ch.main.bit_starts.size(), steady_from = steady.bit_starts.size();
    const size_t main_resyncs = ch.main.resyncs.size(), steady_resyncs = steady.resyncs.size();
    const size_t d_before = h.disagree_cycles[0].size(), f_before = h.flag_starts[0].size();
    const FdFrame frame = ack_frame(uint32_t(0x300 + n), ac.brs, uint32_t(70 + n));
    bench.queue(0, frame, h.cycle() + 2 * nominal);
    if (ac.glitch) bench.queue(0, fd_frame(uint32_t(0x380 + n), 0, ac.brs, false, 1), h.cycle());
    const bool intermission = ac.field == FdField::END_OF_FRAME && ac.index >= 7;
    if (!intermission) upset.flip(ac.field, ac.index);
    if (intermission) {
      // the upset copy's last EOF bit, then its intermission bits on nominal bits
      size_t upset_from = upset.bit_starts.size();
      uint64_t eof_last = 0;
      h.run_until(400 * nominal, [&] {
        for (size_t i = upset_from; i < upset.bit_starts.size(); i++)
          if (upset.bit_starts[i].own && upset.bit_starts[i].field == FdField::END_OF_FRAME && upset.bit_starts[i].index == 6)
            eof_last = upset.bit_starts[i].cycle;
        return eof_last != 0;
      });
      if (!c.expect(eof_last != 0, name + ": the copy never reached its last EOF bit")) break;
      const uint64_t bit_start = eof_last + uint64_t(ac.index - 6) * nominal;
      if (ac.glitch) upset.glitch(bit_start + nominal / 2, nominal / 4);
      else upset.flip_at(bit_start);
    }
    const bool seen = h.run_until(400 * nominal, [&] { return h.disagree_cycles[0].size() > d_before; });
    if (!c.expect(seen, name + ": no disagreement at the guardian")) break;
    const uint64_t d = h.disagree_cycles[0][d_before];
    last_d = d;
    h.run((FLAG_BITS + 2) * nominal);
    if (!c.expect(h.flag_starts[0].size() > f_before, name + ": no error flag on TXD")) continue;
    const uint64_t f = h.flag_starts[0][f_before];

    // the steady copy's grid from its ACK delimiter, which both copies start after the ACK
    uint64_t origin = 0;
    for (size_t i = steady_from; i < steady.bit_starts.size() && !origin; i++)
      if (steady.bit_starts[i].own && steady.bit_starts[i].field == FdField::ACK_DELIMITER) origin = steady.bit_starts[i].cycle + lead;
    if (!c.expect(origin != 0 && origin <= d, name + ": the steady copy has no ACK delimiter before the disagreement")) continue;
    const uint64_t boundary = origin + ((d - origin) / nominal + 1) * nominal;
    const uint64_t ack = ack_start(ch.main, main_from);
    int shift_main = 0, shift_steady = 0;
    for (size_t i = main_resyncs; i < ch.main.resyncs.size(); i++)
      if (ack && ch.main.resyncs[i].cycle + nominal >= ack && ch.main.resyncs[i].cycle < ack + nominal) shift_main += ch.main.resyncs[i].shift;
    for (size_t i = steady_resyncs; i < steady.resyncs.size(); i++)
      if (ack && steady.resyncs[i].cycle + nominal >= ack + lead && steady.resyncs[i].cycle < ack + lead + nominal)
        shift_steady += steady.resyncs[i].shift;
    const int expected_shift = ack_shift(ac.offset, rates.nominal);
    std::string moves;
    for (size_t i = main_resyncs; i < ch.main.resyncs.size(); i++)
      moves += " " + std::to_string(ch.main.resyncs[i].shift) + " at bit " + std::to_string(ch.main.resyncs[i].position) +
               " in " + num(ch.main.resyncs[i].cycle);
    c.expect(shift_main == expected_shift && shift_steady == expected_shift,
             name + ": the ACK moved the copies' grid by " + std::to_string(shift_main) + " and " +
                 std::to_string(shift_steady) + " clocks, expected " + std::to_string(expected_shift) +
                 " (main copy:" + moves + ", ACK slot from " + num(ack) + ", CRC delimiter bit " +
                 std::to_string(frame_bits(frame).crc_delimiter) + ")");
    const int64_t offset = int64_t(f) - int64_t(boundary);
    offset_min = std::min(offset_min, offset);
    offset_max = std::max(offset_max, offset);
    measured++;
    std::printf("  %s: D+%" PRIu64 " to the copies' boundary, flag offset %+" PRId64 ", grid moved %+d\n", name.c_str(),
                boundary - d, offset, shift_main);
    if (offset != 0) {
      // TX of the copies and TXD around the disagreement, for the report
      std::string edges;
      for (uint64_t t = d - 4; t < f + 4; t++) {
        const int main_tx = bench.main_tx(0, t - STAGGER), chk_tx = bench.chk_tx(0, t), txd = bench.txd(0, t);
        if (main_tx != bench.main_tx(0, t - STAGGER - 1) || chk_tx != bench.chk_tx(0, t - 1) ||
            txd != bench.txd(0, t - 1))
          edges += " D" + std::string(t >= d ? "+" : "-") + num(t >= d ? t - d : d - t) + ":" +
                   std::to_string(main_tx) + std::to_string(chk_tx) + std::to_string(txd);
      }
      std::printf("  %s: delayed main, checker and TXD from D:%s\n", name.c_str(), edges.c_str());
    }
    c.expect(offset == 0, name + ": flag " + std::to_string(offset) + " clocks from the copies' bit boundary");
    // the frame behind the pulse is sent again before the next case
    c.expect(h.run_until(FTTI_CYCLES + 400 * nominal, [&] { return bench.settled(0); }), name + ": the bus did not settle");
  }
  node.ack_delay = 0;
  const FdBench::Delay& delay = bench.delay[0];
  std::printf("guardian flag after the ACK at %s: offsets %+" PRId64 " to %+" PRId64 " over %d cases, transmit delay %d to %d clocks over %" PRIu64 " edges\n",
              rates.name.c_str(), offset_min, offset_max, measured, delay.min, delay.max, delay.edges);
  c.expect(measured == int(cases.size()), num(uint64_t(measured)) + " of " + num(cases.size()) + " cases measured");
  c.expect(delay.edges > 0 && delay.min == STAGGER && delay.max == STAGGER,
           "transmit delay from " + std::to_string(delay.min) + " to " + std::to_string(delay.max) + " clocks");
  c.expect(h.txd_violations == 0, num(uint64_t(h.txd_violations)) + " cycles of TXD outside the gate rule");
  c.expect(!h.rst_req(), "reset request raised");
  c.take(h.errors, "harness: ");
  result.detail = num(uint64_t(measured)) + " cases, flag offsets " + std::to_string(offset_min) + " to " +
                  std::to_string(offset_max) + ", delay " + std::to_string(delay.min) + " to " + std::to_string(delay.max);
  return result;
}
