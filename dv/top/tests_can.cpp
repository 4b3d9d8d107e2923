#include "tests_can.h"

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <random>

#include "check.h"
#include "draw.h"
#include "flm_regs.h"

namespace {

using Check = ResultCheck<CanResult&>;

constexpr uint64_t FTTI_CYCLES = 16384;  // reset value of FTTI
constexpr int FLAG_BITS = 6;
constexpr int DELIMITER_BITS = 8;
constexpr int IDLE_BITS = 11;
constexpr uint64_t MAX_BASE_ID = 0x7ef;  // the seven high ID bits never all recessive

// BIT TIMING
struct Timing {
  int brp, prop, phase1, phase2, sjw;
  uint64_t quantum() const { return uint64_t(brp) + 1; }
  uint64_t clocks() const { return quantum() * uint64_t(4 + prop + phase1 + phase2); }
  // from the first clock of a bit to the end of phase segment 1
  uint64_t sample() const { return quantum() * uint64_t(3 + prop + phase1); }
  uint32_t reg() const {
    return uint32_t(sjw) << FLM_CAN_BT_SJW_SHIFT | uint32_t(phase2) << FLM_CAN_BT_PHASE2_SHIFT |
           uint32_t(phase1) << FLM_CAN_BT_PHASE1_SHIFT | uint32_t(prop) << FLM_CAN_BT_PROP_SHIFT |
           uint32_t(brp) << FLM_CAN_BT_BRP_SHIFT;
  }
  std::string name() const {
    return "brp " + num(brp) + " prop " + num(prop) + " phase1 " + num(phase1) + " phase2 " + num(phase2) +
           " sjw " + num(sjw) + " (" + num(clocks()) + " clocks)";
  }
};

// FRAMES
struct FrameSpec {
  uint32_t id = 0;
  bool extended = false;
  bool remote = false;
  int dlc = 0;
  std::vector<uint8_t> data;
};

// Stuffed bits from SOF to the last EOF bit, with the positions of the fields
struct Frame {
  std::vector<int> bits;
  int id = 1, srr = -1, ide = -1, rtr = -1, dlc = -1, data = -1, crc_last = -1;
  int first_stuff = -1, stuff_after_crc = -1;
  int crc_delimiter = -1, ack_slot = -1, ack_delimiter = -1, eof_first = -1, eof_last = -1;
  int stuff_bits = 0;
};

uint16_t crc15(const std::vector<int>& bits) {
  uint16_t crc = 0;
  for (int bit : bits) {
    bool feedback = (bit ^ (crc >> 14)) & 1;
    crc = uint16_t((crc << 1) & 0x7fff);
    if (feedback) crc ^= 0x4599;
  }
  return crc;
}

Frame build_frame(const FrameSpec& spec) {
  std::vector<int> raw;
  auto put = [&](uint32_t value, int width) {
    for (int i = width - 1; i >= 0; i--) raw.push_back(int((value >> i) & 1));
  };
  int raw_srr = -1, raw_ide = -1, raw_rtr = -1, raw_data = -1;

  // arbitration and control fields
  raw.push_back(0);
  if (spec.extended) {
    put(spec.id >> 18, 11);
    raw_srr = int(raw.size());
    raw.push_back(1);
    raw_ide = int(raw.size());
    raw.push_back(1);
    put(spec.id & 0x3ffff, 18);
    raw_rtr = int(raw.size());
    raw.push_back(spec.remote);
    put(0, 2);  // r1, r0
  } else {
    put(spec.id, 11);
    raw_rtr = int(raw.size());
    raw.push_back(spec.remote);
    raw_ide = int(raw.size());
    raw.push_back(0);
    raw.push_back(0);  // r0
  }
  put(uint32_t(spec.dlc), 4);
  int raw_dlc = int(raw.size()) - 1;

  // data and CRC
  int bytes = spec.remote ? 0 : std::min(spec.dlc, 8);
  if (bytes) raw_data = int(raw.size()) + 4 * bytes;
  for (int i = 0; i < bytes; i++) put(spec.data[i], 8);
  put(crc15(raw), 15);

  // bit stuffing from SOF to the end of the CRC sequence
  Frame f;
  std::vector<int> at(raw.size());
  int run = 0, value = -1;
  for (size_t i = 0; i < raw.size(); i++) {
    at[i] = int(f.bits.size());
    f.bits.push_back(raw[i]);
    run = raw[i] == value ? run + 1 : 1;
    value = raw[i];
    if (run == 5) {
      if (f.first_stuff < 0) f.first_stuff = int(f.bits.size());
      if (i + 1 == raw.size()) f.stuff_after_crc = int(f.bits.size());
      value = !value;
      f.bits.push_back(value);
      f.stuff_bits++;
      run = 1;
    }
  }
  if (raw_srr >= 0) f.srr = at[raw_srr];
  f.ide = at[raw_ide];
  f.rtr = at[raw_rtr];
  f.dlc = at[raw_dlc];
  if (raw_data >= 0) f.data = at[raw_data];
  f.crc_last = at[raw.size() - 1];

  // fixed-form tail, recessive from the transmitter
  f.crc_delimiter = int(f.bits.size());
  f.ack_slot = f.crc_delimiter + 1;
  f.ack_delimiter = f.crc_delimiter + 2;
  f.eof_first = f.crc_delimiter + 3;
  f.eof_last = f.eof_first + 6;
  f.bits.resize(f.eof_last + 1, 1);
  return f;
}

// A base frame of one byte whose CRC ends in five equal bits, so a stuff bit
// stands between the last CRC bit and the CRC delimiter
FrameSpec crc_stuff_frame(int stuff_value) {
  for (uint32_t id = 0x100; id < 0x800; id++) {
    for (int byte = 0; byte < 256; byte++) {
      FrameSpec spec{id, false, false, 1, {uint8_t(byte)}};
      Frame f = build_frame(spec);
      if (f.stuff_after_crc >= 0 && f.bits[f.stuff_after_crc] == stuff_value) return spec;
    }
  }
  return FrameSpec{};
}

const Timing RESET_TIMING = {4, 6, 3, 3, 0};

// COPIES, OTHER NODES AND PIN TRACE
// Scripted copies replace the harness's controller copies on a channel: a copy
// sends its bit list from its start cycle, with one bit inverted, and stops at the
// restart pulse it gets or after its last bit. A copy whose list starts with a
// dominant SOF transmits, and resynchronizes on its RX as a transmitter does.
class CanBench {
 public:
  explicit CanBench(Harness& h) : h_(h), previous_port_(h.port_hook), previous_cycle_(h.cycle_hook) {
    h_.port_hook = [this](bool main, BitVec& axi, BitVec& tcm, BitVec& retire, BitVec& stat, BitVec& can) {
      if (previous_port_) previous_port_(main, axi, tcm, retire, stat, can);
      drive(main, can);
    };
    h_.cycle_hook = [this](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
      if (previous_cycle_) previous_cycle_(cycle, in, out);
      record(cycle, in, out);
    };
  }
  ~CanBench() {
    h_.port_hook = previous_port_;
    h_.cycle_hook = previous_cycle_;
    h_.bus_stuck.fill(false);
  }
  CanBench(const CanBench&) = delete;
  CanBench& operator=(const CanBench&) = delete;

  struct Script {
    int channel = 0;
    bool main = true;
    uint64_t start = 0;
    uint64_t bit = 80;
    std::vector<int> bits;
    int flip = -1;
    size_t last = 0;
    uint64_t stop = ~0ull;
    int64_t shift = 0;  // grid moved by resynchronization
    int last_rx = 1, sampled_rx = 1;
    bool synchronized = false;
    std::vector<uint64_t> starts;      // cycle in which each bit first started
    std::vector<uint64_t> all_starts;  // every first clock of a bit, a restarted one included
    // the first clock of a bit after cycle t on this copy's TX, 0 if none is known
    uint64_t next_start(uint64_t t) const {
      for (uint64_t s : all_starts)
        if (s > t) return s;
      return 0;
    }
    int tx(uint64_t cycle) const {
      if (cycle < start || cycle >= stop) return 1;
      int64_t offset = int64_t(cycle - start) - shift;
      if (offset < 0) return 1;
      uint64_t k = uint64_t(offset) / bit;
      if (k > last || k >= bits.size()) return 1;
      return bits[k] ^ (int(k) == flip);
    }
    // first cycle of bit k on this copy's TX
    uint64_t bit_start(size_t k) const { return uint64_t(int64_t(start) + shift) + k * bit; }
  };
  std::array<Timing, CAN_CHANNELS> timing{RESET_TIMING, RESET_TIMING, RESET_TIMING, RESET_TIMING};
  const Script* script(int channel, bool main) const {
    for (auto it = scripts_.rbegin(); it != scripts_.rend(); ++it)
      if (it->channel == channel && it->main == main) return &*it;
    return nullptr;
  }

  // Both copies send the bits, the checker STAGGER cycles after the main, and
  // the chosen copy inverts bit flip. Each stops after bit last.
  void send(int channel, const std::vector<int>& bits, uint64_t start, uint64_t bit, int flip, bool flip_main,
            size_t last) {
    for (int side = 0; side < 2; side++) {
      Script s;
      s.channel = channel;
      s.main = side == 0;
      s.start = start + (s.main ? 0 : STAGGER);
      s.bit = bit;
      s.bits = bits;
      s.flip = s.main == flip_main ? flip : -1;
      s.last = last;
      scripts_.push_back(s);
    }
  }
  // One copy alone sends the bits
  void send_one(int channel, bool main, const std::vector<int>& bits, uint64_t start, uint64_t bit) {
    Script s;
    s.channel = channel;
    s.main = main;
    s.start = start;
    s.bit = bit;
    s.bits = bits;
    s.last = bits.size() - 1;
    scripts_.push_back(s);
  }
  void clear_scripts() { scripts_.clear(); }

  // Another node: returns its TX for a channel in a cycle (1 recessive)
  std::array<std::function<int(uint64_t)>, CAN_CHANNELS> other;
  // The checker TX of a channel is inverted in the cycles from first up to last
  struct Window {
    uint64_t first = 1, last = 0;
  };
  std::array<Window, CAN_CHANNELS> invert{};
  // Called with the cycle of every snap_ack of the main half
  std::function<void(uint64_t)> on_snap_ack;

  struct Sample {
    uint8_t txd = 0xf, main_tx = 0xf, chk_tx = 0xf, main_restart = 0, chk_restart = 0, chk_rx = 0xf;
    uint8_t main_reset = 0, chk_reset = 0;
    bool err = false, rst_req = false;
  };
  const Sample& at(uint64_t cycle) const {
    static const Sample idle;
    return cycle < trace_.size() ? trace_[cycle] : idle;
  }
  int txd(int c, uint64_t t) const { return (at(t).txd >> c) & 1; }
  int main_tx(int c, uint64_t t) const { return t < STAGGER ? 1 : (at(t).main_tx >> c) & 1; }
  int chk_tx(int c, uint64_t t) const { return (at(t).chk_tx >> c) & 1; }
  int gated(int c, uint64_t t) const { return t < STAGGER ? 1 : main_tx(c, t - STAGGER) | chk_tx(c, t); }
  bool disagree(int c, uint64_t t) const { return t >= STAGGER && main_tx(c, t - STAGGER) != chk_tx(c, t); }
  bool restart(int c, uint64_t t) const { return (at(t).main_restart >> c) & 1; }
  bool chk_restart(int c, uint64_t t) const { return (at(t).chk_restart >> c) & 1; }
  int chk_rx(int c, uint64_t t) const { return (at(t).chk_rx >> c) & 1; }

 private:
  void drive(bool main, BitVec& can) {
    uint64_t now = h_.cycle();
    const uint32_t held = h_.can_held(main);
    for (const Script& s : scripts_)
      if (s.main == main && !s.tx(now) && !((held >> s.channel) & 1)) can.w[0] &= ~(1u << s.channel);
    for (int c = 0; c < CAN_CHANNELS && !main; c++)
      if (now >= invert[c].first && now <= invert[c].last) {
        can.w[0] ^= 1u << c;
        h_.can_upset[1] |= 1u << c;
      }
    if (main)
      for (int c = 0; c < CAN_CHANNELS; c++) h_.bus_stuck[c] = other[c] && !other[c](now);
  }

  void record(uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    if (trace_.size() <= cycle) trace_.resize(cycle + 1);
    Sample& s = trace_[cycle];
    s.txd = uint8_t(out.can_txd & 0xf);
    s.main_tx = uint8_t(in.main_can_tx & 0xf);
    s.chk_tx = uint8_t(in.chk_can_tx & 0xf);
    s.main_restart = uint8_t(out.main_can_ctl.restart & 0xf);
    s.chk_restart = uint8_t(out.chk_can_ctl.restart & 0xf);
    s.chk_rx = uint8_t(out.chk_can_rx & 0xf);
    s.main_reset = uint8_t(out.main_can_ctl.reset & 0xf);
    s.chk_reset = uint8_t(out.chk_can_ctl.reset & 0xf);
    s.err = out.err;
    s.rst_req = out.rst_req;
    if (in.main_stat.snap_ack && on_snap_ack) on_snap_ack(cycle);
    // a restart or a reset ends a copy's frame from the next cycle
    for (Script& script : scripts_) {
      uint8_t pulse = script.main ? s.main_restart | s.main_reset : s.chk_restart | s.chk_reset;
      if ((pulse >> script.channel) & 1 && cycle >= script.start) script.stop = std::min(script.stop, cycle + 1);
      resync(script, cycle, int(((script.main ? out.main_can_rx : out.chk_can_rx) >> script.channel) & 1));
      // bit starts of the next cycle
      const uint64_t next = cycle + 1;
      const int64_t offset = int64_t(next) - int64_t(script.start) - script.shift;
      if (next >= script.start && next < script.stop && offset >= 0 && uint64_t(offset) % script.bit == 0) {
        const size_t k = size_t(uint64_t(offset) / script.bit);
        if (k < script.bits.size() && k <= script.last && k == script.starts.size()) script.starts.push_back(next);
        if (k < script.bits.size() && k <= script.last) script.all_starts.push_back(next);
      }
    }
  }

  void resync(Script& script, uint64_t cycle, int rx) {
    bool edge = script.last_rx == 1 && rx == 0;
    script.last_rx = rx;
    if (script.bits.empty() || script.bits[0] != 0 || cycle < script.start || cycle >= script.stop) return;
    int64_t offset = int64_t(cycle - script.start) - script.shift;
    if (offset < 0) return;
    uint64_t k = uint64_t(offset) / script.bit;
    if (k > script.last || k >= script.bits.size()) return;
    const Timing& t = timing[script.channel];
    const int phase = int(uint64_t(offset) % script.bit);
    const int sample_clock = int(t.sample()) - 1;
    if (phase == sample_clock) {
      script.sampled_rx = rx;
      script.synchronized = false;
    }
    if (!edge || !script.sampled_rx || script.synchronized) return;
    script.synchronized = true;
    CanSync sync = can_resync(phase, int(script.bit), sample_clock, int(t.quantum()), t.sjw + 1, script.tx(cycle) == 0);
    script.shift += can_resync_shift(sync, phase, int(script.bit));
  }

  Harness& h_;
  std::function<void(bool, BitVec&, BitVec&, BitVec&, BitVec&, BitVec&)> previous_port_;
  std::function<void(uint64_t, const BlockIn&, const BlockOut&)> previous_cycle_;
  std::vector<Script> scripts_;
  std::vector<Sample> trace_;
};

// STEPS
bool status_bit(Harness& h, uint32_t mask) { return (h.read_reg(reg::STATUS) & mask) != 0; }

// Channel Armed, no rollback running and the cycle not before not_before
bool wait_ready(Harness& h, int channel, uint64_t not_before, uint64_t limit) {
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

void set_timing(Harness& h, CanBench& bench, int channel, const Timing& timing) {
  h.write_reg(reg::CAN_BT0 + 4 * channel, timing.reg());
  h.set_can_bit_clocks(channel, int(timing.clocks()));
  bench.timing[channel] = timing;
}

bool edge_at(const Harness& h, uint64_t cycle) {
  return std::find(h.err_edges.begin(), h.err_edges.end(), cycle) != h.err_edges.end();
}

// FLAG CHECK
// From the disagreement in d on: recessive up to the flag, the flag of six bit
// times, then recessive to the re-arm, one restart pulse at bus idle and the
// checker's STAGGER cycles later. flag_at is the expected flag start, or 0 when
// it is only known to fall within one bit time of d.
struct FlagTimes {
  uint64_t flag = 0, restart = 0;
};

FlagTimes check_flag(Check& c, const CanBench& bench, int ch, const Timing& timing, uint64_t d, uint64_t flag_at,
                     uint64_t end, bool expect_restart, const std::string& name) {
  FlagTimes times;
  const uint64_t bit = timing.clocks();
  // a bit that the copies lengthened on a late edge ends after one bit time
  const uint64_t last = std::max(d + bit, flag_at);
  for (uint64_t t = d + 1; t < end && t <= last; t++) {
    if (!bench.txd(ch, t)) {
      times.flag = t;
      break;
    }
  }
  if (!c.expect(times.flag != 0, name + ": no flag within one bit time of the disagreement")) return times;
  if (flag_at)
    c.expect(times.flag == flag_at, name + ": flag starts " + std::to_string(int64_t(times.flag - d)) +
                                        " cycles after the disagreement, expected " + num(flag_at - d));
  uint64_t flag_end = times.flag + FLAG_BITS * bit;
  uint64_t recessive = 0;
  for (uint64_t t = times.flag; t < flag_end && t < end; t++) recessive += bench.txd(ch, t);
  c.expect(recessive == 0, name + ": flag recessive in " + num(recessive) + " of its cycles");
  c.expect(bench.txd(ch, flag_end) == 1, name + ": TXD still dominant after six bit times");

  for (uint64_t t = d + 1; t < end; t++) {
    if (bench.restart(ch, t)) {
      times.restart = t;
      break;
    }
  }
  if (!expect_restart) {
    c.expect(times.restart == 0, name + ": copies restarted, which this mode never does");
    uint64_t dominant = 0;
    for (uint64_t t = flag_end; t < end; t++) dominant += !bench.txd(ch, t);
    c.expect(dominant == 0, name + ": TXD dominant in " + num(dominant) + " cycles after the flag");
    return times;
  }
  if (!c.expect(times.restart != 0, name + ": no restart pulse after the flag")) return times;
  // The first recessive bit after the flag is already recessive at its sample point on
  // the delayed RX, because the loop is shorter than the sync and propagation segments.
  // The bus is idle from the cycle after the eleventh sample point, and the pulse comes
  // in the second cycle of bus idle.
  uint64_t sample_point = flag_end + (IDLE_BITS - 1) * bit + timing.sample() - 1;
  int64_t offset = int64_t(times.restart) - int64_t(sample_point);
  std::printf("  %s: flag at D+%" PRIu64 ", restart %+" PRId64 " cycles from the eleventh recessive sample point\n",
              name.c_str(), times.flag - d, offset);
  c.expect(offset == 2, name + ": restart " + std::to_string(offset) +
                            " cycles after the eleventh recessive sample point, expected 2");
  uint64_t dominant = 0, pulses = 0;
  for (uint64_t t = flag_end; t <= times.restart + STAGGER + 2 && t < end; t++) dominant += !bench.txd(ch, t);
  for (uint64_t t = d + 1; t < end; t++) pulses += bench.restart(ch, t);
  c.expect(dominant == 0, name + ": TXD dominant in " + num(dominant) + " cycles between the flag and the re-arm");
  c.expect(pulses == 1, name + ": " + num(pulses) + " restart pulses");
  c.expect(bench.chk_restart(ch, times.restart + STAGGER), name + ": checker restart not STAGGER cycles later");
  return times;
}

// TXD passes the copies from first to last
void check_passed(Check& c, const CanBench& bench, int ch, uint64_t first, uint64_t last, const std::string& name) {
  uint64_t wrong = 0, at = 0;
  for (uint64_t t = first; t <= last; t++) {
    if (bench.txd(ch, t) != bench.gated(ch, t)) {
      if (!wrong) at = t;
      wrong++;
    }
  }
  c.expect(wrong == 0, name + ": TXD differs from main TX delayed by 2 OR checker TX in " + num(wrong) +
                           " cycles, first " + num(at));
}

// FIELD CASES
enum Kind { BASE8, EXT8, BASE_REMOTE, EXT_REMOTE, CRC_STUFF0, CRC_STUFF1, MIXED };
const char* const KIND_NAMES[] = {"base DLC 8", "extended DLC 8", "base remote", "extended remote",
                                  "CRC stuff 0", "CRC stuff 1", "base mixed"};

enum Target {
  CLEAN, SOF, ID, SRR, IDE, RTR, DLC, DATA, STUFF, CRC_LAST, CRC_STUFF, CRC_DELIMITER, ACK_SLOT,
  ACK_DELIMITER, EOF_FIRST, EOF_LAST
};
const char* const TARGET_NAMES[] = {"clean", "SOF", "ID", "SRR", "IDE", "RTR", "DLC", "DATA",
                                    "stuff bit", "last CRC bit", "stuff bit after CRC", "CRC delimiter",
                                    "ACK slot", "ACK delimiter", "first EOF bit", "last EOF bit"};

int target_bit(const Frame& f, Target target) {
  switch (target) {
    case CLEAN: return -1;
    case SOF: return 0;
    case ID: return f.id;
    case SRR: return f.srr;
    case IDE: return f.ide;
    case RTR: return f.rtr;
    case DLC: return f.dlc;
    case DATA: return f.data;
    case STUFF: return f.first_stuff;
    case CRC_LAST: return f.crc_last;
    case CRC_STUFF: return f.stuff_after_crc;
    case CRC_DELIMITER: return f.crc_delimiter;
    case ACK_SLOT: return f.ack_slot;
    case ACK_DELIMITER: return f.ack_delimiter;
    case EOF_FIRST: return f.eof_first;
    case EOF_LAST: return f.eof_last;
  }
  return -1;
}

struct FieldCase {
  int channel;
  Kind kind;
  Target target;
  bool flip_main;
  bool back_to_back;  // the frame follows a clean one right after its intermission
};

struct ChannelState {
  uint64_t last_disagreement = 0;
};

}  // namespace

CanResult can_fields(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  CanBench bench(h);

  std::vector<FrameSpec> specs(7);
  specs[BASE8] = {0x000, false, false, 8, std::vector<uint8_t>(8, 0)};
  specs[EXT8] = {0x00000000, true, false, 8, std::vector<uint8_t>(8, 0)};
  specs[BASE_REMOTE] = {0x555, false, true, 8, {}};
  specs[EXT_REMOTE] = {0x0aaaaaaa, true, true, 3, {}};
  specs[CRC_STUFF0] = crc_stuff_frame(0);
  specs[CRC_STUFF1] = crc_stuff_frame(1);
  specs[MIXED] = {0x123, false, false, 4, {0xde, 0xad, 0xbe, 0xef}};
  std::vector<Frame> frames;
  for (const FrameSpec& spec : specs) frames.push_back(build_frame(spec));
  c.expect(frames[CRC_STUFF0].stuff_after_crc >= 0 && frames[CRC_STUFF1].stuff_after_crc >= 0,
           "frames with a stuff bit after the CRC found");
  for (size_t k = 0; k < frames.size(); k++)
    std::printf("  frame %s: id %x, %zu bits with %d stuff bits\n", KIND_NAMES[k], specs[k].id,
                frames[k].bits.size(), frames[k].stuff_bits);

  // Three passes of four timings at once. Each satisfies the loop delay rule of the
  // specification (12 clocks in the testbench, against sync and propagation segments).
  const std::vector<std::array<Timing, CAN_CHANNELS>> passes = {
      {{{4, 6, 3, 3, 0}, {1, 15, 15, 15, 3}, {19, 0, 0, 0, 0}, {9, 2, 7, 5, 2}}},
      {{{39, 6, 3, 3, 0}, {255, 0, 0, 1, 1}, {3, 15, 0, 15, 3}, {2, 11, 15, 0, 0}}},
      // sync and propagation segments 2 to 4 clocks longer than the loop, and 500 kbit/s
      {{{2, 3, 15, 6, 3}, {6, 0, 7, 2, 1}, {3, 2, 10, 5, 2}, {9, 6, 3, 3, 0}}},
  };
  const std::vector<std::vector<FieldCase>> tables = {
      {
          {0, BASE8, CLEAN, false, false},         {1, EXT8, CLEAN, false, false},
          {2, BASE_REMOTE, CLEAN, false, false},   {3, EXT_REMOTE, CLEAN, false, false},
          {0, MIXED, CLEAN, false, false},         {1, BASE8, SOF, false, false},
          {2, EXT8, SOF, true, false},             {3, EXT8, ID, false, false},
          {0, EXT8, SRR, true, false},             {1, EXT_REMOTE, IDE, false, false},
          {2, BASE_REMOTE, RTR, true, false},      {3, EXT_REMOTE, RTR, false, false},
          {0, BASE8, DLC, true, false},            {1, EXT8, DATA, false, false},
          {2, BASE8, STUFF, true, false},          {3, EXT8, STUFF, false, false},
          {0, EXT8, CRC_LAST, false, false},       {1, CRC_STUFF0, CRC_STUFF, true, false},
          {2, CRC_STUFF1, CRC_STUFF, false, false}, {3, CRC_STUFF0, CRC_LAST, true, false},
          {0, BASE8, CRC_DELIMITER, true, false},  {1, BASE8, ACK_SLOT, false, false},
          {2, EXT8, ACK_SLOT, true, false},        {3, BASE8, ACK_DELIMITER, false, false},
          {0, EXT8, EOF_FIRST, true, false},       {1, BASE_REMOTE, EOF_LAST, false, false},
          {2, EXT8, EOF_LAST, true, false},        {3, MIXED, DATA, false, true},
          {0, MIXED, SOF, false, true},
      },
      {
          {0, BASE8, DATA, false, false},
          {1, BASE_REMOTE, SOF, false, false},
          {2, EXT8, CRC_LAST, true, false},
          {3, BASE8, EOF_LAST, false, false},
          {2, MIXED, CLEAN, false, false},
          {3, EXT_REMOTE, ACK_DELIMITER, true, false},
      },
      {
          {0, BASE8, CLEAN, false, false},         {1, MIXED, CLEAN, false, false},
          {2, EXT8, CLEAN, false, false},          {3, BASE8, CLEAN, false, false},
          {0, BASE8, ACK_SLOT, false, false},      {1, BASE8, ACK_DELIMITER, true, false},
          {2, MIXED, CRC_DELIMITER, false, false}, {3, EXT8, EOF_FIRST, false, false},
          {0, MIXED, SOF, true, true},             {1, EXT8, SRR, false, false},
          {2, BASE_REMOTE, EOF_LAST, true, false}, {3, MIXED, DATA, true, true},
      },
  };

  reset_block(h);
  h.configure_windows();
  h.write_reg(reg::RB_LIMIT, 0);
  h.write_reg(reg::CKPT_TIMER, 2500);
  c.expect(h.set_mode(MODE_ROLLBACK), "rollback mode entered");
  h.fault_window = true;

  std::array<ChannelState, CAN_CHANNELS> state{};
  int cases = 0, flags = 0;
  for (size_t pass = 0; pass < passes.size(); pass++) {
    for (int ch = 0; ch < CAN_CHANNELS; ch++) set_timing(h, bench, ch, passes[pass][ch]);
    for (const FieldCase& fc : tables[pass]) {
      const int ch = fc.channel;
      const Timing& timing = passes[pass][ch];
      const uint64_t bit = timing.clocks();
      const Frame& frame = frames[fc.kind];
      std::string name = "ch" + num(ch) + " " + KIND_NAMES[fc.kind] + " " + TARGET_NAMES[fc.target] + " from the " +
                         (fc.flip_main ? "main" : "checker") + (fc.back_to_back ? " after a clean frame" : "") +
                         ", " + timing.name();
      int k = target_bit(frame, fc.target);
      if (!c.expect(fc.target == CLEAN || k >= 0, name + ": the frame has no such bit")) continue;
      // The next disagreement of a channel comes more than FTTI cycles after its last one.
      uint64_t not_before = state[ch].last_disagreement ? state[ch].last_disagreement + FTTI_CYCLES + 64 : 0;
      if (!c.expect(wait_ready(h, ch, not_before, 60 * bit + FTTI_CYCLES + 20000),
                    name + ": channel not Armed before the case")) {
        break;
      }
      uint32_t mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
      uint32_t rollbacks = h.read_reg(reg::CNT_ROLLBACK) & 0xffff;
      h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);
      size_t received = h.can_node[ch].received.size();
      bench.clear_scripts();

      // the copies
      uint64_t start = h.cycle() + 40;
      if (fc.back_to_back) {
        bench.send(ch, frame.bits, start, bit, -1, false, frame.bits.size() - 1);
        start += (frame.bits.size() + 3) * bit;
      }
      size_t last = k >= 0 ? size_t(k) + 1 : frame.bits.size() - 1;
      bench.send(ch, frame.bits, start, bit, k, fc.flip_main, last);
      cases++;

      if (k < 0) {
        h.run(start - h.cycle() + frame.bits.size() * bit + 4 * bit);
        uint64_t end = h.cycle() - 1;
        uint64_t disagreements = 0;
        for (uint64_t t = start; t <= end; t++) disagreements += bench.disagree(ch, t);
        c.expect(disagreements == 0, name + ": the copies disagreed");
        check_passed(c, bench, ch, start, end, name);
        c.expect((h.read_reg(reg::CNT_MISMATCH) & 0xffff) == mismatches, name + ": mismatch counted");
        c.expect((h.read_reg(reg::CNT_ROLLBACK) & 0xffff) == rollbacks, name + ": rollback counted");
        c.expect(!(h.read_reg(reg::IRQ_STATUS) & FLM_IRQ_CAN), name + ": IRQ_CAN raised");
        if (fc.kind == BASE8 || fc.kind == MIXED)
          c.expect(h.can_node[ch].received.size() == received + 1, name + ": the other node did not read the frame");
        continue;
      }

      uint64_t d = start + STAGGER + uint64_t(k) * bit;
      bool checker_alone = fc.target == SOF && fc.flip_main;
      h.run(d - h.cycle() + (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 4) * bit + 64);
      uint64_t end = h.cycle() - 1;
      // the receivers' ACK moves the copies' bits after the ACK slot
      const CanBench::Script* main_script = bench.script(ch, true);
      if (main_script && size_t(k) < main_script->starts.size()) d = main_script->starts[size_t(k)] + STAGGER;
      uint64_t first = start;
      for (; first <= end && !bench.disagree(ch, first); first++) {
      }
      if (!c.expect(first == d, name + ": the copies first disagree in " + num(first) + ", expected " + num(d)))
        continue;
      flags++;
      const uint64_t previous = state[ch].last_disagreement;
      state[ch].last_disagreement = d;
      check_passed(c, bench, ch, start, d, name);
      // The copy that did not invert its bit sets the next boundary: in the ACK slot the
      // inverting copy sends dominant and does not resynchronize on the late ACK, and a
      // late ACK within the jump width starts the other copy's bit again.
      uint64_t flag_at = d + bit;
      const CanBench::Script* steady = bench.script(ch, !fc.flip_main);
      const uint64_t lead = fc.flip_main ? 0 : STAGGER;
      if (steady && steady->next_start(d - lead)) flag_at = steady->next_start(d - lead) + lead;
      check_flag(c, bench, ch, timing, d, checker_alone ? 0 : flag_at, end, true, name);
      c.expect(edge_at(h, d + PIN_LATENCY), name + ": no err_o edge at D+3");
      if (h.rst_req())
        c.expect(false, name + ": reset request raised in " + num(h.rst_req_rise) + " (D+" +
                            std::to_string(int64_t(h.rst_req_rise - d)) + "), FAULT_CAUSE " +
                            num(h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK) + ", D " + num(d) +
                            ", the channel's previous D " + num(previous));
      uint32_t now = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
      c.expect(now == mismatches + 1, name + ": CNT_MISMATCH rose by " + num(now - mismatches) + ", expected 1");
      // a self-test that missed on the masked channel would add a rollback
      now = h.read_reg(reg::CNT_ROLLBACK) & 0xffff;
      c.expect(now == rollbacks + 1, name + ": CNT_ROLLBACK rose by " + num(now - rollbacks) + ", expected 1");
      uint32_t irq = h.read_reg(reg::IRQ_STATUS);
      c.expect((irq & FLM_IRQ_CAN) && (irq & FLM_IRQ_RECOVERABLE), name + ": IRQ_CAN and IRQ_RECOVERABLE not both set");
    }
    bench.clear_scripts();
  }
  c.expect(h.txd_violations == 0, "the harness saw " + num(uint64_t(h.txd_violations)) + " TXD violations");
  c.take(h.errors);
  result.detail = num(uint64_t(cases)) + " cases, " + num(uint64_t(flags)) + " flags";
  return result;
}

namespace {

const std::array<Timing, CAN_CHANNELS> MIXED_TIMINGS = {
    {{4, 6, 3, 3, 0}, {1, 15, 15, 15, 3}, {19, 0, 0, 0, 0}, {9, 2, 7, 5, 2}}};

// The first bit boundary at or after t of a channel whose main copy starts its
// frame in start
uint64_t boundary_from(uint64_t start, uint64_t bit, uint64_t t) {
  uint64_t first = start + STAGGER;
  if (t <= first) return first;
  return first + ((t - first + bit - 1) / bit) * bit;
}

bool all_ready(Harness& h, uint64_t limit) {
  for (int ch = 0; ch < CAN_CHANNELS; ch++)
    if (!wait_ready(h, ch, 0, limit)) return false;
  return true;
}

void setup_registers(Harness& h, CanBench& bench, Mode mode, Check& c) {
  h.configure_windows();
  h.write_reg(reg::RB_LIMIT, 0);
  h.write_reg(reg::CKPT_TIMER, 2500);
  for (int ch = 0; ch < CAN_CHANNELS; ch++) set_timing(h, bench, ch, MIXED_TIMINGS[ch]);
  if (mode != MODE_FAIL_SILENT) c.expect(h.set_mode(mode), "mode " + num(uint64_t(mode)) + " entered");
  h.fault_window = true;
}

void setup(Harness& h, CanBench& bench, Mode mode, Check& c) {
  reset_block(h);
  setup_registers(h, bench, mode, c);
}

// first recessive bit of the frame at or after bit from
int recessive_after(const Frame& f, int from) {
  for (int k = from; k < int(f.bits.size()); k++)
    if (f.bits[k]) return k;
  return -1;
}

}  // namespace

CanResult can_failsilent_others(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  CanBench bench(h);
  const Frame mixed = build_frame({0x123, false, false, 4, {0xde, 0xad, 0xbe, 0xef}});
  const Frame base = build_frame({0x000, false, false, 8, std::vector<uint8_t>(8, 0)});
  setup(h, bench, MODE_ROLLBACK, c);

  // ROLLBACK MODE
  // Channel 0 disagrees while the others carry frames. The rollback it starts
  // leaves the other frames alone.
  c.expect(all_ready(h, 60000), "every channel Armed");
  std::array<size_t, CAN_CHANNELS> received{};
  for (int ch = 0; ch < CAN_CHANNELS; ch++) received[ch] = h.can_node[ch].received.size();
  std::array<uint64_t, CAN_CHANNELS> start{};
  const uint64_t base_cycle = h.cycle() + 40;
  start[0] = base_cycle + 3000;
  bench.send(0, mixed.bits, start[0], MIXED_TIMINGS[0].clocks(), mixed.data, false, mixed.data + 1);
  for (int ch = 1; ch < CAN_CHANNELS; ch++) {
    start[ch] = base_cycle + 37 * ch;
    bench.send(ch, base.bits, start[ch], MIXED_TIMINGS[ch].clocks(), -1, false, base.bits.size() - 1);
  }
  uint64_t d = start[0] + STAGGER + uint64_t(mixed.data) * MIXED_TIMINGS[0].clocks();
  uint64_t end = 0;
  for (int ch = 1; ch < CAN_CHANNELS; ch++)
    end = std::max(end, start[ch] + (base.bits.size() + 4) * MIXED_TIMINGS[ch].clocks());
  end = std::max(end, d + 30 * MIXED_TIMINGS[0].clocks());
  h.run(end - h.cycle());
  check_flag(c, bench, 0, MIXED_TIMINGS[0], d, d + MIXED_TIMINGS[0].clocks(), h.cycle(), true, "rollback ch0");
  c.expect(edge_at(h, d + PIN_LATENCY), "rollback ch0: no err_o edge at D+3");
  for (int ch = 1; ch < CAN_CHANNELS; ch++) {
    std::string name = "rollback ch" + num(uint64_t(ch));
    check_passed(c, bench, ch, start[ch], h.cycle() - 1, name);
    c.expect(h.can_node[ch].received.size() == received[ch] + 1, name + ": the frame was not read on the bus");
  }
  c.expect(!h.rst_req(), "rollback: reset request raised");
  bench.clear_scripts();

  // FAIL-SILENT MODE
  // Channel 1 disagrees. It finishes its flag and then stays recessive, and every
  // other channel goes recessive from its next bit boundary after the fatal fault.
  c.expect(h.set_mode(MODE_FAIL_SILENT), "fail-silent mode entered");
  c.expect(all_ready(h, 60000), "every channel Armed in fail-silent mode");
  const uint64_t silent_base = h.cycle() + 40;
  for (int ch = 0; ch < CAN_CHANNELS; ch++) start[ch] = silent_base + 53 * ch;
  start[1] = silent_base + 2000;
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    if (ch == 1) bench.send(ch, mixed.bits, start[ch], MIXED_TIMINGS[ch].clocks(), mixed.data, true, mixed.bits.size() - 1);
    else bench.send(ch, base.bits, start[ch], MIXED_TIMINGS[ch].clocks(), -1, false, base.bits.size() - 1);
  }
  d = start[1] + STAGGER + uint64_t(mixed.data) * MIXED_TIMINGS[1].clocks();
  end = 0;
  for (int ch = 0; ch < CAN_CHANNELS; ch++)
    end = std::max(end, start[ch] + (base.bits.size() + 40) * MIXED_TIMINGS[ch].clocks());
  h.run(end - h.cycle());
  // later frames of every copy
  for (int ch = 0; ch < CAN_CHANNELS; ch++)
    bench.send(ch, base.bits, h.cycle() + 10, MIXED_TIMINGS[ch].clocks(), -1, false, base.bits.size() - 1);
  h.run((base.bits.size() + 4) * MIXED_TIMINGS[3].clocks());
  const uint64_t last = h.cycle() - 1;
  uint64_t first_d = 0;
  for (uint64_t t = silent_base; t <= last && !first_d; t++)
    if (bench.disagree(1, t)) first_d = t;
  c.expect(first_d == d, "fail-silent ch1: first disagreement in " + num(first_d) + ", expected " + num(d));
  check_flag(c, bench, 1, MIXED_TIMINGS[1], d, d + MIXED_TIMINGS[1].clocks(), last + 1, false, "fail-silent ch1");
  c.expect(h.rst_req() && h.rst_req_rise == d + PIN_LATENCY,
           "fail-silent: rst_req_o rose in D+" + std::to_string(int64_t(h.rst_req_rise - d)) + ", expected D+3");
  uint32_t irq = h.read_reg(reg::IRQ_STATUS);
  c.expect((irq & FLM_IRQ_CAN) && (irq & FLM_IRQ_FATAL), "fail-silent: IRQ_CAN and IRQ_FATAL not both set");
  c.expect(edge_at(h, d + PIN_LATENCY), "fail-silent: no err_o edge at D+3");
  uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
  c.expect(cause == FLM_CAUSE_CAN_FAILSILENT, "fail-silent: FAULT_CAUSE " + num(cause) + ", expected CAUSE_CAN_FAILSILENT");
  const uint64_t fatal = d + PIN_LATENCY;
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    if (ch == 1) continue;
    std::string name = "fail-silent ch" + num(uint64_t(ch));
    uint64_t bit = MIXED_TIMINGS[ch].clocks();
    // a boundary in the fatal cycle itself may count as the next one or not
    uint64_t next = boundary_from(start[ch], bit, fatal);
    uint64_t after = boundary_from(start[ch], bit, fatal + 1);
    check_passed(c, bench, ch, start[ch], next - 1, name);
    uint64_t dominant = 0, first = 0;
    for (uint64_t t = after; t <= last; t++) {
      if (!bench.txd(ch, t) && !first) first = t;
      dominant += !bench.txd(ch, t);
    }
    c.expect(dominant == 0, name + ": TXD dominant in " + num(dominant) + " cycles from the first bit boundary after "
                                   "the fatal fault (" + num(after) + "), first " + num(first));
    uint64_t pulses = 0;
    for (uint64_t t = silent_base; t <= last; t++) pulses += bench.restart(ch, t);
    c.expect(pulses == 0, name + ": copies restarted after the fatal fault");
  }
  bench.clear_scripts();

  // RESET
  // rst_ni comes while both copies of every channel send dominant bits. The copies go
  // recessive with it and stay so while their resets are asserted and until they have
  // integrated. TXD must be recessive from the assertion, because every channel is Held
  // from then and Armed at the first bus idle, without a restart.
  constexpr int reset_cycles = 8;
  constexpr uint64_t held_dominant = 5 * CAN_RESET_BIT_CLOCKS;
  const uint64_t asserted = h.cycle() + 20;
  const std::vector<int> dominant_run(20 + reset_cycles - STAGGER, 0);
  for (int ch = 0; ch < CAN_CHANNELS; ch++)
    bench.send(ch, dominant_run, asserted - 20, 1, -1, false, dominant_run.size() - 1);
  h.run(asserted - h.cycle());
  reset_block(h, reset_cycles);
  h.restart_program();
  h.mode = MODE_FAIL_SILENT;
  const uint64_t released = h.cycle();
  h.run(3 + held_dominant + 2 * STAGGER);
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    uint64_t dominant = 0;
    for (uint64_t t = asserted; t < h.cycle(); t++) dominant += !bench.txd(ch, t);
    c.expect(dominant == 0, "reset ch" + num(uint64_t(ch)) + ": TXD dominant in " + num(dominant) +
                                " cycles from the assertion of rst_ni to five bit times after its release");
  }
  bench.clear_scripts();
  h.configure_windows();
  for (int ch = 0; ch < CAN_CHANNELS; ch++) set_timing(h, bench, ch, MIXED_TIMINGS[ch]);
  c.expect(all_ready(h, 60000), "every channel Armed after reset");
  for (int ch = 0; ch < CAN_CHANNELS; ch++) received[ch] = h.can_node[ch].received.size();
  uint64_t clean = h.cycle() + 20;
  for (int ch = 0; ch < CAN_CHANNELS; ch++)
    bench.send(ch, base.bits, clean + 11 * ch, MIXED_TIMINGS[ch].clocks(), -1, false, base.bits.size() - 1);
  h.run((base.bits.size() + 4) * MIXED_TIMINGS[3].clocks());
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    std::string name = "after reset ch" + num(uint64_t(ch));
    uint64_t pulses = 0;
    for (uint64_t t = released; t < h.cycle(); t++) pulses += bench.restart(ch, t);
    c.expect(pulses == 0, name + ": " + num(pulses) + " restart pulses after reset");
    check_passed(c, bench, ch, clean, h.cycle() - 1, name);
    c.expect(h.can_node[ch].received.size() == received[ch] + 1, name + ": the frame was not read on the bus");
  }
  c.expect(!h.rst_req(), "after reset: reset request raised");
  c.take(h.errors);
  result.detail = "flag at D+" + num(MIXED_TIMINGS[1].clocks()) + " in fail-silent mode";
  return result;
}

CanResult can_other_flags(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  CanBench bench(h);
  const Frame mixed = build_frame({0x123, false, false, 4, {0xde, 0xad, 0xbe, 0xef}});
  setup(h, bench, MODE_ROLLBACK, c);
  // Bus cycles before the guardian's delayed RX shows a level: 4 of the bus, 2 of
  // the synchronizer and STAGGER
  const uint64_t rx_delay = 4 + 2 + STAGGER;
  int flags = 0;

  // ERROR AND OVERLOAD FLAGS OF ANOTHER NODE
  // The other node's flag starts with an edge in the guardian's synchronization
  // segment (late 0) or in the middle of the bit (late 1). Both copies answer it
  // with their own flag from the next bit, then send the next frame after the
  // delimiter and intermission. The checker inverts a data bit of that frame.
  // When the checker copy misses the other node's flag, it goes on with its frame
  // while the main copy sends its own flag, and the copies disagree at the first
  // recessive frame bit after the other node's flag started.
  struct FlagCase {
    int channel;
    bool overload;
    bool late;
    bool checker_misses;
  };
  const std::vector<FlagCase> table = {{0, false, false, false}, {2, false, true, false}, {1, true, false, false},
                                       {3, true, true, false},  {0, false, false, true}, {2, false, true, true},
                                       {1, true, false, true}};
  std::array<uint64_t, CAN_CHANNELS> last_d{};
  for (const FlagCase& fc : table) {
    const int ch = fc.channel;
    const Timing& timing = MIXED_TIMINGS[ch];
    const uint64_t bit = timing.clocks();
    std::string name = "ch" + num(uint64_t(ch)) + (fc.overload ? " overload flag" : " error flag") +
                       (fc.late ? " with a late edge" : "") + (fc.checker_misses ? " missed by the checker copy" : "") +
                       ", " + timing.name();
    uint64_t not_before = last_d[ch] ? last_d[ch] + FTTI_CYCLES + 64 : 0;
    if (!c.expect(wait_ready(h, ch, not_before, 60 * bit + FTTI_CYCLES + 20000), name + ": channel not Armed"))
      continue;
    size_t mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    // k is the bit in which the other node's flag starts
    int k = fc.overload ? mixed.eof_last + 1 : recessive_after(mixed, mixed.data);
    std::vector<int> bits(mixed.bits.begin(), mixed.bits.begin() + k);
    bits.push_back(1);
    bits.insert(bits.end(), FLAG_BITS, 0);
    bits.insert(bits.end(), DELIMITER_BITS + 3, 1);
    const uint64_t start = h.cycle() + 40;
    bench.clear_scripts();
    uint64_t d = 0;
    int j = -1;
    if (fc.checker_misses) {
      bench.send_one(ch, true, bits, start, bit);
      bench.send_one(ch, false, mixed.bits, start + STAGGER, bit);
      j = k + 1;
      while (j < int(mixed.bits.size()) && mixed.bits[j] == bits[j]) j++;
      d = start + STAGGER + uint64_t(j) * bit;
    } else {
      bench.send(ch, bits, start, bit, -1, false, bits.size() - 1);
      const uint64_t next = start + bits.size() * bit;
      bench.send(ch, mixed.bits, next, bit, mixed.data, false, mixed.data + 1);
      d = next + STAGGER + uint64_t(mixed.data) * bit;
    }
    uint64_t flag_bus = start + STAGGER + uint64_t(k) * bit + (fc.late ? bit / 2 : 1) - rx_delay;
    bench.other[ch] = [flag_bus, bit](uint64_t t) { return t >= flag_bus && t < flag_bus + FLAG_BITS * bit ? 0 : 1; };
    h.run(d - h.cycle() + (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 4) * bit);
    bench.other[ch] = nullptr;
    // Both copies resynchronize on the other node's flag while they send recessive.
    const CanBench::Script* main_script = bench.script(ch, true);
    if (j >= 0 && main_script && size_t(j) < main_script->starts.size()) d = main_script->starts[size_t(j)] + STAGGER;
    uint64_t first = start;
    for (; first < h.cycle() && !bench.disagree(ch, first); first++) {
    }
    if (!c.expect(first == d, name + ": first disagreement in " + num(first) + ", expected " + num(d))) continue;
    check_passed(c, bench, ch, start, d, name);
    uint64_t early_edges = 0;
    for (uint64_t e : h.err_edges) early_edges += e >= start && e < d + PIN_LATENCY;
    c.expect(early_edges == 0, name + ": err_o toggled before the disagreement");
    check_flag(c, bench, ch, timing, d, d + bit, h.cycle(), true, name);
    last_d[ch] = d;
    c.expect(edge_at(h, d + PIN_LATENCY), name + ": no err_o edge at D+3");
    uint32_t now = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    c.expect(now == mismatches + 1, name + ": CNT_MISMATCH rose by " + num(now - mismatches));
    flags++;
  }
  bench.clear_scripts();

  // A FRAME OF ANOTHER NODE
  // The copies receive it and acknowledge it. The guardian's timing is hard-synchronized
  // by the first dominant clock on its delayed RX (cycle e) and the bit starts in the
  // next clock. From bit 5 on the other node sends shift clocks late (or early), a whole
  // number of quanta, so the guardian resynchronizes by at most SJW+1 quanta at each
  // recessive-to-dominant edge until it has taken the whole shift. The ACK slot then
  // starts in e+1+shift+ack bit times. The main copy acknowledges from there and the
  // checker copy does not, so the flag starts one bit time later. The last CRC bit is
  // inverted, so that the harness's bus node drops the frame and sends no ACK of its own.
  struct OtherCase {
    int channel;
    bool missing;
    int64_t shift;
  };
  const std::vector<OtherCase> others = {{2, false, 0}, {2, true, 0}, {3, true, 20}, {1, true, 60}, {3, true, -60}};
  std::array<uint64_t, CAN_CHANNELS> other_d{};
  for (const OtherCase& oc : others) {
    const int ch = oc.channel;
    const Timing& timing = MIXED_TIMINGS[ch];
    const uint64_t bit = timing.clocks();
    const int shifted_bit = 5;
    std::string name = "ch" + num(uint64_t(ch)) + " frame from another node shifted " + std::to_string(oc.shift) +
                       " clocks, " + (oc.missing ? "checker copy without ACK" : "both ACK") + ", " + timing.name();
    uint64_t not_before = other_d[ch] ? other_d[ch] + FTTI_CYCLES + 64 : 0;
    if (!c.expect(wait_ready(h, ch, not_before, 60 * bit + FTTI_CYCLES + 20000), name + ": channel not Armed")) break;
    size_t mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    const uint64_t sof = h.cycle() + 40;
    std::vector<int> other_bits = mixed.bits;
    other_bits[mixed.crc_last] ^= 1;
    const int64_t shift = oc.shift;
    bench.other[ch] = [sof, bit, other_bits, shift](uint64_t t) {
      if (t < sof) return 1;
      int64_t offset = int64_t(t - sof);
      if (offset >= int64_t(shifted_bit * bit)) offset = std::max(int64_t(shifted_bit * bit), offset - shift);
      uint64_t k = uint64_t(offset) / bit;
      return k < other_bits.size() ? other_bits[k] : 1;
    };
    h.run_until(2000, [&] { return bench.chk_rx(ch, h.cycle() - 1) == 0; });
    const uint64_t e = h.cycle() - 1;
    c.expect(e == sof + rx_delay, name + ": the other node's SOF reached chk_can_rx_o in " + num(e - sof) +
                                      " cycles, expected " + num(rx_delay));
    std::vector<int> ack(mixed.ack_slot + 1, 1);
    ack[mixed.ack_slot] = 0;
    const uint64_t main_start = uint64_t(int64_t(e + 1 - STAGGER) + oc.shift);
    bench.send(ch, ack, main_start, bit, oc.missing ? mixed.ack_slot : -1, false, ack.size() - 1);
    const uint64_t d = main_start + STAGGER + uint64_t(mixed.ack_slot) * bit;
    h.run(d - h.cycle() + (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 6) * bit);
    bench.other[ch] = nullptr;
    uint64_t first = sof;
    for (; first < h.cycle() && !bench.disagree(ch, first); first++) {
    }
    if (!oc.missing) {
      c.expect(first == h.cycle(), name + ": the copies disagreed in " + num(first));
      check_passed(c, bench, ch, sof, h.cycle() - 1, name);
      uint32_t now = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
      c.expect(now == mismatches, name + ": mismatch counted");
      continue;
    }
    if (!c.expect(first == d, name + ": first disagreement in " + num(first) + ", expected " + num(d))) continue;
    check_passed(c, bench, ch, sof, d, name);
    check_flag(c, bench, ch, timing, d, d + bit, h.cycle(), true, name);
    other_d[ch] = d;
    c.expect(edge_at(h, d + PIN_LATENCY), name + ": no err_o edge at D+3");
    flags++;
  }
  bench.clear_scripts();
  c.expect(!h.rst_req(), "reset request raised");
  c.take(h.errors);
  result.detail = num(uint64_t(flags)) + " flags";
  return result;
}

CanResult can_in_rollback(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  CanBench bench(h);
  const Frame frame = build_frame({0x00000000, true, false, 8, std::vector<uint8_t>(8, 0)});
  setup(h, bench, MODE_ROLLBACK, c);
  const int ch = 1;
  const Timing& timing = MIXED_TIMINGS[ch];
  const uint64_t bit = timing.clocks();
  c.expect(wait_running(h), "main half runs");

  // A retire mismatch starts a rollback in S = D+2 while channel 1 carries a frame.
  // The checker copy then inverts its TX for a few cycles, before the re-arm
  // (S+10 at the earliest) in round 0 and after main_rst_no rises in round 1.
  uint64_t last_d = 0;
  for (int round = 0; round < 2; round++) {
    std::string name = round == 0 ? "before the re-arm" : "after the re-arm";
    uint64_t not_before = last_d ? last_d + FTTI_CYCLES + 64 : 0;
    if (!c.expect(wait_ready(h, ch, not_before, 60 * bit + FTTI_CYCLES + 20000), name + ": channel not Armed")) break;
    h.run(3000);
    uint32_t mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);
    bench.clear_scripts();
    const uint64_t start = h.cycle() + 20;
    bench.send(ch, frame.bits, start, bit, -1, false, frame.bits.size() - 1);
    h.run(start - h.cycle() + 10 * bit);
    size_t faults = h.faults.size();
    h.plan_fault({h.cycle(), false, S_RETIRE});
    if (!c.expect(h.run_until(2000, [&] { return h.faults.size() > faults && h.faults.back().diverge_cycle; }),
                  name + ": retire fault not injected"))
      break;
    const uint64_t first_d = h.faults.back().diverge_cycle;
    uint64_t at = first_d + 5;
    if (round == 1) {
      uint64_t rise = h.main_rst_rise;
      h.run_until(3000, [&] { return h.main_rst_rise != rise && h.main_rst_rise > first_d; });
      at = h.main_rst_rise + 4;
    }
    bench.invert[ch] = {at, at + 3};
    uint64_t flag_at = boundary_from(start, bit, at + 1);
    h.run(at - std::min(at, h.cycle()) + (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 6) * bit);
    bench.invert[ch] = {};
    uint64_t d = 0;
    for (uint64_t t = start; t < h.cycle() && !d; t++)
      if (bench.disagree(ch, t)) d = t;
    if (!c.expect(d == at, name + ": first CAN disagreement in " + num(d) + ", expected " + num(at))) continue;
    std::printf("  %s: retire divergence in %" PRIu64 ", CAN disagreement in %" PRIu64 ", main_rst_no rose in %" PRIu64
                "\n",
                name.c_str(), first_d, d, h.main_rst_rise);
    check_passed(c, bench, ch, start, d, name);
    check_flag(c, bench, ch, timing, d, flag_at, h.cycle(), round == 0, name);
    uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
    uint32_t now = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    uint32_t irq = h.read_reg(reg::IRQ_STATUS);
    std::printf("  %s: IRQ_CAN %s\n", name.c_str(), (irq & FLM_IRQ_CAN) ? "set" : "clear");
    if (round == 0) {
      c.expect(!h.rst_req() && cause == FLM_CAUSE_NONE, name + ": fatal fault, cause " + num(cause));
      c.expect(now == mismatches + 1, name + ": CNT_MISMATCH rose by " + num(now - mismatches) + ", expected 1");
      c.expect(!edge_at(h, d + PIN_LATENCY), name + ": err_o edge at the CAN disagreement's D+3");
      last_d = d;
    } else {
      c.expect(h.rst_req(), name + ": no reset request");
      c.expect(cause == FLM_CAUSE_RB_MISMATCH, name + ": FAULT_CAUSE " + num(cause) + ", expected CAUSE_RB_MISMATCH");
      c.expect(edge_at(h, d + PIN_LATENCY), name + ": no err_o edge at D+3");
    }
  }
  bench.clear_scripts();

  // A fatal fault while the channel waits for its flag: a READY mismatch after the
  // re-arm of the rollback that the channel's disagreement started. The flag still
  // starts at the next bit boundary and runs its six bit times, and the channel then
  // stays recessive without a restart.
  reset_block(h);
  h.restart_program();
  h.mode = MODE_FAIL_SILENT;
  setup_registers(h, bench, MODE_ROLLBACK, c);
  if (c.expect(wait_ready(h, ch, 0, 60 * bit + 20000), "fatal while Blocked: channel not Armed")) {
    const uint64_t start = h.cycle() + 40;
    bench.send(ch, frame.bits, start, bit, frame.data, false, size_t(frame.data) + 1);
    const uint64_t d = start + STAGGER + uint64_t(frame.data) * bit;
    uint64_t rise = h.main_rst_rise;
    h.run_until(d - h.cycle() + 4000, [&] { return h.main_rst_rise != rise && h.main_rst_rise > d; });
    h.run(4);
    h.plan_fault({h.cycle(), false, S_READY});
    h.run(d - h.cycle() + (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 6) * bit);
    const std::string name = "fatal while Blocked";
    uint64_t fatal = 0;
    for (uint64_t t = d; t < h.cycle() && !fatal; t++)
      if (bench.at(t).rst_req) fatal = t;
    std::printf("  %s: disagreement in %" PRIu64 ", flag from %" PRIu64 ", reset request from %" PRIu64 "\n",
                name.c_str(), d, d + bit, fatal);
    c.expect(fatal > d && fatal < d + bit, name + ": no fatal fault between the disagreement and the flag");
    uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
    c.expect(cause == FLM_CAUSE_RB_MISMATCH, name + ": FAULT_CAUSE " + num(cause) + ", expected CAUSE_RB_MISMATCH");
    check_passed(c, bench, ch, start, d, name);
    check_flag(c, bench, ch, timing, d, d + bit, h.cycle(), false, name);
  }
  bench.clear_scripts();

  // A fatal fault while the channel waits in Held for bus idle: with RB_LIMIT 1 and no
  // checkpoint timer, a retire mismatch after the release of the channel's rollback
  // escalates (CAUSE_RB_REPEAT). The channel is never restarted.
  reset_block(h);
  h.restart_program();
  h.mode = MODE_FAIL_SILENT;
  setup_registers(h, bench, MODE_ROLLBACK, c);
  h.write_reg(reg::CKPT_TIMER, 0);
  h.write_reg(reg::RB_LIMIT, 1);
  if (c.expect(wait_ready(h, ch, 0, 60 * bit + 20000), "fatal while Held: channel not Armed")) {
    const std::string name = "fatal while Held";
    const uint64_t start = h.cycle() + 40;
    bench.send(ch, frame.bits, start, bit, frame.data, true, size_t(frame.data) + 1);
    const uint64_t d = start + STAGGER + uint64_t(frame.data) * bit;
    const uint64_t held = d + bit + (FLAG_BITS + DELIMITER_BITS + 1) * bit;
    h.run(held - h.cycle());
    h.plan_fault({h.cycle(), false, S_RETIRE});
    h.run((IDLE_BITS + 6) * bit);
    uint64_t fatal = 0;
    for (uint64_t t = d; t < h.cycle() && !fatal; t++)
      if (bench.at(t).rst_req) fatal = t;
    uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
    std::printf("  %s: disagreement in %" PRIu64 ", Held from %" PRIu64 ", reset request from %" PRIu64
                ", FAULT_CAUSE %u\n",
                name.c_str(), d, d + bit + (FLAG_BITS + DELIMITER_BITS) * bit, fatal, cause);
    c.expect(fatal >= held && cause == FLM_CAUSE_RB_REPEAT,
             name + ": FAULT_CAUSE " + num(cause) + " from " + num(fatal) + ", expected CAUSE_RB_REPEAT after " + num(held));
    check_passed(c, bench, ch, start, d, name);
    check_flag(c, bench, ch, timing, d, d + bit, h.cycle(), false, name);
  }
  bench.clear_scripts();
  c.take(h.errors);
  return result;
}

CanResult can_repeat_window(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  CanBench bench(h);
  const Frame frame = build_frame({0x00000000, true, false, 8, std::vector<uint8_t>(8, 0)});
  const Timing& timing = MIXED_TIMINGS[0];
  const uint64_t bit = timing.clocks();

  // A disagreement of channel 0 in cycle d, then a second one gap cycles later in
  // the next frame. The second is fatal (CAUSE_CAN_REPEAT) only while gap < FTTI, on
  // the same channel and without a reset in between.
  struct RepeatCase {
    uint64_t gap;
    uint32_t ftti;
    int second_channel;
    bool reset_between;
  };
  const std::vector<RepeatCase> table = {
      {5999, 6000, 0, false}, {6000, 6000, 0, false}, {6001, 6000, 0, false}, {7000, 6000, 0, false},
      {10000, 6000, 0, false}, {3000, 6000, 1, false}, {9000, 12000, 0, true},
  };
  for (const RepeatCase& rc : table) {
    const uint64_t gap = rc.gap;
    const int sc = rc.second_channel;
    const std::string name = "gap " + num(gap) + " with FTTI " + num(rc.ftti) + ", second on ch" +
                             num(uint64_t(sc)) + (rc.reset_between ? " after a reset" : "");
    auto configure = [&] {
      h.restart_program();
      h.mode = MODE_FAIL_SILENT;
      h.configure_windows();
      h.write_reg(reg::RB_LIMIT, 0);
      h.write_reg(reg::FTTI, rc.ftti);
      h.write_reg(reg::CKPT_TIMER, 2500);
      c.expect(h.set_mode(MODE_ROLLBACK), name + ": rollback mode entered");
      h.fault_window = true;
    };
    bench.clear_scripts();
    reset_block(h);
    configure();
    if (!c.expect(wait_ready(h, 0, 0, 60 * bit + 20000), name + ": channel not Armed")) continue;

    const uint64_t start = h.cycle() + 40;
    bench.send(0, frame.bits, start, bit, -1, false, frame.bits.size() - 1);
    const uint64_t d = start + STAGGER + 10 * bit + 7;
    bench.invert[0] = {d, d + 3};
    const uint64_t second = d + gap;
    const uint64_t next = second - 20 * bit;
    if (rc.reset_between) {
      h.run(d + 20 * bit - h.cycle());
      bench.clear_scripts();
      reset_block(h);
      configure();
    }
    h.run(next - 100 - h.cycle());
    c.expect(status_bit(h, 1u << (FLM_STATUS_CAN_ARMED_SHIFT + sc)),
             name + ": channel not Armed before the second frame");
    bench.send(sc, frame.bits, next, bit, -1, false, frame.bits.size() - 1);
    bench.invert[sc] = {second, second + 3};
    h.run(second - h.cycle() + 30 * bit);
    bench.invert[sc] = {};

    uint64_t first = 0, later = 0;
    for (uint64_t t = start; t < h.cycle() && !first; t++)
      if (bench.disagree(0, t)) first = t;
    for (uint64_t t = d + 4; t < h.cycle() && !later; t++)
      if (bench.disagree(sc, t)) later = t;
    if (!c.expect(first == d && later == second, name + ": the copies disagreed in " + num(first) + " and " +
                                                     num(later) + ", expected d and d+gap"))
      continue;
    uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
    bool expect_fatal = gap < rc.ftti && sc == 0 && !rc.reset_between;
    uint64_t restart = 0;
    for (uint64_t t = d; t < second && !restart; t++)
      if (bench.restart(0, t)) restart = t;
    std::printf("  %s: first D in %" PRIu64 ", its restart pulse in D+%" PRIu64 ", second D+%" PRIu64
                ": %s, FAULT_CAUSE %u\n",
                name.c_str(), d, restart ? restart - d : 0, gap, h.rst_req() ? "fatal" : "recovered", cause);
    if (expect_fatal) {
      c.expect(h.rst_req() && cause == FLM_CAUSE_CAN_REPEAT,
               name + ": FAULT_CAUSE " + num(cause) + ", expected CAUSE_CAN_REPEAT");
    } else {
      c.expect(!h.rst_req() && cause == FLM_CAUSE_NONE,
               name + ": the second disagreement was fatal, FAULT_CAUSE " + num(cause));
    }
    c.expect(edge_at(h, second + PIN_LATENCY), name + ": no err_o edge at the second D+3");
  }
  c.take(h.errors);
  result.detail = num(uint64_t(table.size())) + " cases";
  return result;
}

CanResult can_split(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  CanBench bench(h);
  const Frame base = build_frame({0x000, false, false, 8, std::vector<uint8_t>(8, 0)});
  const Frame mixed = build_frame({0x123, false, false, 4, {0xde, 0xad, 0xbe, 0xef}});
  setup(h, bench, MODE_SPLIT, c);

  // In split mode TXD is the main copy's TX delayed by STAGGER, whatever the checker
  // copy sends: another frame on channels 0 and 2, nothing on 1, and the same frame
  // with one bit inverted on 3.
  h.run(12 * MIXED_TIMINGS[3].clocks());
  uint32_t mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
  h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);
  std::array<size_t, CAN_CHANNELS> received{};
  for (int ch = 0; ch < CAN_CHANNELS; ch++) received[ch] = h.can_node[ch].received.size();
  const uint64_t start = h.cycle() + 40;
  uint64_t end = 0;
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    const uint64_t bit = MIXED_TIMINGS[ch].clocks();
    if (ch == 3) bench.send(ch, base.bits, start, bit, base.data, false, base.bits.size() - 1);
    else bench.send_one(ch, true, base.bits, start + 5 * ch, bit);
    if (ch == 0 || ch == 2) bench.send_one(ch, false, mixed.bits, start + 31 * ch, bit);
    end = std::max(end, start + (base.bits.size() + 4) * bit);
  }
  h.run(end - h.cycle());
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    std::string name = "split ch" + num(uint64_t(ch));
    uint64_t wrong = 0, pulses = 0;
    for (uint64_t t = start; t < h.cycle(); t++) {
      wrong += bench.txd(ch, t) != bench.main_tx(ch, t - STAGGER);
      pulses += bench.restart(ch, t);
    }
    c.expect(wrong == 0, name + ": TXD differs from the main TX delayed by 2 in " + num(wrong) + " cycles");
    c.expect(pulses == 0, name + ": copies restarted");
    c.expect(h.can_node[ch].received.size() == received[ch] + 1, name + ": the main copy's frame was not read");
  }
  c.expect(h.err_edges.empty(), "err_o toggled in split mode");
  c.expect(!(h.read_reg(reg::IRQ_STATUS) & FLM_IRQ_CAN), "IRQ_CAN raised in split mode");
  c.expect((h.read_reg(reg::CNT_MISMATCH) & 0xffff) == mismatches, "mismatch counted in split mode");
  c.take(h.errors);
  return result;
}

CanResult can_masked(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  CanBench bench(h);
  const Frame frame = build_frame({0x00000000, true, false, 8, std::vector<uint8_t>(8, 0)});
  const Frame clean = build_frame({0x123, false, false, 4, {0xde, 0xad, 0xbe, 0xef}});
  setup(h, bench, MODE_ROLLBACK, c);
  const int ch = 0;
  const Timing& timing = MIXED_TIMINGS[ch];
  const uint64_t bit = timing.clocks();

  // The copies disagree in d. The checker copy then drives dominant once in the
  // Blocked, Flag, Delimiter and Held states and in the last cycle before the re-arm
  // (restart pulse + STAGGER + 1). The channel is masked and not Armed in all of
  // them, so none is an event or reaches TXD. In the second round the checker copy
  // drives dominant in the re-arm cycle itself, which is a disagreement of an Armed
  // channel within FTTI cycles of d and so fatal (CAUSE_CAN_REPEAT).
  uint64_t last_d = 0;
  for (int round = 0; round < 2; round++) {
    const std::string name = round == 0 ? "before the re-arm" : "in the re-arm cycle";
    uint64_t not_before = last_d ? last_d + FTTI_CYCLES + 64 : 0;
    if (!c.expect(wait_ready(h, ch, not_before, 60 * bit + FTTI_CYCLES + 20000), name + ": channel not Armed")) break;
    uint32_t mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    size_t edges = h.err_edges.size();
    bench.clear_scripts();
    const uint64_t start = h.cycle() + 40;
    const int k = frame.data;
    bench.send(ch, frame.bits, start, bit, k, false, size_t(k) + 1);
    const uint64_t d = start + STAGGER + uint64_t(k) * bit;
    const uint64_t flag = d + bit;
    const std::vector<uint64_t> masked = {d + 5, flag + 100, flag + FLAG_BITS * bit + 100,
                                          flag + (FLAG_BITS + DELIMITER_BITS + 2) * bit};
    for (uint64_t at : masked) {
      h.run(at - h.cycle());
      bench.invert[ch] = {at, at};
    }
    h.run_until(20 * bit, [&] { return bench.restart(ch, h.cycle() - 1); });
    const uint64_t restart = h.cycle() - 1;
    if (!c.expect(bench.restart(ch, restart), name + ": no restart pulse")) break;
    last_d = d;
    const uint64_t rearm = restart + STAGGER + 2;
    const uint64_t probe = round == 0 ? rearm - 1 : rearm;
    bench.invert[ch] = {probe, probe};
    h.run(probe - h.cycle() + (round == 0 ? 40 : (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 2) * bit));
    bench.invert[ch] = {};

    uint64_t dominant = 0;
    for (uint64_t t = d + 1; t <= probe; t++)
      dominant += !bench.txd(ch, t) && (t < flag || t >= flag + FLAG_BITS * bit);
    c.expect(dominant == 0, name + ": TXD dominant in " + num(dominant) + " cycles outside the flag");
    uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
    uint32_t now = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    std::printf("  %s: disagreement in %" PRIu64 ", restart in %" PRIu64 ", checker dominant in %" PRIu64
                ", FAULT_CAUSE %u, CNT_MISMATCH +%u\n",
                name.c_str(), d, restart, probe, cause, now - mismatches);
    if (round == 0) {
      c.expect(now == mismatches + 1, name + ": CNT_MISMATCH rose by " + num(now - mismatches) + ", expected 1");
      c.expect(!h.rst_req() && cause == FLM_CAUSE_NONE, name + ": fatal fault, FAULT_CAUSE " + num(cause));
      uint64_t late = 0;
      for (size_t i = edges; i < h.err_edges.size(); i++) late += h.err_edges[i] > d + PIN_LATENCY + 16 * 8;
      c.expect(edge_at(h, d + PIN_LATENCY), name + ": no err_o edge at D+3");
      // the clean frame after the re-arm
      size_t received = h.can_node[ch].received.size();
      const uint64_t next = h.cycle() + 20 * bit;
      bench.send(ch, clean.bits, next, bit, -1, false, clean.bits.size() - 1);
      h.run(next - h.cycle() + (clean.bits.size() + 4) * bit);
      check_passed(c, bench, ch, next, h.cycle() - 1, name + ", next frame");
      c.expect(h.can_node[ch].received.size() == received + 1, name + ": the next frame was not read");
    } else {
      c.expect(h.rst_req() && cause == FLM_CAUSE_CAN_REPEAT,
               name + ": FAULT_CAUSE " + num(cause) + ", expected CAUSE_CAN_REPEAT");
      c.expect(h.rst_req_rise == probe + PIN_LATENCY,
               name + ": rst_req_o rose in D+" + std::to_string(int64_t(h.rst_req_rise - probe)) + ", expected D+3");
      check_flag(c, bench, ch, timing, probe, 0, h.cycle(), false, name);
      uint64_t first_edge = 0;
      for (size_t i = edges; i < h.err_edges.size() && !first_edge; i++)
        if (h.err_edges[i] >= probe) first_edge = h.err_edges[i];
      c.expect(first_edge == probe + PIN_LATENCY,
               name + ": first err_o edge after the second disagreement in D+" + num(first_edge - probe) + ", expected D+3");
    }
  }
  bench.clear_scripts();
  c.take(h.errors);
  return result;
}

CanResult can_entry_timings(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  CanBench bench(h);
  const Frame longest = build_frame({0x00000000, true, false, 8, std::vector<uint8_t>(8, 0)});
  const Frame base = build_frame({0x000, false, false, 8, std::vector<uint8_t>(8, 0)});
  const Frame mixed = build_frame({0x123, false, false, 4, {0xde, 0xad, 0xbe, 0xef}});
  setup(h, bench, MODE_SPLIT, c);
  h.run(12 * MIXED_TIMINGS[3].clocks());

  // SPLIT TO LOCKSTEP WITH FRAMES ON THE BUS
  // Channels 1 and 3 carry frames of the main copies, and the checker copies send
  // other frames, when MODE asks for lockstep. The entry waits for bus idle on every
  // channel, resets both copies of every channel and arms every channel.
  const uint64_t start = h.cycle() + 40;
  bench.send_one(1, true, longest.bits, start, MIXED_TIMINGS[1].clocks());
  bench.send_one(1, false, mixed.bits, start + 300, MIXED_TIMINGS[1].clocks());
  bench.send_one(3, true, base.bits, start + 100, MIXED_TIMINGS[3].clocks());
  bench.send_one(3, false, mixed.bits, start, MIXED_TIMINGS[3].clocks());
  const uint64_t end1 = start + longest.bits.size() * MIXED_TIMINGS[1].clocks();
  const uint64_t end3 = start + 100 + base.bits.size() * MIXED_TIMINGS[3].clocks();
  h.run(20 * MIXED_TIMINGS[3].clocks());
  const uint64_t request = h.cycle();
  c.expect(h.set_mode(MODE_ROLLBACK, 400000), "lockstep with rollback entered");
  const uint64_t entered = h.cycle();
  uint32_t armed = (h.read_reg(reg::STATUS) & FLM_STATUS_CAN_ARMED_MASK) >> FLM_STATUS_CAN_ARMED_SHIFT;
  c.expect(armed == 0xf, "channels Armed after the entry: " + hex(armed));
  bench.clear_scripts();

  for (int ch : {1, 3}) {
    std::string name = "ch" + num(uint64_t(ch)) + " frame across the MODE write";
    uint64_t last = ch == 1 ? end1 : end3;
    uint64_t wrong = 0;
    for (uint64_t t = start; t <= last + STAGGER; t++) wrong += bench.txd(ch, t) != bench.main_tx(ch, t - STAGGER);
    c.expect(wrong == 0, name + ": TXD differs from the main TX delayed by 2 in " + num(wrong) + " cycles");
  }
  std::array<uint64_t, CAN_CHANNELS> reset_at{};
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    std::string name = "ch" + num(uint64_t(ch)) + " entry";
    uint64_t first = 0;
    for (uint64_t t = request; t < entered && !first; t++)
      if ((bench.at(t).main_reset >> ch) & 1) first = t;
    if (!c.expect(first != 0, name + ": no reset pulse of the main copy")) continue;
    reset_at[ch] = first;
    // The copies are reset only after the sample point of the eleventh recessive bit on
    // the delayed RX. A bit shows there 12 cycles after its start at TXD.
    uint64_t dominant = 0;
    for (uint64_t t = first; t > request && !dominant; t--)
      if (!bench.chk_rx(ch, t)) dominant = t;
    const Timing& timing = MIXED_TIMINGS[ch];
    const uint64_t idle = dominant + 1 - 12 + (IDLE_BITS - 1) * timing.clocks() + timing.sample();
    c.expect(!dominant || first >= idle, name + ": copies reset in " + num(first) +
                                             ", before the eleventh recessive sample point in " + num(idle));
    c.expect(first > end1 && first > end3,
             name + ": copies reset in " + num(first) + " while a frame was on the bus");
    c.expect((bench.at(first + STAGGER).chk_reset >> ch) & 1 && !((bench.at(first + STAGGER - 1).chk_reset >> ch) & 1),
             name + ": checker copy reset not STAGGER cycles after the main copy's");
  }

  // FIRST FRAME AFTER THE ENTRY
  // One channel at a time, so that each disagreement starts its own rollback. A copy
  // sends once it has integrated, eleven recessive bits after its reset.
  std::array<uint64_t, CAN_CHANNELS> last_d{};
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    const Timing& timing = MIXED_TIMINGS[ch];
    const uint64_t bit = timing.clocks();
    std::string name = "ch" + num(uint64_t(ch)) + " first frame after the entry, " + timing.name();
    if (!c.expect(wait_ready(h, ch, 0, 60 * bit + 20000), name + ": channel not Armed")) continue;
    bench.clear_scripts();
    const uint64_t begin = std::max(h.cycle() + 40, reset_at[ch] + STAGGER + (IDLE_BITS + 1) * bit);
    bench.send(ch, mixed.bits, begin, bit, mixed.data, false, size_t(mixed.data) + 1);
    const uint64_t d = begin + STAGGER + uint64_t(mixed.data) * bit;
    h.run(d - h.cycle() + (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 4) * bit);
    uint64_t first = begin;
    for (; first < h.cycle() && !bench.disagree(ch, first); first++) {
    }
    if (!c.expect(first == d, name + ": first disagreement in " + num(first) + ", expected " + num(d))) continue;
    check_passed(c, bench, ch, begin, d, name);
    check_flag(c, bench, ch, timing, d, d + bit, h.cycle(), true, name);
    c.expect(edge_at(h, d + PIN_LATENCY), name + ": no err_o edge at D+3");
    last_d[ch] = d;
  }
  c.expect(!h.rst_req(), "reset request raised");

  // REPEAT WINDOW ACROSS AN ENTRY
  // A disagreement on channel 0, a switch to split and back to lockstep, and a second
  // disagreement well within FTTI of the first. The entry cleared the repeat window,
  // so the second one is recoverable.
  const uint32_t long_ftti = 60000;
  h.write_reg(reg::FTTI, long_ftti);
  const Timing& timing = MIXED_TIMINGS[0];
  const uint64_t bit = timing.clocks();
  std::array<uint64_t, 2> repeat_d{};
  for (int round = 0; round < 2; round++) {
    const std::string name = round == 0 ? "before the entry" : "after the entry";
    if (!c.expect(wait_ready(h, 0, last_d[0] + FTTI_CYCLES + 64, FTTI_CYCLES + 60 * bit), name + ": ch0 not Armed"))
      break;
    bench.clear_scripts();
    const uint64_t begin = h.cycle() + 40 + (round == 1 ? (IDLE_BITS + 1) * bit : 0);
    bench.send(0, mixed.bits, begin, bit, mixed.data, false, size_t(mixed.data) + 1);
    repeat_d[round] = begin + STAGGER + uint64_t(mixed.data) * bit;
    h.run(repeat_d[round] - h.cycle() + (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 4) * bit);
    check_flag(c, bench, 0, timing, repeat_d[round], repeat_d[round] + bit, h.cycle(), true, name);
    c.expect(edge_at(h, repeat_d[round] + PIN_LATENCY), name + ": no err_o edge at D+3");
    if (round == 0) {
      c.expect(h.set_mode(MODE_SPLIT), "split mode entered");
      const uint64_t split_at = h.cycle();
      c.expect(h.set_mode(MODE_ROLLBACK, 400000), "lockstep with rollback entered again");
      std::printf("  repeat across an entry: first disagreement in %" PRIu64 ", split seen in %" PRIu64
                  ", lockstep seen in %" PRIu64 "\n",
                  repeat_d[0], split_at, h.cycle());
      last_d[0] = 0;
    }
  }
  uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
  std::printf("  repeat across an entry: disagreements %" PRIu64 " cycles apart with FTTI %u, FAULT_CAUSE %u\n",
              repeat_d[1] - repeat_d[0], long_ftti, cause);
  for (int ch = 0; ch < CAN_CHANNELS; ch++)
    for (uint64_t t = repeat_d[0]; t < repeat_d[1] + 8; t++)
      if (bench.disagree(ch, t) && !bench.disagree(ch, t - 1))
        std::printf("  ch%d copies differ from %" PRIu64 ", reset request %d, err_o %d in t+3\n", ch, t,
                    int(bench.at(t + 3).rst_req), int(bench.at(t + 3).err));
  c.expect(repeat_d[1] && repeat_d[1] - repeat_d[0] < long_ftti, "stimulus: second disagreement not within FTTI");
  c.expect(!h.rst_req() && cause == FLM_CAUSE_NONE,
           "second disagreement after the entry was fatal, FAULT_CAUSE " + num(cause));
  bench.clear_scripts();
  c.take(h.errors);
  result.detail = "entry " + num(entered - request) + " cycles after the MODE write";
  return result;
}

CanResult can_selftest_meet(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  CanBench bench(h);
  setup(h, bench, MODE_ROLLBACK, c);
  const uint64_t slowest = MIXED_TIMINGS[3].clocks();

  // The checker copies go dominant for one cycle on an idle bus, timed from the main's
  // snap_ack A of a self-tested checkpoint: every channel in A+9, the injection cycle of
  // the CAN slice, so that one of them is the injected bit, or channel c in A+11+c, the
  // injection cycle of its own guardian. Either way the outcome is that of any
  // disagreement: one event, one rollback in rollback mode and CAUSE_CAN_FAILSILENT in
  // fail-silent mode, and a flag on every channel.
  struct MeetCase {
    const char* name;
    bool guardian_cycles;
    Mode mode;
  };
  const std::vector<MeetCase> table = {{"CAN slice injection cycle", false, MODE_ROLLBACK},
                                       {"guardian injection cycles", true, MODE_ROLLBACK},
                                       {"CAN slice injection cycle, fail-silent", false, MODE_FAIL_SILENT}};
  uint64_t last_d = 0;
  for (const MeetCase& mc : table) {
    const std::string name = mc.name;
    if (mc.mode != h.mode) c.expect(h.set_mode(mc.mode), name + ": mode entered");
    uint64_t not_before = last_d ? last_d + FTTI_CYCLES + 64 : 0;
    bool ready = true;
    for (int ch = 0; ch < CAN_CHANNELS; ch++) ready &= wait_ready(h, ch, not_before, FTTI_CYCLES + 60 * slowest);
    if (!c.expect(ready, name + ": channels not Armed")) break;
    uint32_t mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    uint32_t rollbacks = h.read_reg(reg::CNT_ROLLBACK) & 0xffff;
    uint64_t ack = 0;
    bench.on_snap_ack = [&](uint64_t cycle) {
      if (ack) return;
      ack = cycle;
      for (int ch = 0; ch < CAN_CHANNELS; ch++) {
        uint64_t at = cycle + (mc.guardian_cycles ? 11 + ch : 9);
        bench.invert[ch] = {at, at};
      }
    };
    h.write_reg(reg::CKPT_REQ, 1);
    h.run_until(20000, [&] { return ack != 0; });
    bench.on_snap_ack = nullptr;
    if (!c.expect(ack != 0, name + ": no snap_ack")) break;
    h.run((FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 4) * slowest);
    bench.invert = {};

    uint64_t first_d = 0;
    for (int ch = 0; ch < CAN_CHANNELS; ch++) {
      const std::string channel = name + ", ch" + num(uint64_t(ch));
      const uint64_t want = ack + (mc.guardian_cycles ? 11 + ch : 9);
      uint64_t d = 0;
      for (uint64_t t = ack; t < h.cycle() && !d; t++)
        if (bench.disagree(ch, t)) d = t;
      if (!c.expect(d == want, channel + ": first disagreement in " + num(d) + ", expected A+" + num(want - ack)))
        continue;
      if (!first_d) first_d = d;
      check_flag(c, bench, ch, MIXED_TIMINGS[ch], d, 0, h.cycle(), mc.mode == MODE_ROLLBACK, channel);
    }
    last_d = first_d + 3;
    uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
    uint32_t now_mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    uint32_t now_rollbacks = h.read_reg(reg::CNT_ROLLBACK) & 0xffff;
    std::printf("  %s: snap_ack in %" PRIu64 ", FAULT_CAUSE %u, CNT_MISMATCH +%u, CNT_ROLLBACK +%u\n", name.c_str(), ack,
                cause, now_mismatches - mismatches, now_rollbacks - rollbacks);
    c.expect(edge_at(h, first_d + PIN_LATENCY), name + ": no err_o edge at D+3");
    c.expect(now_mismatches == mismatches + 1,
             name + ": CNT_MISMATCH rose by " + num(now_mismatches - mismatches) + ", expected 1");
    if (mc.mode == MODE_ROLLBACK) {
      c.expect(now_rollbacks == rollbacks + 1,
               name + ": CNT_ROLLBACK rose by " + num(now_rollbacks - rollbacks) + ", expected 1");
      c.expect(!h.rst_req() && cause == FLM_CAUSE_NONE, name + ": fatal fault, FAULT_CAUSE " + num(cause));
    } else {
      c.expect(h.rst_req() && cause == FLM_CAUSE_CAN_FAILSILENT,
               name + ": FAULT_CAUSE " + num(cause) + ", expected CAUSE_CAN_FAILSILENT");
    }
  }
  c.take(h.errors);
  return result;
}

// DISAGREEMENT IN OR AFTER A GUARDIAN'S INJECTION CYCLE
// Channel c of the guardians is injected in T = A+11+c, and the copies disagree in
// D = T+offset. The seed places D at the SOF on an idle bus, where the checker copy
// keeps its SOF recessive, or at the start of a bit in mid-frame, which one copy
// inverts. Either way D is a bit boundary and the flag starts exactly one bit time
// later. A disagreement in T is handled as in any other cycle and the check passes
// (Self-test, Checks), so the outcome is that of a disagreement seen in D+2. A miss
// of the check in T would be seen in T+2, which for offset 1 puts its err_o edge,
// its cause and its count one cycle before those of the disagreement.
//
// A frame in progress at A is started before the CKPT_REQ write, so A is predicted
// from the delay between the write's access phase and the snap_ack, measured on a
// checkpoint of its own just before the case. The program is idle and the timer off,
// so nothing else moves A.
CanResult can_injection_meet(const HarnessOptions& options, int offset) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  CanBench bench(h);
  std::mt19937_64 rng(options.seed * 0x9e3779b97f4a7c15ull + uint64_t(offset));
  const uint64_t slowest = MIXED_TIMINGS[3].clocks();
  int cases = 0, mid_frame = 0;
  std::string placed;

  // access phase of a CKPT_REQ write started now to the main's snap_ack
  auto request_delay = [&](uint64_t& delay) {
    uint64_t ack = 0;
    bench.on_snap_ack = [&](uint64_t cycle) {
      if (!ack) ack = cycle;
    };
    const size_t commits = h.commits.size();
    const uint64_t access = h.cycle() + 1;
    h.write_reg(reg::CKPT_REQ, 1);
    const bool done = h.run_until(20000, [&] { return ack && h.commits.size() > commits; });
    bench.on_snap_ack = nullptr;
    delay = ack - access;
    h.run(40);
    return done;
  };

  for (Mode mode : {MODE_ROLLBACK, MODE_FAIL_SILENT}) {
    const bool rollback = mode == MODE_ROLLBACK;
    if (rollback) {
      setup(h, bench, mode, c);
      h.write_reg(reg::CKPT_TIMER, 0);
    }
    for (int ch = 0; ch < CAN_CHANNELS; ch++) {
      // the frame and the bit of D, drawn for every case
      const int index = (rollback ? 0 : CAN_CHANNELS) + ch;
      std::vector<uint8_t> data(1 + rng() % 8);
      for (uint8_t& byte : data) byte = uint8_t(rng());
      const Frame frame = build_frame({uint32_t(rng() % 0x7f0), false, false, int(data.size()), data});
      const bool sof = (uint64_t(index) + options.seed) % 2 == 0;
      const int k = sof ? 0 : 1 + int(rng() % uint64_t(frame.eof_last));
      const bool flip_main = !sof && (rng() & 1);
      const std::string name = std::string(rollback ? "rollback" : "fail-silent") + ", ch" + num(uint64_t(ch)) +
                               ", T+" + num(uint64_t(offset)) +
                               (sof ? ", SOF" : ", bit " + num(uint64_t(k)) + " from the " + (flip_main ? "main" : "checker"));
      // a fatal fault ends the run, so every fail-silent case starts from reset
      if (!rollback) {
        setup(h, bench, mode, c);
        h.write_reg(reg::CKPT_TIMER, 0);
      }
      const Timing& timing = MIXED_TIMINGS[ch];
      const uint64_t bit = timing.clocks();
      if (!c.expect(wait_ready(h, ch, 0, FTTI_CYCLES + 60 * slowest), name + ": channel not Armed")) break;
      uint64_t delay = 0;
      if (!sof && !c.expect(request_delay(delay), name + ": no checkpoint to measure the CKPT_REQ delay")) break;
      h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);
      const uint32_t mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
      const uint32_t rollbacks = h.read_reg(reg::CNT_ROLLBACK) & 0xffff;
      const uint32_t torn = h.read_reg(reg::CNT_TORN) & 0xffff;
      const size_t commits = h.commits.size();
      uint64_t ack = 0, halt_fall = 0, request_rise = 0, start = 0, predicted = 0;
      bool halt_before = false, request_before = false;
      bench.on_snap_ack = [&](uint64_t cycle) {
        if (ack) return;
        ack = cycle;
        if (!sof) return;
        const uint64_t d = cycle + 11 + uint64_t(ch) + uint64_t(offset);
        start = d - STAGGER;
        bench.send(ch, frame.bits, start, bit, 0, false, frame.bits.size() - 1);
      };
      auto previous = h.cycle_hook;
      h.cycle_hook = [&](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
        if (previous) previous(cycle, in, out);
        if (ack && halt_before && !out.main_ctrl.halt && !halt_fall) halt_fall = cycle;
        if (ack && !request_before && out.rst_req && !request_rise) request_rise = cycle;
        halt_before = out.main_ctrl.halt;
        request_before = out.rst_req;
      };
      if (!sof) {
        // bit k of the main reaches the guardian in A+11+c+offset
        start = h.cycle() + 40;
        const uint64_t d = start + STAGGER + uint64_t(k) * bit;
        predicted = d - 11 - uint64_t(ch) - uint64_t(offset);
        bench.send(ch, frame.bits, start, bit, k, flip_main, size_t(k) + 1);
        h.run(predicted - delay - 1 - h.cycle());
      }
      h.write_reg(reg::CKPT_REQ, 1);
      h.run_until(20000, [&] { return ack != 0; });
      bench.on_snap_ack = nullptr;
      if (!c.expect(ack != 0, name + ": no snap_ack")) {
        h.cycle_hook = previous;
        break;
      }
      c.expect(sof || ack == predicted, name + ": stimulus: snap_ack in " + num(ack) + ", predicted " + num(predicted) +
                                            " from a delay of " + num(delay) + " cycles after the access phase");
      h.run(uint64_t(FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 4) * bit);
      h.cycle_hook = previous;

      // the disagreement, the flag and, in rollback mode, the restart
      const uint64_t want = ack + 11 + uint64_t(ch) + uint64_t(offset);
      uint64_t d = 0;
      for (uint64_t t = std::min(start, ack); t < h.cycle() && !d; t++)
        if (bench.disagree(ch, t)) d = t;
      if (!c.expect(d == want, name + ": stimulus: first disagreement in " + num(d) + ", expected A+" +
                                   num(want - ack)))
        continue;
      check_passed(c, bench, ch, start, d, name);
      check_flag(c, bench, ch, timing, d, d + bit, h.cycle(), rollback, name);
      bench.clear_scripts();
      mid_frame += !sof;
      placed += (placed.empty() ? "" : " ") + (sof ? std::string("SOF") : num(uint64_t(k)));

      // err_o from A on: the event's own edge in D+3 and nothing before it
      const std::vector<uint64_t> edges = h.err_edges_from(ack);
      std::string seen = "err_o edges at";
      for (size_t i = 0; i < edges.size() && i < 4; i++) seen += " " + num(edges[i]) + " (D" + (edges[i] >= d ? "+" : "-") +
                                                                    num(edges[i] >= d ? edges[i] - d : d - edges[i]) + ")";
      if (rollback) {
        std::vector<uint64_t> early;
        for (uint64_t e : edges)
          if (e < d + 20) early.push_back(e);
        const std::vector<uint64_t> pattern = {d + 3, d + 11, d + 19};
        c.expect(early == pattern, name + ": " + seen + ", expected D+3, D+11 and D+19 of one recoverable event");
        c.expect(edges.size() % 2 == 0 && !h.err(), name + ": err_o left at 1 after the rollback");
        c.expect(halt_fall > d, name + ": the rollback did not release the main");
      } else {
        PinModel pin;
        pin.event(d + PIN_LATENCY, PinModel::Kind::FATAL);
        c.expect(edges == pin.edges(h.cycle() - 1, 0, false), name + ": " + seen + ", one fatal pattern from D+3 expected");
        c.expect(request_rise == d + PIN_LATENCY,
                 name + ": rst_req_o rose in " + num(request_rise) + ", expected D+3 = " + num(d + PIN_LATENCY));
      }

      // registers (Fault classes, Registers): a disagreement counts as a mismatch,
      // raises IRQ_CAN, and after the snap_ack a rollback leaves the target torn
      const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
      const uint32_t now_mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
      const uint32_t now_rollbacks = h.read_reg(reg::CNT_ROLLBACK) & 0xffff;
      const uint32_t now_torn = h.read_reg(reg::CNT_TORN) & 0xffff;
      const uint32_t irq = h.read_reg(reg::IRQ_STATUS);
      c.expect(now_mismatches == mismatches + 1, name + ": CNT_MISMATCH rose by " + num(now_mismatches - mismatches));
      c.expect((irq & FLM_IRQ_CAN) != 0, name + ": IRQ_CAN not set, IRQ_STATUS " + hex(irq));
      // the abandoned checkpoint never commits, and in rollback mode the timer's
      // next one may commit only after the release
      bool committed = false;
      for (size_t i = commits; i < h.commits.size(); i++) committed |= !rollback || h.commits[i].cycle <= halt_fall;
      c.expect(!committed, name + ": the checkpoint of A committed");
      if (rollback) {
        c.expect(cause == FLM_CAUSE_NONE && !h.rst_req(), name + ": fatal fault, FAULT_CAUSE " + num(cause));
        c.expect(now_rollbacks == rollbacks + 1, name + ": CNT_ROLLBACK rose by " + num(now_rollbacks - rollbacks));
        c.expect(now_torn == torn + 1, name + ": CNT_TORN rose by " + num(now_torn - torn));
        const uint32_t wanted = FLM_IRQ_RECOVERABLE | FLM_IRQ_RB_DONE | FLM_IRQ_TORN;
        c.expect((irq & wanted) == wanted && !(irq & FLM_IRQ_FATAL), name + ": IRQ_STATUS " + hex(irq));
      } else {
        c.expect(cause == FLM_CAUSE_CAN_FAILSILENT,
                 name + ": FAULT_CAUSE " + num(cause) + ", expected CAUSE_CAN_FAILSILENT");
        c.expect(now_rollbacks == rollbacks && now_torn == torn,
                 name + ": CNT_ROLLBACK rose by " + num(now_rollbacks - rollbacks) + " and CNT_TORN by " +
                     num(now_torn - torn));
        c.expect((irq & FLM_IRQ_FATAL) && !(irq & (FLM_IRQ_RECOVERABLE | FLM_IRQ_TORN)),
                 name + ": IRQ_STATUS " + hex(irq));
      }
      std::printf("  %s: snap_ack %" PRIu64 ", D %" PRIu64 ", FAULT_CAUSE %u, CNT_MISMATCH +%u, CNT_ROLLBACK +%u\n",
                  name.c_str(), ack, d, cause, now_mismatches - mismatches, now_rollbacks - rollbacks);

      // the next self-tested checkpoint, with the channel Armed again, commits
      // without an event
      if (rollback) {
        if (!c.expect(wait_ready(h, ch, 0, FTTI_CYCLES + 60 * slowest), name + ": channel not Armed again")) break;
        const size_t before = h.commits.size();
        const uint64_t from = h.cycle();
        h.write_reg(reg::CKPT_REQ, 1);
        c.expect(h.run_until(20000, [&] { return h.commits.size() > before; }), name + ": no commit after the rollback");
        h.run(20);
        c.expect(h.err_edges_from(from).empty(), name + ": err_o moved in the checkpoint after the rollback");
        c.expect((h.read_reg(reg::CNT_ROLLBACK) & 0xffff) == now_rollbacks,
                 name + ": the checkpoint after the rollback rolled back");
      }
      cases++;
    }
  }
  c.expect(cases == 2 * CAN_CHANNELS, "only " + num(uint64_t(cases)) + " of " + num(2 * CAN_CHANNELS) + " cases ran");
  c.expect(mid_frame > 0, "stimulus: no case in mid-frame");
  c.take(h.errors);
  result.detail = num(uint64_t(cases)) + " cases, " + num(uint64_t(mid_frame)) + " in mid-frame (D at " + placed + ")";
  return result;
}

CanResult can_after_reset(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  CanBench bench(h);
  SeedDraw draw(options.seed, 41);
  const uint64_t bit = CAN_RESET_BIT_CLOCKS;
  constexpr int ATTEMPT_BITS = 1 + FLAG_BITS;

  // Both copies of every channel start a frame within a bit of the end of their bus
  // integration, the earliest a copy may send after its reset, at the reset bit
  // timing. The attempt is an SOF and an error flag, as from a copy that saw a bit
  // error on its SOF, and the copies try again after the delimiter and intermission.
  // The bus is recessive from R0, so the first bus idle comes 10 to 11 bit times
  // after R0, TXD stays recessive up to then and the retry goes out whole.
  int frames = 0;
  for (int round = 0; round < 2; round++) {
    const std::string when = round == 0 ? "power-up reset" : "second reset";
    bench.clear_scripts();
    const uint64_t asserted = h.cycle();
    reset_block(h, int(draw.pick(8, 24)));
    h.restart_program();
    h.mode = MODE_FAIL_SILENT;
    const uint64_t r0 = h.cycle() + 2;
    const size_t edges = h.err_edges.size();

    std::array<FrameSpec, CAN_CHANNELS> sent;
    std::array<Frame, CAN_CHANNELS> frame;
    std::array<uint64_t, CAN_CHANNELS> retry{};
    std::array<size_t, CAN_CHANNELS> received{};
    uint64_t end = 0;
    for (int ch = 0; ch < CAN_CHANNELS; ch++) {
      FrameSpec spec{uint32_t(0x100 + 0x41 * ch + round), false, false, 4, {0x5a, uint8_t(ch), 0xc3, uint8_t(round)}};
      spec.id = uint32_t(draw.value(spec.id, 0, MAX_BASE_ID));
      spec.dlc = int(draw.value(uint64_t(spec.dlc), 1, 8));
      spec.data = draw.bytes(size_t(spec.dlc), spec.data);
      sent[ch] = spec;
      frame[ch] = build_frame(spec);
      const uint64_t attempt = r0 + 1 + IDLE_BITS * bit + draw.pick(uint64_t(ch) * 7, bit);
      bench.send(ch, std::vector<int>(ATTEMPT_BITS, 0), attempt, bit, -1, false, ATTEMPT_BITS - 1);
      retry[ch] = attempt + (ATTEMPT_BITS + DELIMITER_BITS + 3) * bit;
      bench.send(ch, frame[ch].bits, retry[ch], bit, -1, false, frame[ch].bits.size() - 1);
      received[ch] = h.can_node[ch].received.size();
      end = std::max(end, retry[ch] + (frame[ch].bits.size() + 4) * bit);
    }
    h.run(end - h.cycle());
    bench.clear_scripts();

    const uint64_t armed_first = r0 + 11 * bit + 1;
    for (int ch = 0; ch < CAN_CHANNELS; ch++) {
      const std::string name = when + ", ch" + num(uint64_t(ch));
      uint64_t dominant = 0, first = 0;
      for (uint64_t t = asserted; t < armed_first; t++) {
        if (!bench.txd(ch, t) && !first) first = t;
        dominant += !bench.txd(ch, t);
      }
      c.expect(dominant == 0, name + ": TXD dominant in " + num(dominant) + " cycles while Held, first " + num(first));
      check_passed(c, bench, ch, armed_first, h.cycle() - 1, name);
      const size_t got = h.can_node[ch].received.size() - received[ch];
      c.expect(got == 1, name + ": the bus carried " + num(got) + " frames, expected the retry alone");
      if (got == 1) {
        const CanFrame& seen = h.can_node[ch].received.back();
        c.expect(seen.id == sent[ch].id && seen.data == sent[ch].data,
                 name + ": the bus carried id " + hex(seen.id) + " with " + num(seen.data.size()) +
                     " bytes, expected the retry, id " + hex(sent[ch].id));
      }
      uint64_t pulses = 0;
      for (uint64_t t = r0; t < h.cycle(); t++) pulses += bench.restart(ch, t);
      c.expect(pulses == 0, name + ": " + num(pulses) + " restart pulses after reset");
      frames += int(got);
    }
    c.expect(h.err_edges.size() == edges, when + ": err_o moved " + num(h.err_edges.size() - edges) + " times");
    c.expect(!h.rst_req(), when + ": reset request raised");
    c.expect((h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK) == FLM_CAUSE_NONE, when + ": FAULT_CAUSE set");
    c.expect((h.read_reg(reg::CNT_MISMATCH) & 0xffff) == 0, when + ": CNT_MISMATCH not 0");
    c.expect(!(h.read_reg(reg::IRQ_STATUS) & FLM_IRQ_CAN), when + ": IRQ_CAN raised");
    const uint32_t armed = (h.read_reg(reg::STATUS) & FLM_STATUS_CAN_ARMED_MASK) >> FLM_STATUS_CAN_ARMED_SHIFT;
    c.expect(armed == 0xf, when + ": Armed channels " + hex(armed) + ", expected f");
  }
  c.expect(h.txd_violations == 0, "the harness saw " + num(uint64_t(h.txd_violations)) + " TXD violations");
  c.take(h.errors);
  result.detail = num(uint64_t(frames)) + " frames after two resets";
  return result;
}

// ACK RESYNCHRONIZATION
namespace {

// TX and TXD of every channel in every cycle, for the transmit delay
class PinTrace {
 public:
  explicit PinTrace(Harness& h) : h_(h), previous_(h.cycle_hook) {
    h_.cycle_hook = [this](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
      if (previous_) previous_(cycle, in, out);
      if (trace_.size() <= cycle) trace_.resize(cycle + 1);
      trace_[cycle] = {uint8_t(in.main_can_tx & 0xf), uint8_t(in.chk_can_tx & 0xf), uint8_t(out.can_txd & 0xf)};
    };
  }
  ~PinTrace() { h_.cycle_hook = previous_; }
  PinTrace(const PinTrace&) = delete;
  PinTrace& operator=(const PinTrace&) = delete;

  int main_tx(int c, uint64_t t) const { return t < trace_.size() ? (trace_[t][0] >> c) & 1 : 1; }
  int chk_tx(int c, uint64_t t) const { return t < trace_.size() ? (trace_[t][1] >> c) & 1 : 1; }
  int txd(int c, uint64_t t) const { return t < trace_.size() ? (trace_[t][2] >> c) & 1 : 1; }

  // Every main TX edge from first up to the disagreement in d, on which the
  // checker agrees STAGGER cycles later, and the clocks until TXD follows
  struct Delay {
    uint64_t edges = 0;
    int min = 1 << 30, max = -1;
  };
  void delays(int c, uint64_t first, uint64_t d, Delay& delay) const {
    for (uint64_t e = first; e + STAGGER < d; e++) {
      if (main_tx(c, e) == main_tx(c, e - 1) || chk_tx(c, e + STAGGER) != main_tx(c, e)) continue;
      int clocks = 99;
      for (int k = 0; k <= 4; k++)
        if (txd(c, e + k) == main_tx(c, e) && txd(c, e + k - 1) != main_tx(c, e)) {
          clocks = k;
          break;
        }
      delay.edges++;
      delay.min = std::min(delay.min, clocks);
      delay.max = std::max(delay.max, clocks);
    }
  }

 private:
  Harness& h_;
  std::function<void(uint64_t, const BlockIn&, const BlockOut&)> previous_;
  std::vector<std::array<uint8_t, 3>> trace_;
};

// Clocks by which an ACK edge at offset from the first clock of the ACK slot moves
// a transmitter's grid, from the phase error in quanta (the specification's Bit
// timing): none in the synchronization segment, a bit from the next clock within
// the jump width, and the jump width beyond it.
int ack_shift(int offset, int bit, int quantum, int jump) {
  const int phase = offset >= 0 ? offset : bit + offset;
  const int error = offset >= 0 ? phase / quantum : phase / quantum - bit / quantum;
  if (error == 0) return 0;
  if (std::abs(error) <= jump) return offset + 1;
  return error > 0 ? jump * quantum : -jump * quantum;
}

Timing ack_timing(int kbit) {
  // one quantum of jump width at 1 Mbit/s, two at 500 kbit/s and three at 125 kbit/s
  if (kbit == 125) return {39, 6, 3, 3, 2};
  if (kbit == 500) return {9, 6, 3, 3, 1};
  return {4, 6, 3, 3, 0};
}

}  // namespace

CanResult can_ack_resync(const HarnessOptions& options, int kbit) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  PinTrace trace(h);
  const Timing timing = ack_timing(kbit);
  const uint64_t bit = timing.clocks();
  const std::string rate = num(uint64_t(kbit)) + " kbit/s";

  reset_block(h);
  h.configure_windows();
  h.write_reg(reg::RB_LIMIT, 0);
  h.write_reg(reg::CKPT_TIMER, 2500);
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    h.write_reg(reg::CAN_BT0 + 4 * ch, timing.reg());
    h.set_can_bit_clocks(ch, int(bit));
    h.main_can[ch].set_sjw(timing.sjw + 1);
    h.chk_can[ch].set_sjw(timing.sjw + 1);
  }
  c.expect(h.set_mode(MODE_ROLLBACK), "rollback mode entered");
  h.fault_window = true;

  SeedDraw draw(options.seed, 31);
  CanFrame frame{uint32_t(draw.value(0x2a5, 0, MAX_BASE_ID)), {uint8_t(draw.value(0x5c, 0, 255))}};
  int ack_slot = 0;
  const size_t frame_bits = can_frame_bits(frame, &ack_slot).size();

  // Positions after the ACK slot, each after a late and an early ACK one quantum
  // beyond the jump width, which moves the copies' grid by exactly the jump width. A
  // short dominant pulse of one copy in the last intermission bit is then followed by
  // the copies' next SOF, an agreed edge, after an ACK within the jump width, which
  // starts a bit in the clock after the edge. Other seeds draw every ACK offset.
  struct AckCase {
    std::string position;
    size_t bit;
    int offset;   // ACK edge on the copies' RX, from the first clock of their ACK slot
    bool glitch;  // a short dominant pulse of one copy, then the next frame's SOF
    int early = 0;  // the copies end the pulse's bit this many clocks before the count
  };
  const int quantum = int(timing.quantum()), jump = timing.sjw + 1;
  const int beyond = (jump + 1) * quantum, within = jump * quantum;
  std::vector<AckCase> cases;
  for (int late = 1; late >= 0; late--) {
    const int offset = late ? beyond : -beyond;
    cases.push_back({"ACK delimiter", size_t(ack_slot) + 1, offset, false});
    for (int i = 0; i < 7; i++) cases.push_back({"EOF bit " + num(uint64_t(i)), size_t(ack_slot) + 2 + i, offset, false});
    for (int i = 0; i < CAN_INTERMISSION_BITS; i++)
      cases.push_back({"intermission bit " + num(uint64_t(i)), frame_bits + i, offset, false});
    cases.push_back({"pulse in intermission bit 2, then SOF", frame_bits + 2, late ? within : -within, true});
  }
  for (AckCase& ac : cases) ac.offset = int(int64_t(draw.value(uint64_t(ac.offset + beyond), 0, 2 * beyond))) - beyond;
  // The copies' SOF, an agreed edge, comes one clock and the jump width before the
  // count, as after a resynchronization that the channel did not see.
  cases.push_back({"pulse in intermission bit 2, then SOF 1 clock early", frame_bits + 2, beyond, true, 1});
  cases.push_back({"pulse in intermission bit 2, then SOF " + num(uint64_t(jump * quantum)) + " clocks early",
                   frame_bits + 2, beyond, true, jump * quantum});

  // Four cases at a time, one on each channel. The frames start 3,000 cycles apart, so
  // that no disagreement falls into the rollback of the one before.
  std::array<uint64_t, CAN_CHANNELS> last_d{};
  PinTrace::Delay delay;
  int64_t offset_min = 1 << 30, offset_max = -(1 << 30);
  int measured = 0;
  for (size_t first = 0; first < cases.size(); first += CAN_CHANNELS) {
    const size_t count = std::min<size_t>(CAN_CHANNELS, cases.size() - first);
    std::array<std::string, CAN_CHANNELS> names;
    std::array<bool, CAN_CHANNELS> flip_main{};
    std::array<size_t, CAN_CHANNELS> disagreements{}, flags{};
    std::array<uint64_t, CAN_CHANNELS> d{}, grid{}, sof{};
    std::array<int, CAN_CHANNELS> shift_main{}, shift_checker{};
    bool ready = true;
    for (size_t i = 0; i < count; i++) {
      const int ch = int(i);
      const AckCase& ac = cases[first + i];
      flip_main[i] = draw.value((first + i) % 2, 0, 1) == 1;
      names[i] = rate + " " + ac.position + ", ACK at " + std::to_string(ac.offset) + " clocks, " +
                 (flip_main[i] ? "main" : "checker") + " copy, ch" + num(uint64_t(ch));
      const uint64_t not_before = last_d[ch] ? last_d[ch] + FTTI_CYCLES + 64 : 0;
      ready &= c.expect(wait_ready(h, ch, not_before, FTTI_CYCLES + 60 * bit + 20000), names[i] + ": channel not Armed");
    }
    if (!ready) break;
    for (size_t i = 0; i < count; i++) {
      const int ch = int(i);
      const AckCase& ac = cases[first + i];
      CanCopy& main = h.main_can[ch];
      CanCopy& checker = h.chk_can[ch];
      CanCopy& upset = flip_main[i] ? main : checker;
      h.can_node[ch].ack_offset = ac.offset;
      disagreements[i] = h.disagree_cycles[ch].size();
      flags[i] = h.flag_starts[ch].size();
      const uint64_t start = h.cycle() + 10 + 3000 * uint64_t(ch);
      main.queue(frame, start);
      checker.queue(frame, start + STAGGER);
      if (ac.glitch) {
        // a quarter bit of dominant TX from the middle of the bit, then the next frame
        main.back_to_back = checker.back_to_back = true;
        main.queue(frame, start);
        checker.queue(frame, start + STAGGER);
        upset.glitch_in_bit(ac.bit, int(bit / 2), int(bit / 4));
        if (ac.early) {
          main.shorten_bit(ac.bit, ac.early);
          checker.shorten_bit(ac.bit, ac.early);
        }
      } else {
        upset.flip_bit(ac.bit);
      }
    }

    // the copies' grid at each disagreement
    const uint64_t limit = h.cycle() + (frame_bits + 24) * bit + 3000 * CAN_CHANNELS;
    size_t seen = 0;
    while (seen < count && h.cycle() < limit) {
      h.run(1);
      for (size_t i = 0; i < count; i++) {
        const int ch = int(i);
        if (d[i] || h.disagree_cycles[ch].size() <= disagreements[i]) continue;
        d[i] = h.disagree_cycles[ch][disagreements[i]];
        grid[i] = h.main_can[ch].frame_start + STAGGER;
        sof[i] = h.main_can[ch].bit_starts.empty() ? 0 : h.main_can[ch].bit_starts[0];
        for (const CanCopy::Resync& r : h.main_can[ch].resyncs)
          if (int(r.bit) + 1 >= ack_slot && int(r.bit) <= ack_slot) shift_main[i] += r.shift;
        for (const CanCopy::Resync& r : h.chk_can[ch].resyncs)
          if (int(r.bit) + 1 >= ack_slot && int(r.bit) <= ack_slot) shift_checker[i] += r.shift;
        last_d[ch] = d[i];
        seen++;
      }
    }
    h.run((FLAG_BITS + 2) * bit);

    for (size_t i = 0; i < count; i++) {
      const int ch = int(i);
      const AckCase& ac = cases[first + i];
      const std::string& name = names[i];
      CanCopy& main = h.main_can[ch];
      CanCopy& checker = h.chk_can[ch];
      main.back_to_back = checker.back_to_back = false;
      if (!c.expect(d[i] != 0, name + ": no disagreement at the guardian")) continue;
      const uint64_t boundary = grid[i] + ((d[i] - grid[i]) / bit + 1) * bit;
      const int expected_shift = ack_shift(ac.offset, int(bit), quantum, jump);
      c.expect(shift_main[i] == expected_shift && shift_checker[i] == expected_shift,
               name + ": the ACK moved the copies' grid by " + std::to_string(shift_main[i]) + " and " +
                   std::to_string(shift_checker[i]) + " clocks, expected " + std::to_string(expected_shift));
      if (!ac.glitch)
        c.expect(d[i] == grid[i] + ac.bit * bit, name + ": disagreement in " + num(d[i]) + ", expected the bit start " +
                                                     num(grid[i] + ac.bit * bit));
      if (!c.expect(h.flag_starts[ch].size() > flags[i], name + ": no error flag on TXD")) continue;
      const uint64_t flag = h.flag_starts[ch][flags[i]];
      const int64_t offset = int64_t(flag) - int64_t(boundary);
      offset_min = std::min(offset_min, offset);
      offset_max = std::max(offset_max, offset);
      measured++;
      PinTrace::Delay one;
      trace.delays(ch, sof[i], d[i], one);
      delay.edges += one.edges;
      delay.min = std::min(delay.min, one.min);
      delay.max = std::max(delay.max, one.max);
      std::printf("  %s: D+%" PRIu64 " to the copies' boundary, flag offset %+" PRId64 ", grid moved %+d, TX delay %d to %d over %" PRIu64 " edges\n",
                  name.c_str(), boundary - d[i], offset, shift_main[i], one.min, one.max, one.edges);
      c.expect(offset == 0, name + ": flag " + std::to_string(offset) + " clocks from the copies' bit boundary");
      c.expect(one.min == STAGGER && one.max == STAGGER, name + ": transmit delay " + std::to_string(one.min) + " to " +
                                                            std::to_string(one.max) + " clocks");
    }
  }
  for (int ch = 0; ch < CAN_CHANNELS; ch++) h.can_node[ch].ack_offset = CAN_LOOP_CLOCKS;
  std::printf("guardian flag after the ACK at %s: offsets %+" PRId64 " to %+" PRId64 " over %d cases, transmit delay %d to %d clocks over %" PRIu64 " edges\n",
              rate.c_str(), offset_min, offset_max, measured, delay.min, delay.max, delay.edges);
  c.expect(measured == int(cases.size()), num(uint64_t(measured)) + " of " + num(cases.size()) + " cases measured");
  c.expect(h.txd_violations == 0, "the harness saw " + num(uint64_t(h.txd_violations)) + " TXD violations");
  c.expect(!h.rst_req(), "reset request raised");
  c.take(h.errors);
  result.detail = num(uint64_t(measured)) + " cases, flag offsets " + std::to_string(offset_min) + " to " +
                  std::to_string(offset_max) + ", delay " + std::to_string(delay.min) + " to " + std::to_string(delay.max);
  return result;
}
