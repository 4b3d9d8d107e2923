#include "tests_canfd_cases.h"

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <random>
#include <utility>

#include "canfd.h"
#include "check.h"
#include "flm_regs.h"

namespace {

using Check = ResultCheck<CanResult&>;

constexpr uint64_t FTTI_CYCLES = 16384;  // reset value of FTTI
constexpr int FLAG_BITS = 6;
constexpr int DELIMITER_BITS = 8;
constexpr int IDLE_BITS = 11;

// CAN_DBTc and the release of the register map with it
constexpr uint32_t REG_CAN_DBT0 = 0x0A0;
constexpr uint32_t TIMING_RESET = 0x00033604;
constexpr uint32_t TIMING_FIELDS = 0x003FFFFF;
constexpr uint32_t ID_WITH_FD = 0x464C4D12;

// TRANSCEIVER LOOP
// The CAN FD tests' loop of 14 clocks from can_txd_o to can_rxd_i, split in two halves
// by the bus model. Another node drives the bus between them. The delayed RX adds the
// two-flop synchronizer and STAGGER.
constexpr int LOOP_DELAY = 14;
constexpr uint64_t TXD_TO_BUS = LOOP_DELAY / 2;
constexpr uint64_t BUS_TO_RX = LOOP_DELAY - LOOP_DELAY / 2 + 2 + STAGGER;
constexpr uint64_t LOOP_TOTAL = TXD_TO_BUS + BUS_TO_RX;

// BIT TIMING
struct Timing {
  int brp, prop, phase1, phase2, sjw;
  uint64_t quantum() const { return uint64_t(brp) + 1; }
  uint64_t clocks() const { return quantum() * uint64_t(4 + prop + phase1 + phase2); }
  // from the first clock of a bit up to and including the sample point
  uint64_t sample() const { return quantum() * uint64_t(3 + prop + phase1); }
  uint64_t phase2_clocks() const { return quantum() * uint64_t(phase2 + 1); }
  uint32_t reg() const {
    return uint32_t(sjw) << FLM_CAN_BT_SJW_SHIFT | uint32_t(phase2) << FLM_CAN_BT_PHASE2_SHIFT |
           uint32_t(phase1) << FLM_CAN_BT_PHASE1_SHIFT | uint32_t(prop) << FLM_CAN_BT_PROP_SHIFT |
           uint32_t(brp) << FLM_CAN_BT_BRP_SHIFT;
  }
};

struct RatePair {
  const char* name;
  Timing nominal, data;
};

const RatePair RATE_500K_2M = {"500 kbit/s and 2 Mbit/s", {9, 6, 3, 3, 0}, {1, 9, 4, 3, 3}};
const RatePair RATE_1M_5M = {"1 Mbit/s and 5 Mbit/s", {4, 6, 3, 3, 0}, {0, 6, 3, 3, 3}};
const RatePair RATE_1M_8M = {"1 Mbit/s and 8 Mbit/s", {4, 6, 3, 3, 0}, {0, 2, 2, 2, 1}};
// both sets at their reset value
const RatePair RATE_RESET = {"1 Mbit/s in both sets", {4, 6, 3, 3, 0}, {4, 6, 3, 3, 0}};

// FRAMES
// ISO 11898-1:2015 frame formats. The CRC of an FD frame covers the dynamically
// stuffed bits and the stuff count, and its value only decides the fixed stuff bits.
enum BitKind : uint8_t { NOMINAL_BIT, BRS_BIT, DATA_BIT, CRC_DELIMITER_BIT };

struct FrameSpec {
  uint32_t id = 0;
  bool extended = false;
  bool fd = true;
  bool brs = true;
  bool esi = false;
  bool remote = false;
  int dlc = 0;
  std::vector<uint8_t> data;
};

struct FrameLayout {
  std::vector<int> bits;  // SOF to the last EOF bit
  std::vector<BitKind> kind;
  std::vector<int> arbitration;  // identifier, SRR, IDE and RTR or RRS, stuff bits excluded
  std::vector<int> dlc_bits, dynamic_stuff, fixed_stuff, stuff_count, data_bits;
  int brs = -1, esi = -1, crc_first = -1, crc_last = -1;
  int crc_delimiter = -1, ack_slot = -1, ack_delimiter = -1, eof_first = -1, eof_last = -1;

  uint64_t length(size_t k, const RatePair& rate) const {
    switch (kind[k]) {
      case BRS_BIT: return rate.nominal.sample() + rate.data.phase2_clocks();
      case DATA_BIT: return rate.data.clocks();
      case CRC_DELIMITER_BIT: return rate.data.sample() + rate.nominal.phase2_clocks();
      default: return rate.nominal.clocks();
    }
  }
  // start of every bit from the start of SOF, and the end of the last bit
  std::vector<uint64_t> offsets(const RatePair& rate) const {
    std::vector<uint64_t> at(bits.size() + 1, 0);
    for (size_t k = 0; k < bits.size(); k++) at[k + 1] = at[k] + length(k, rate);
    return at;
  }
  // dynamic stuff bits sent at the data bit rate
  std::vector<int> data_phase_stuff() const {
    std::vector<int> out;
    for (int k : dynamic_stuff)
      if (kind[k] == DATA_BIT) out.push_back(k);
    return out;
  }
};

int fd_bytes(int dlc) {
  static const int table[16] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 20, 24, 32, 48, 64};
  return table[dlc & 15];
}

uint32_t frame_crc(const std::vector<int>& bits, int width, uint32_t poly, uint32_t init) {
  const uint32_t mask = (1u << width) - 1;
  uint32_t crc = init;
  for (int bit : bits) {
    bool feedback = (bit ^ (crc >> (width - 1))) & 1;
    crc = (crc << 1) & mask;
    if (feedback) crc ^= poly;
  }
  return crc;
}

FrameLayout build_frame(const FrameSpec& spec) {
  enum Tag { T_SOF, T_ARB, T_CONTROL, T_BRS, T_ESI, T_DLC, T_DATA, T_CRC };
  std::vector<int> raw, tag;
  auto put = [&](uint32_t value, int width, Tag t) {
    for (int i = width - 1; i >= 0; i--) {
      raw.push_back(int((value >> i) & 1));
      tag.push_back(t);
    }
  };

  // arbitration and control fields
  put(0, 1, T_SOF);
  const uint32_t rtr = spec.fd ? 0 : spec.remote;
  if (spec.extended) {
    put(spec.id >> 18, 11, T_ARB);
    put(1, 1, T_ARB);  // SRR
    put(1, 1, T_ARB);  // IDE
    put(spec.id & 0x3ffff, 18, T_ARB);
    put(rtr, 1, T_ARB);
    put(spec.fd, 1, T_CONTROL);  // FDF, r1 of a classical frame
    put(0, 1, T_CONTROL);        // res or r0
  } else {
    put(spec.id & 0x7ff, 11, T_ARB);
    put(rtr, 1, T_ARB);
    put(0, 1, T_CONTROL);        // IDE
    put(spec.fd, 1, T_CONTROL);  // FDF, r0 of a classical frame
    if (spec.fd) put(0, 1, T_CONTROL);
  }
  if (spec.fd) {
    put(spec.brs, 1, T_BRS);
    put(spec.esi, 1, T_ESI);
  }
  put(uint32_t(spec.dlc), 4, T_DLC);
  const int bytes = spec.fd ? fd_bytes(spec.dlc) : (spec.remote ? 0 : std::min(spec.dlc, 8));
  for (int i = 0; i < bytes; i++) put(i < int(spec.data.size()) ? spec.data[i] : 0, 8, T_DATA);
  if (!spec.fd) put(frame_crc(raw, 15, 0x4599, 0), 15, T_CRC);

  // dynamic stuffing
  FrameLayout f;
  std::vector<int> tags;
  int run = 0, value = -1;
  for (size_t i = 0; i < raw.size(); i++) {
    const int at = int(f.bits.size());
    f.bits.push_back(raw[i]);
    tags.push_back(tag[i]);
    switch (tag[i]) {
      case T_ARB: f.arbitration.push_back(at); break;
      case T_BRS: f.brs = at; break;
      case T_ESI: f.esi = at; break;
      case T_DLC: f.dlc_bits.push_back(at); break;
      case T_DATA: f.data_bits.push_back(at); break;
      case T_CRC:
        if (f.crc_first < 0) f.crc_first = at;
        f.crc_last = at;
        break;
      default: break;
    }
    run = raw[i] == value ? run + 1 : 1;
    value = raw[i];
    // In an FD frame the first fixed stuff bit takes the place of a dynamic one
    // after the last bit.
    if (run == 5 && !(spec.fd && i + 1 == raw.size())) {
      f.dynamic_stuff.push_back(int(f.bits.size()));
      value = !value;
      f.bits.push_back(value);
      tags.push_back(tag[i]);
      run = 1;
    }
  }

  // stuff count and CRC of an FD frame, with fixed stuff bits
  if (spec.fd) {
    const int count = int(f.dynamic_stuff.size()) % 8;
    const int gray = count ^ (count >> 1);
    std::vector<int> tail = {(gray >> 2) & 1, (gray >> 1) & 1, gray & 1};
    tail.push_back((tail[0] + tail[1] + tail[2]) & 1);
    std::vector<int> covered = f.bits;
    covered.insert(covered.end(), tail.begin(), tail.end());
    const int width = bytes > 16 ? 21 : 17;
    const uint32_t poly = width == 17 ? 0x1685B : 0x102899;
    const uint32_t crc = frame_crc(covered, width, poly, 1u << (width - 1));
    for (int i = width - 1; i >= 0; i--) tail.push_back(int((crc >> i) & 1));

    f.fixed_stuff.push_back(int(f.bits.size()));
    f.bits.push_back(!f.bits.back());
    for (size_t i = 0; i < tail.size(); i++) {
      const int at = int(f.bits.size());
      f.bits.push_back(tail[i]);
      if (i < 4) f.stuff_count.push_back(at);
      if (i == 4) f.crc_first = at;
      f.crc_last = at;
      if ((i + 1) % 4 == 0 && i + 1 < tail.size()) {
        f.fixed_stuff.push_back(int(f.bits.size()));
        f.bits.push_back(!tail[i]);
      }
    }
  }

  // fixed-form tail, recessive from the transmitter
  f.crc_delimiter = int(f.bits.size());
  f.ack_slot = f.crc_delimiter + 1;
  f.ack_delimiter = f.crc_delimiter + 2;
  f.eof_first = f.crc_delimiter + 3;
  f.eof_last = f.eof_first + 6;
  f.bits.resize(f.eof_last + 1, 1);

  f.kind.assign(f.bits.size(), NOMINAL_BIT);
  if (spec.fd && spec.brs) {
    f.kind[f.brs] = BRS_BIT;
    for (int k = f.brs + 1; k <= f.crc_last; k++) f.kind[k] = DATA_BIT;
    f.kind[f.crc_delimiter] = CRC_DELIMITER_BIT;
  }
  return f;
}

// A random FD frame with BRS, at least one dynamic stuff bit in its data phase
FrameLayout random_frame(std::mt19937_64& rng, int min_dlc, int max_dlc, bool extended, FrameSpec* used = nullptr) {
  for (;;) {
    FrameSpec spec;
    spec.extended = extended;
    spec.id = uint32_t(rng()) & (extended ? 0x1fffffffu : 0x7ffu);
    spec.dlc = min_dlc + int(rng() % uint64_t(max_dlc - min_dlc + 1));
    spec.esi = rng() & 1;
    for (int i = 0; i < fd_bytes(spec.dlc); i++) {
      // a few runs of equal bits, so that the data phase has dynamic stuff bits
      uint64_t r = rng();
      spec.data.push_back(r % 5 == 0 ? 0x00 : r % 5 == 1 ? 0xff : uint8_t(r >> 8));
    }
    FrameLayout f = build_frame(spec);
    if (f.data_phase_stuff().empty()) continue;
    if (used) *used = spec;
    return f;
  }
}

template <typename T>
const T& pick(std::mt19937_64& rng, const std::vector<T>& from) {
  return from[rng() % from.size()];
}

// WAVEFORMS
// A copy's TX as a list of (offset from its start, level from there on); recessive
// before the first entry.
using Wave = std::vector<std::pair<uint64_t, int>>;

// The frame's bits up to and including bit last, with bit flip inverted, then recessive
Wave frame_wave(const FrameLayout& f, const std::vector<uint64_t>& offsets, int last, int flip = -1) {
  Wave wave;
  for (int k = 0; k <= last && k < int(f.bits.size()); k++) wave.push_back({offsets[k], f.bits[k] ^ int(k == flip)});
  wave.push_back({offsets[std::min<size_t>(size_t(last) + 1, f.bits.size())], 1});
  return wave;
}

// COPIES, OTHER NODES AND PIN TRACE
class PortBench {
 public:
  explicit PortBench(Harness& h)
      : h_(h),
        previous_port_(h.port_hook),
        previous_cycle_(h.cycle_hook),
        previous_rxd_(h.rxd_hook),
        buses_(CAN_CHANNELS, FdBus(LOOP_DELAY)) {
    h_.port_hook = [this](bool main, BitVec& axi, BitVec& tcm, BitVec& retire, BitVec& stat, BitVec& can) {
      if (previous_port_) previous_port_(main, axi, tcm, retire, stat, can);
      drive(main, can);
    };
    h_.cycle_hook = [this](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
      if (previous_cycle_) previous_cycle_(cycle, in, out);
      record(cycle, in, out);
    };
    h_.rxd_hook = [this](uint32_t) {
      uint32_t value = 0;
      for (int c = 0; c < CAN_CHANNELS; c++) value |= uint32_t(buses_[c].rxd()) << c;
      return value;
    };
  }
  ~PortBench() {
    h_.port_hook = previous_port_;
    h_.cycle_hook = previous_cycle_;
    h_.rxd_hook = previous_rxd_;
  }
  PortBench(const PortBench&) = delete;
  PortBench& operator=(const PortBench&) = delete;

  struct Script {
    int channel = 0;
    bool main = true;
    uint64_t start = 0;
    Wave wave;
    uint64_t stop = ~0ull;
    int tx(uint64_t cycle) const {
      if (cycle < start || cycle >= stop || wave.empty()) return 1;
      const uint64_t offset = cycle - start;
      auto it = std::upper_bound(wave.begin(), wave.end(), std::make_pair(offset, 2));
      return it == wave.begin() ? 1 : std::prev(it)->second;
    }
  };

  // The main copy sends wave from start and the checker copy sends checker_wave,
  // or the same wave, STAGGER cycles later
  void send(int channel, const Wave& wave, uint64_t start, const Wave* checker_wave = nullptr) {
    send_one(channel, true, wave, start);
    send_one(channel, false, checker_wave ? *checker_wave : wave, start + STAGGER);
  }
  void send_one(int channel, bool main, const Wave& wave, uint64_t start) {
    Script s;
    s.channel = channel;
    s.main = main;
    s.start = start;
    s.wave = wave;
    scripts_.push_back(s);
  }
  void clear_scripts() { scripts_.clear(); }
  // Both copies of a channel go recessive when the channel's flag starts in cycle at,
  // as copies that see the flag do
  void stop_at_flag(int channel, uint64_t at) {
    for (Script& s : scripts_)
      if (s.channel == channel) s.stop = std::min(s.stop, s.main ? at - STAGGER : at);
  }

  // Another node's TX on a channel's bus (1 recessive). It goes recessive for good
  // in the cycle after TXD is dominant at or after quiet_from, as a node that has
  // seen the guardian's flag.
  std::array<std::function<int(uint64_t)>, CAN_CHANNELS> other;
  std::array<uint64_t, CAN_CHANNELS> quiet_from{};
  // The checker TX of a channel is inverted in the cycles from first up to last
  struct Window {
    uint64_t first = 1, last = 0;
  };
  std::array<Window, CAN_CHANNELS> invert{};
  std::function<void(uint64_t)> on_snap_ack;

  struct Sample {
    uint8_t txd = 0xf, main_tx = 0xf, chk_tx = 0xf, main_restart = 0, chk_restart = 0, chk_rx = 0xf, bus = 0xf;
    uint8_t main_reset = 0, chk_reset = 0;
    bool err = false, rst_req = false, rst_n = false;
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
  int bus(int c, uint64_t t) const { return (at(t).bus >> c) & 1; }

  // access phases of APB writes, with their address
  std::vector<std::pair<uint64_t, uint64_t>> apb_writes;

 private:
  void drive(bool main, BitVec& can) {
    const uint64_t now = h_.cycle();
    const uint32_t held = h_.can_held(main);
    for (const Script& s : scripts_)
      if (s.main == main && !s.tx(now) && !((held >> s.channel) & 1)) can.w[0] &= ~(1u << s.channel);
    for (int c = 0; c < CAN_CHANNELS && !main; c++)
      if (now >= invert[c].first && now <= invert[c].last) {
        can.w[0] ^= 1u << c;
        h_.can_upset[1] |= 1u << c;
      }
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
    s.rst_n = in.rst_n;
    if (in.apb.psel && in.apb.penable && in.apb.pwrite) apb_writes.push_back({cycle, in.apb.paddr});

    // bus and other nodes
    for (int c = 0; c < CAN_CHANNELS; c++) {
      const int node = other[c] && !quiet_[c] ? other[c](cycle) : 1;
      buses_[c].clock((out.can_txd >> c) & 1, node);
      if (!buses_[c].bus()) s.bus &= uint8_t(~(1u << c));
      if (other[c] && quiet_from[c] && cycle >= quiet_from[c] && !((out.can_txd >> c) & 1)) quiet_[c] = true;
    }
    if (in.main_stat.snap_ack && on_snap_ack) on_snap_ack(cycle);
    // a restart or a reset ends a copy's frame from the next cycle
    for (Script& script : scripts_) {
      uint8_t pulse = script.main ? s.main_restart | s.main_reset : s.chk_restart | s.chk_reset;
      if ((pulse >> script.channel) & 1 && cycle >= script.start) script.stop = std::min(script.stop, cycle + 1);
    }
  }

 public:
  void reset_other(int c) {
    other[c] = nullptr;
    quiet_from[c] = 0;
    quiet_[c] = false;
  }

 private:
  Harness& h_;
  std::function<void(bool, BitVec&, BitVec&, BitVec&, BitVec&, BitVec&)> previous_port_;
  std::function<void(uint64_t, const BlockIn&, const BlockOut&)> previous_cycle_;
  std::function<uint32_t(uint32_t)> previous_rxd_;
  std::vector<FdBus> buses_;
  std::vector<Script> scripts_;
  std::vector<Sample> trace_;
  std::array<bool, CAN_CHANNELS> quiet_{};
};

// Another node that sends a frame on the bus from bus cycle start
std::function<int(uint64_t)> node_frame(const FrameLayout& f, const RatePair& rate, uint64_t start, int last) {
  const Wave wave = frame_wave(f, f.offsets(rate), last);
  return [wave, start](uint64_t t) {
    PortBench::Script s;
    s.start = start;
    s.wave = wave;
    return s.tx(t);
  };
}

// STEPS
bool wait_ready(Harness& h, int channel, uint64_t not_before, uint64_t limit) {
  const uint64_t end = h.cycle() + limit;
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

void set_rates(Harness& h, Check& c, int channel, const RatePair& rate) {
  bool refused = h.write_reg(reg::CAN_BT0 + 4 * channel, rate.nominal.reg());
  refused |= h.write_reg(REG_CAN_DBT0 + 4 * channel, rate.data.reg());
  c.expect(!refused, "ch" + num(uint64_t(channel)) + ": CAN_BT or CAN_DBT write refused");
  h.set_can_bit_clocks(channel, int(rate.nominal.clocks()));
}

void setup_registers(Harness& h, Mode mode, Check& c, const std::array<RatePair, CAN_CHANNELS>& rates) {
  h.configure_windows();
  h.write_reg(reg::RB_LIMIT, 0);
  h.write_reg(reg::CKPT_TIMER, 2500);
  for (int ch = 0; ch < CAN_CHANNELS; ch++) set_rates(h, c, ch, rates[ch]);
  if (mode != MODE_FAIL_SILENT) c.expect(h.set_mode(mode), "mode " + num(uint64_t(mode)) + " entered");
  h.fault_window = true;
}

const std::array<RatePair, CAN_CHANNELS> MIXED_RATES = {RATE_1M_8M, RATE_1M_5M, RATE_500K_2M, RATE_1M_8M};

// Out of reset, with the reference model restarted with the halves
void setup(Harness& h, Mode mode, Check& c, const std::array<RatePair, CAN_CHANNELS>& rates = MIXED_RATES) {
  reset_block(h);
  h.restart_program();
  h.mode = MODE_FAIL_SILENT;
  setup_registers(h, mode, c, rates);
}

// first cycle at or after from with rst_req_o set, 0 when none
uint64_t reset_request_from(const PortBench& bench, uint64_t from, uint64_t to) {
  for (uint64_t t = from; t < to; t++)
    if (bench.at(t).rst_req) return t;
  return 0;
}

bool edge_at(const Harness& h, uint64_t cycle) {
  return std::find(h.err_edges.begin(), h.err_edges.end(), cycle) != h.err_edges.end();
}

uint64_t first_disagreement(const PortBench& bench, int ch, uint64_t from, uint64_t to) {
  for (uint64_t t = from; t < to; t++)
    if (bench.disagree(ch, t)) return t;
  return 0;
}

// TXD passes the copies from first to last
void check_passed(Check& c, const PortBench& bench, int ch, uint64_t first, uint64_t last, const std::string& name) {
  uint64_t wrong = 0, at = 0;
  for (uint64_t t = first; t <= last; t++) {
    if (bench.txd(ch, t) != bench.gated(ch, t)) {
      if (!wrong) at = t;
      wrong++;
    }
  }
  c.expect(wrong == 0, name + ": TXD differs from main TX delayed by 2 OR checker TX in " + num(wrong) +
                           " cycles, first " + num(at));
  // the checker copy's RX is the bus through the loop, the synchronizer and STAGGER
  wrong = 0;
  for (uint64_t t = first + BUS_TO_RX; t <= last; t++) {
    if (bench.chk_rx(ch, t) != bench.bus(ch, t - BUS_TO_RX)) {
      if (!wrong) at = t;
      wrong++;
    }
  }
  c.expect(wrong == 0, name + ": chk_can_rx_o differs from the bus " + num(BUS_TO_RX) + " cycles earlier in " +
                           num(wrong) + " cycles, first " + num(at));
}

// FLAG CHECK
// From the disagreement in d on: recessive up to the flag, which starts within
// [first, last], six nominal bit times dominant, then recessive. With a restart,
// one pulse in the second cycle of bus idle (exact only while the bus carries
// nothing but the flag) and the checker's STAGGER cycles later.
struct FlagTimes {
  uint64_t flag = 0, restart = 0;
};

enum Restart { NO_RESTART, RESTART, RESTART_EXACT };

FlagTimes check_flag(Check& c, const PortBench& bench, int ch, const Timing& nominal, uint64_t d, uint64_t first,
                     uint64_t last, uint64_t end, Restart restart, const std::string& name) {
  FlagTimes times;
  const uint64_t bit = nominal.clocks();
  for (uint64_t t = d + 1; t < end && t <= std::max(last, d + bit); t++) {
    if (!bench.txd(ch, t)) {
      times.flag = t;
      break;
    }
  }
  if (!c.expect(times.flag != 0, name + ": no flag after the disagreement in " + num(d))) return times;
  c.expect(times.flag >= first && times.flag <= last,
           name + ": flag starts in D+" + num(times.flag - d) + ", expected " +
               (first == last ? "D+" + num(first - d) : "D+" + num(first - d) + " to D+" + num(last - d)));
  const uint64_t flag_end = times.flag + FLAG_BITS * bit;
  uint64_t recessive = 0;
  for (uint64_t t = times.flag; t < flag_end && t < end; t++) recessive += bench.txd(ch, t);
  c.expect(recessive == 0, name + ": flag recessive in " + num(recessive) + " of its cycles");
  c.expect(bench.txd(ch, flag_end) == 1, name + ": TXD still dominant after six nominal bit times");

  for (uint64_t t = d + 1; t < end; t++) {
    if (bench.restart(ch, t)) {
      times.restart = t;
      break;
    }
  }
  if (restart == NO_RESTART) {
    c.expect(times.restart == 0, name + ": copies restarted, which this mode never does");
    uint64_t dominant = 0;
    for (uint64_t t = flag_end; t < end; t++) dominant += !bench.txd(ch, t);
    c.expect(dominant == 0, name + ": TXD dominant in " + num(dominant) + " cycles after the flag");
    return times;
  }
  if (!c.expect(times.restart != 0, name + ": no restart pulse after the flag")) return times;
  // The delayed RX is recessive at the first nominal sample point after the flag,
  // because the loop is shorter than the sync and propagation segments.
  const uint64_t sample_point = flag_end + (IDLE_BITS - 1) * bit + nominal.sample() - 1;
  const int64_t offset = int64_t(times.restart) - int64_t(sample_point);
  std::printf("  %s: D %" PRIu64 ", flag at D+%" PRIu64 ", restart %+" PRId64
              " cycles from the eleventh recessive sample point\n",
              name.c_str(), d, times.flag - d, offset);
  if (restart == RESTART_EXACT)
    c.expect(offset == 2, name + ": restart " + std::to_string(offset) +
                              " cycles after the eleventh recessive sample point, expected 2");
  else
    c.expect(offset >= 2, name + ": restart before bus idle");
  uint64_t dominant = 0, pulses = 0;
  for (uint64_t t = flag_end; t <= times.restart + STAGGER + 2 && t < end; t++) dominant += !bench.txd(ch, t);
  for (uint64_t t = d + 1; t < end; t++) pulses += bench.restart(ch, t);
  c.expect(dominant == 0, name + ": TXD dominant in " + num(dominant) + " cycles between the flag and the re-arm");
  c.expect(pulses == 1, name + ": " + num(pulses) + " restart pulses");
  c.expect(bench.chk_restart(ch, times.restart + STAGGER), name + ": checker restart not STAGGER cycles later");
  return times;
}

// first bit boundary of a frame after t, from absolute bit starts
uint64_t boundary_after(const std::vector<uint64_t>& starts, uint64_t t) {
  auto it = std::upper_bound(starts.begin(), starts.end(), t);
  return it == starts.end() ? 0 : *it;
}

std::vector<uint64_t> absolute(const std::vector<uint64_t>& offsets, uint64_t base) {
  std::vector<uint64_t> out;
  for (uint64_t o : offsets) out.push_back(base + o);
  return out;
}

std::string rate_text(const RatePair& rate) { return rate.name; }

// OWN FRAME WITH A DISAGREEMENT
// Both copies send the frame, one of them with bit k inverted, and stop after that
// bit, so that no agreed edge follows the disagreement. A copy sends a wrong bit from
// its bit start, so D is the bit start at TXD and the flag starts one bit of that
// kind later.
struct OwnCase {
  int ch = 0;
  const FrameLayout* frame = nullptr;
  RatePair rate = RATE_1M_8M;
  int k = -1;
  bool flip_main = false;
  std::string name;
};

struct OwnOutcome {
  uint64_t start = 0, d = 0, flag = 0;
  bool ok = false;
};

OwnOutcome own_disagreement(Harness& h, PortBench& bench, Check& c, const OwnCase& oc, Restart restart,
                            uint64_t delay = 40) {
  OwnOutcome out;
  const FrameLayout& f = *oc.frame;
  const std::vector<uint64_t> offsets = f.offsets(oc.rate);
  const uint64_t bit = oc.rate.nominal.clocks();
  bench.clear_scripts();
  out.start = h.cycle() + delay;
  const Wave clean = frame_wave(f, offsets, oc.k);
  const Wave flipped = frame_wave(f, offsets, oc.k, oc.k);
  if (oc.flip_main) bench.send(oc.ch, flipped, out.start, &clean);
  else bench.send(oc.ch, clean, out.start, &flipped);
  out.d = out.start + STAGGER + offsets[oc.k];
  out.flag = out.start + STAGGER + offsets[oc.k + 1];
  h.run(out.d - h.cycle() + (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 4) * bit + 64);
  const uint64_t end = h.cycle() - 1;
  const uint64_t first = first_disagreement(bench, oc.ch, out.start, end);
  if (!c.expect(first == out.d, oc.name + ": the copies first disagree in " + num(first) + ", expected " +
                                    num(out.d)))
    return out;
  check_passed(c, bench, oc.ch, out.start, out.d, oc.name);
  FlagTimes times = check_flag(c, bench, oc.ch, oc.rate.nominal, out.d, out.flag, out.flag, h.cycle(), restart, oc.name);
  c.expect(edge_at(h, out.d + PIN_LATENCY), oc.name + ": no err_o edge at D+3");
  out.ok = times.flag == out.flag;
  bench.clear_scripts();
  return out;
}

// ERROR FRAME OF ANOTHER NODE
// Both copies send the frame from start. Another node's error flag is on the bus
// from the start of bit j. The copies find the bit error at the sample point of the
// first recessive bit that samples the flag on the delayed RX, switch to nominal
// bits there and start their own flag after that bit's nominal phase segment 2.
// The agreed edges of that flag are bit boundaries, so the delimiter and
// intermission bits follow on nominal bits from its end.
struct ErrorFrame {
  uint64_t start = 0, other_flag = 0, flag = 0, flag_end = 0;
  int detected = -1;
};

ErrorFrame error_frame(PortBench& bench, int ch, const FrameLayout& f, const RatePair& rate, int j, uint64_t start) {
  ErrorFrame e;
  const std::vector<uint64_t> offsets = f.offsets(rate);
  const uint64_t bit = rate.nominal.clocks();
  e.start = start;
  e.other_flag = start + STAGGER + offsets[j] + TXD_TO_BUS + 1;
  for (int k = j; k < f.crc_delimiter && e.detected < 0; k++) {
    const uint64_t sample = f.kind[k] == DATA_BIT ? rate.data.sample() : rate.nominal.sample();
    if (f.bits[k] && start + STAGGER + offsets[k] + sample - 1 >= e.other_flag + BUS_TO_RX) {
      e.detected = k;
      e.flag = start + STAGGER + offsets[k] + sample + rate.nominal.phase2_clocks();
    }
  }
  if (e.detected < 0) return e;
  e.flag_end = e.flag + FLAG_BITS * bit;
  Wave wave = frame_wave(f, offsets, e.detected - 1);
  wave.push_back({e.flag - start - STAGGER, 0});
  wave.push_back({e.flag_end - start - STAGGER, 1});
  bench.send(ch, wave, start);
  const uint64_t from = e.other_flag, to = e.other_flag + FLAG_BITS * bit;
  bench.reset_other(ch);
  bench.other[ch] = [from, to](uint64_t t) { return t >= from && t < to ? 0 : 1; };
  return e;
}

}  // namespace

CanResult canfd_fields(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  PortBench bench(h);
  std::mt19937_64 rng(options.seed * 1000003u + 11);

  // FIELD CASES
  // Every case sends a new frame of the seed, on the next channel, with the rates
  // of the case written before it. The flag starts one bit after D, where the bit
  // is that of the disagreement: BRS ends PHASE2+1 data quanta after the nominal
  // sample point, and the CRC delimiter PHASE2+1 nominal quanta after the data one.
  enum Field { BRS, ESI, DLC, STUFF, DATA_LAST, STUFF_COUNT, FIXED_STUFF, CRC_LAST, CRC_DELIMITER, ACK_SLOT, EOF_LAST };
  const char* const field_names[] = {"BRS",           "ESI",        "DLC bit",           "dynamic stuff bit",
                                     "last data bit", "stuff count bit", "fixed stuff bit", "last CRC bit",
                                     "CRC delimiter", "ACK slot",   "last EOF bit"};
  struct FieldCase {
    Field field;
    RatePair rate;
  };
  std::vector<FieldCase> table;
  for (int field = BRS; field <= EOF_LAST; field++) table.push_back({Field(field), RATE_1M_8M});
  for (const RatePair& rate : {RATE_500K_2M, RATE_1M_5M})
    for (Field field : {BRS, FIXED_STUFF, CRC_DELIMITER}) table.push_back({field, rate});

  reset_block(h);
  setup_registers(h, MODE_ROLLBACK, c, MIXED_RATES);
  std::array<uint64_t, CAN_CHANNELS> last_d{};
  int cases = 0, exact = 0;
  for (size_t i = 0; i < table.size(); i++) {
    const FieldCase& fc = table[i];
    const int ch = int(i % CAN_CHANNELS);
    const bool extended = rng() % 4 == 0;
    const FrameLayout frame = random_frame(rng, 8, 15, extended);
    int k = -1;
    switch (fc.field) {
      case BRS: k = frame.brs; break;
      case ESI: k = frame.esi; break;
      case DLC: k = pick(rng, frame.dlc_bits); break;
      case STUFF: k = pick(rng, frame.data_phase_stuff()); break;
      case DATA_LAST: k = frame.data_bits.back(); break;
      case STUFF_COUNT: k = pick(rng, frame.stuff_count); break;
      case FIXED_STUFF: k = pick(rng, frame.fixed_stuff); break;
      case CRC_LAST: k = frame.crc_last; break;
      case CRC_DELIMITER: k = frame.crc_delimiter; break;
      case ACK_SLOT: k = frame.ack_slot; break;
      case EOF_LAST: k = frame.eof_last; break;
    }
    OwnCase oc;
    oc.ch = ch;
    oc.frame = &frame;
    oc.rate = fc.rate;
    oc.k = k;
    oc.flip_main = rng() & 1;
    oc.name = "ch" + num(uint64_t(ch)) + " " + field_names[fc.field] + " (bit " + num(uint64_t(k)) + " of " +
              num(frame.bits.size()) + ", " + num(frame.data_bits.size() / 8) + " bytes) from the " +
              (oc.flip_main ? "main" : "checker") + ", " + rate_text(fc.rate);
    const uint64_t bit = fc.rate.nominal.clocks();
    const uint64_t not_before = last_d[ch] ? last_d[ch] + FTTI_CYCLES + 64 : 0;
    if (!c.expect(wait_ready(h, ch, not_before, 60 * bit + FTTI_CYCLES + 20000),
                  oc.name + ": channel not Armed before the case"))
      break;
    set_rates(h, c, ch, fc.rate);
    const uint32_t mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    const uint32_t rollbacks = h.read_reg(reg::CNT_ROLLBACK) & 0xffff;
    h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);
    OwnOutcome out = own_disagreement(h, bench, c, oc, RESTART_EXACT);
    cases++;
    exact += out.ok;
    if (!out.d) continue;
    last_d[ch] = out.d;
    const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
    c.expect(!h.rst_req() && cause == FLM_CAUSE_NONE, oc.name + ": fatal fault, FAULT_CAUSE " + num(cause));
    uint32_t now = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    c.expect(now == mismatches + 1, oc.name + ": CNT_MISMATCH rose by " + num(now - mismatches) + ", expected 1");
    now = h.read_reg(reg::CNT_ROLLBACK) & 0xffff;
    c.expect(now == rollbacks + 1, oc.name + ": CNT_ROLLBACK rose by " + num(now - rollbacks) + ", expected 1");
    const uint32_t irq = h.read_reg(reg::IRQ_STATUS);
    c.expect((irq & FLM_IRQ_CAN) && (irq & FLM_IRQ_RECOVERABLE), oc.name + ": IRQ_CAN and IRQ_RECOVERABLE not both set");
  }
  c.expect(h.txd_violations == 0, "the harness saw " + num(uint64_t(h.txd_violations)) + " TXD violations");
  c.take(h.errors);
  result.detail = num(uint64_t(cases)) + " cases, " + num(uint64_t(exact)) + " flags on their cycle";
  return result;
}

CanResult canfd_other_flag(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  PortBench bench(h);
  std::mt19937_64 rng(options.seed * 1000003u + 23);
  setup(h, MODE_ROLLBACK, c);

  // ANOTHER NODE'S FLAG IN OUR DATA PHASE
  // The checker copy goes dominant in bit m after the end of the copies' flag (0 to
  // 7 delimiter, 8 and 9 intermission), off cycles into that bit. The flag starts at
  // the end of that nominal bit.
  enum Where { ESI_BIT, DATA_BIT_START, STUFF_COUNT_BIT, FIXED_STUFF_BIT };
  const char* const where_names[] = {"ESI", "a data bit", "the stuff count", "a fixed stuff bit"};
  struct FlagCase {
    int channel;
    Where where;
    bool intermission;
  };
  const std::vector<FlagCase> table = {{0, ESI_BIT, false},        {1, DATA_BIT_START, true},  {2, STUFF_COUNT_BIT, false},
                                       {3, FIXED_STUFF_BIT, true}, {0, DATA_BIT_START, true}, {1, ESI_BIT, false},
                                       {2, FIXED_STUFF_BIT, true}};
  std::array<uint64_t, CAN_CHANNELS> last_d{};
  int flags = 0;
  for (const FlagCase& fc : table) {
    const int ch = fc.channel;
    const RatePair& rate = MIXED_RATES[ch];
    const uint64_t bit = rate.nominal.clocks();
    const FrameLayout frame = random_frame(rng, 8, 12, rng() % 4 == 0);
    int j = frame.esi;
    if (fc.where == DATA_BIT_START) j = frame.data_bits[rng() % frame.data_bits.size()];
    if (fc.where == STUFF_COUNT_BIT) j = pick(rng, frame.stuff_count);
    if (fc.where == FIXED_STUFF_BIT) j = frame.fixed_stuff[rng() % (frame.fixed_stuff.size() - 2)];
    const int m = fc.intermission ? 8 + int(rng() % 2) : int(rng() % 8);
    const uint64_t off = rng() % (bit - 8);
    const std::string name = "ch" + num(uint64_t(ch)) + " other flag from " + where_names[fc.where] + " (bit " +
                             num(uint64_t(j)) + "), disagreement in " +
                             (fc.intermission ? "intermission bit " + num(uint64_t(m - 7))
                                              : "delimiter bit " + num(uint64_t(m + 1))) +
                             " +" + num(off) + ", " + rate.name;
    const uint64_t not_before = last_d[ch] ? last_d[ch] + FTTI_CYCLES + 64 : 0;
    if (!c.expect(wait_ready(h, ch, not_before, 60 * bit + FTTI_CYCLES + 20000), name + ": channel not Armed"))
      continue;
    const uint32_t mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    bench.clear_scripts();
    const uint64_t start = h.cycle() + 40;
    const ErrorFrame e = error_frame(bench, ch, frame, rate, j, start);
    if (!c.expect(e.detected >= 0, name + ": stimulus, no recessive bit samples the other flag")) continue;
    const uint64_t d = e.flag_end + uint64_t(m) * bit + off;
    const uint64_t flag = e.flag_end + uint64_t(m + 1) * bit;
    bench.invert[ch] = {d, d + 3};
    h.run(d - h.cycle() + (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 4) * bit);
    bench.invert[ch] = {};
    bench.reset_other(ch);
    const uint64_t first = first_disagreement(bench, ch, start, h.cycle());
    if (!c.expect(first == d, name + ": first disagreement in " + num(first) + ", expected " + num(d))) continue;
    check_passed(c, bench, ch, start, d, name);
    uint64_t early = 0;
    for (uint64_t edge : h.err_edges) early += edge >= start && edge < d + PIN_LATENCY;
    c.expect(early == 0, name + ": err_o toggled before the disagreement");
    check_flag(c, bench, ch, rate.nominal, d, flag, flag, h.cycle(), RESTART_EXACT, name);
    c.expect(edge_at(h, d + PIN_LATENCY), name + ": no err_o edge at D+3");
    const uint32_t now = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    c.expect(now == mismatches + 1, name + ": CNT_MISMATCH rose by " + num(now - mismatches) + ", expected 1");
    std::printf("  %s: copies' flag from %" PRIu64 " after bit %d\n", name.c_str(), e.flag, e.detected);
    last_d[ch] = d;
    flags++;
  }
  bench.clear_scripts();
  c.expect(!h.rst_req(), "reset request raised");
  c.take(h.errors);
  result.detail = num(uint64_t(flags)) + " flags";
  return result;
}

CanResult canfd_third_intermission(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  PortBench bench(h);
  std::mt19937_64 rng(options.seed * 1000003u + 37);
  std::array<RatePair, CAN_CHANNELS> rates = {RATE_1M_8M, RATE_RESET, RATE_500K_2M, RATE_1M_5M};
  setup(h, MODE_ROLLBACK, c, rates);

  // A FRAME IN THE THIRD INTERMISSION BIT
  // An error frame as in canfd_other_flag, then a frame that starts with an edge x
  // cycles into the third intermission bit, after ten recessive nominal bits. The
  // edge hard-synchronizes the timing: the bit starts in the clock after the first
  // dominant cycle e of the delayed RX. Another node's frame is then received on
  // the bus timing from e+1, and the checker copy goes dominant in one of its data
  // bits. An own frame is timed from the copies' start of frame.
  struct ThirdCase {
    int channel;
    bool own;
    bool classical;
  };
  const std::vector<ThirdCase> table = {{0, false, false}, {2, true, false}, {1, false, true}, {3, false, false}};
  int flags = 0;
  for (const ThirdCase& tc : table) {
    const int ch = tc.channel;
    const RatePair& rate = rates[ch];
    const uint64_t bit = rate.nominal.clocks();
    FrameSpec first_spec;
    FrameLayout first = random_frame(rng, 8, 10, false, &first_spec);
    FrameLayout next = random_frame(rng, 8, 11, rng() % 2 == 0);
    if (tc.classical) {
      first_spec.fd = false;
      first_spec.dlc = 8;
      first = build_frame(first_spec);
      FrameSpec spec;
      spec.fd = false;
      spec.id = uint32_t(rng()) & 0x7ff;
      spec.dlc = 8;
      for (int i = 0; i < 8; i++) spec.data.push_back(uint8_t(rng()));
      next = build_frame(spec);
    }
    const int j = first.data_bits[rng() % (first.data_bits.size() / 2)];
    const uint64_t x = 1 + rng() % (rate.nominal.sample() - 4);
    std::vector<int> candidates;
    for (int k : next.data_bits)
      if (k < next.crc_delimiter - 1) candidates.push_back(k);
    const int k = pick(rng, candidates);
    const std::string name = "ch" + num(uint64_t(ch)) + (tc.own ? " own" : " received") +
                             (tc.classical ? " classical frame" : " FD frame") + " from " + num(x) +
                             " cycles into the third intermission bit, disagreement in bit " + num(uint64_t(k)) +
                             ", " + rate.name;
    if (!c.expect(wait_ready(h, ch, 0, 60 * bit + 20000), name + ": channel not Armed")) continue;
    const uint32_t mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    bench.clear_scripts();
    const uint64_t start = h.cycle() + 40;
    const ErrorFrame e = error_frame(bench, ch, first, rate, j, start);
    if (!c.expect(e.detected >= 0, name + ": stimulus, no recessive bit samples the other flag")) continue;
    const uint64_t third = e.flag_end + (DELIMITER_BITS + 2) * bit;
    const std::vector<uint64_t> offsets = next.offsets(rate);
    std::vector<uint64_t> starts;
    uint64_t d = 0, sof_rx = 0;
    if (tc.own) {
      // the copies' retransmission, its SOF at TXD x cycles into the bit
      const uint64_t main_start = third + x - STAGGER;
      const Wave clean = frame_wave(next, offsets, k);
      const Wave flipped = frame_wave(next, offsets, k, k);
      bench.send_one(ch, true, clean, main_start);
      bench.send_one(ch, false, flipped, main_start + STAGGER);
      starts = absolute(offsets, third + x);
      d = starts[k];
    } else {
      sof_rx = third + x;
      const uint64_t on_bus = sof_rx - BUS_TO_RX;
      h.run(e.flag_end + 2 * bit - h.cycle());
      bench.other[ch] = node_frame(next, rate, on_bus, next.eof_last);
      starts = absolute(offsets, sof_rx + 1);
      d = starts[k] + rng() % (offsets[k + 1] - offsets[k] - 3);
      bench.quiet_from[ch] = d;
      bench.invert[ch] = {d, d + 3};
    }
    const uint64_t flag = boundary_after(starts, d);
    h.run(d - h.cycle() + (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 4) * bit);
    bench.invert[ch] = {};
    bench.reset_other(ch);

    if (!tc.own) {
      uint64_t seen = 0;
      for (uint64_t t = e.flag_end + 2 * bit; t < d && !seen; t++)
        if (!bench.chk_rx(ch, t)) seen = t;
      c.expect(seen == sof_rx, name + ": stimulus, first dominant delayed RX after the error frame in " + num(seen) +
                                   ", expected " + num(sof_rx) + " (chk_can_rx_o)");
    }
    const uint64_t firstd = first_disagreement(bench, ch, start, h.cycle());
    if (!c.expect(firstd == d, name + ": first disagreement in " + num(firstd) + ", expected " + num(d))) continue;
    check_passed(c, bench, ch, start, d, name);
    check_flag(c, bench, ch, rate.nominal, d, flag, flag, h.cycle(), RESTART_EXACT, name);
    c.expect(edge_at(h, d + PIN_LATENCY), name + ": no err_o edge at D+3");
    const uint32_t now = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    c.expect(now == mismatches + 1, name + ": CNT_MISMATCH rose by " + num(now - mismatches) + ", expected 1");
    flags++;
    // the next case on this channel comes after the FTTI
    h.run(FTTI_CYCLES);
  }
  bench.clear_scripts();
  c.expect(!h.rst_req(), "reset request raised");
  c.take(h.errors);
  result.detail = num(uint64_t(flags)) + " flags";
  return result;
}

CanResult canfd_arbitration_loss(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  PortBench bench(h);
  std::mt19937_64 rng(options.seed * 1000003u + 41);
  // Nominal SJW 3 (4 quanta, 20 clocks), so that one recessive-to-dominant edge after
  // the lost bit takes up the whole loop delay.
  RatePair fast = RATE_1M_8M, medium = RATE_500K_2M, classical = RATE_RESET;
  fast.nominal.sjw = medium.nominal.sjw = classical.nominal.sjw = classical.data.sjw = 3;
  std::array<RatePair, CAN_CHANNELS> rates = {fast, medium, classical, fast};
  setup(h, MODE_ROLLBACK, c, rates);

  // ARBITRATION LOST TO NODE W
  // W's frame starts on the bus with ours and has a lower identifier. The copies send
  // up to the lost bit a and stay recessive from there. The rest of W's frame is
  // received, and its bit starts on the delayed RX timing are the cycle after each of
  // its bit starts reaches the delayed RX. The checker copy goes dominant at D, in the
  // middle of a data bit of W or just after the start of W's CRC delimiter. The flag
  // must come within one data bit after D and on the delayed RX timing, to one data
  // time quantum, or at the end of the delimiter's nominal phase segment 2.
  enum Target { DATA_MIDDLE, CRC_DELIMITER };
  struct LossCase {
    int channel;
    bool fd;
    Target target;
  };
  const std::vector<LossCase> table = {{0, true, DATA_MIDDLE}, {3, true, CRC_DELIMITER}, {1, true, DATA_MIDDLE},
                                       {1, true, CRC_DELIMITER}, {2, false, DATA_MIDDLE}, {0, true, CRC_DELIMITER}};
  std::array<uint64_t, CAN_CHANNELS> last_d{};
  int flags = 0;
  for (const LossCase& lc : table) {
    const int ch = lc.channel;
    const RatePair& rate = rates[ch];
    const uint64_t bit = rate.nominal.clocks();
    const Timing& fast_set = lc.fd ? rate.data : rate.nominal;

    // frames that first differ at an identifier bit, ours recessive
    FrameSpec w_spec;
    FrameLayout w = random_frame(rng, 8, 10, false, &w_spec);
    if (!lc.fd) {
      w_spec.fd = false;
      w_spec.dlc = 8;
      w = build_frame(w_spec);
    }
    FrameSpec our_spec;
    FrameLayout ours = random_frame(rng, 8, 10, false, &our_spec);
    const int position = 1 + int(rng() % 9);
    our_spec.id = w_spec.id | (1u << position);
    w_spec.id &= ~(1u << position);
    our_spec.fd = lc.fd;
    if (!lc.fd) our_spec.dlc = 8;
    ours = build_frame(our_spec);
    w = build_frame(w_spec);
    int a = 0;
    while (a < int(ours.bits.size()) && ours.bits[a] == w.bits[a]) a++;
    const bool arbitration = std::find(ours.arbitration.begin(), ours.arbitration.end(), a) != ours.arbitration.end();
    const std::string name = "ch" + num(uint64_t(ch)) + (lc.fd ? " FD" : " classical") + " arbitration lost at bit " +
                             num(uint64_t(a)) + ", disagreement " +
                             (lc.target == DATA_MIDDLE ? "in a data bit" : "at the CRC delimiter") + ", " + rate.name;
    if (!c.expect(arbitration && ours.bits[a] == 1, name + ": stimulus, the frames differ first at bit " +
                                                        num(uint64_t(a)) + ", not a recessive identifier bit"))
      continue;
    const uint64_t not_before = last_d[ch] ? last_d[ch] + FTTI_CYCLES + 64 : 0;
    if (!c.expect(wait_ready(h, ch, not_before, 60 * bit + FTTI_CYCLES + 20000), name + ": channel not Armed"))
      continue;
    const uint32_t mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    bench.clear_scripts();
    bench.reset_other(ch);
    const uint64_t start = h.cycle() + 40;
    const std::vector<uint64_t> our_offsets = ours.offsets(rate), w_offsets = w.offsets(rate);
    bench.send(ch, frame_wave(ours, our_offsets, a - 1), start);
    const uint64_t w_bus = start + STAGGER + TXD_TO_BUS;
    bench.other[ch] = node_frame(w, rate, w_bus, w.eof_last);
    const std::vector<uint64_t> rx_starts = absolute(w_offsets, w_bus + BUS_TO_RX + 1);
    uint64_t d = 0, expected = 0;
    if (lc.target == DATA_MIDDLE) {
      // a data bit in the second half of the data field, after many edges
      const int k = w.data_bits[w.data_bits.size() / 2 + rng() % (w.data_bits.size() / 2)];
      d = rx_starts[k] + fast_set.clocks() / 2;
      expected = rx_starts[k + 1];
    } else {
      d = rx_starts[w.crc_delimiter] + 1;
      expected = rx_starts[w.crc_delimiter + 1];
    }
    bench.invert[ch] = {d, d + 3};
    bench.quiet_from[ch] = d;
    h.run(d - h.cycle() + (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 4) * bit);
    bench.invert[ch] = {};
    bench.reset_other(ch);

    const uint64_t first = first_disagreement(bench, ch, start, h.cycle());
    if (!c.expect(first == d, name + ": first disagreement in " + num(first) + ", expected " + num(d))) continue;
    check_passed(c, bench, ch, start, d, name);
    // within one bit of D (the data bit, or the rest of the delimiter), and on the timing
    const uint64_t latest = lc.target == DATA_MIDDLE ? d + fast_set.clocks() : expected + fast_set.quantum();
    const uint64_t tolerance = fast_set.quantum();
    FlagTimes times = check_flag(c, bench, ch, rate.nominal, d, d + 1, latest, h.cycle(), RESTART_EXACT, name);
    if (times.flag)
      c.expect(times.flag + tolerance >= expected && times.flag <= expected + tolerance,
               name + ": flag " + std::to_string(int64_t(times.flag) - int64_t(expected)) +
                   " cycles from the bit boundary of the delayed RX in " + num(expected) + ", allowed +-" +
                   num(tolerance));
    std::printf("  %s: flag %+" PRId64 " cycles from the delayed RX bit boundary\n", name.c_str(),
                int64_t(times.flag) - int64_t(expected));
    c.expect(edge_at(h, d + PIN_LATENCY), name + ": no err_o edge at D+3");
    const uint32_t now = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    c.expect(now == mismatches + 1, name + ": CNT_MISMATCH rose by " + num(now - mismatches) + ", expected 1");
    last_d[ch] = d;
    flags++;
  }
  bench.clear_scripts();
  c.expect(!h.rst_req(), "reset request raised");
  c.take(h.errors);
  result.detail = num(uint64_t(flags)) + " flags";
  return result;
}

CanResult canfd_split(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  PortBench bench(h);
  std::mt19937_64 rng(options.seed * 1000003u + 53);
  setup(h, MODE_SPLIT, c);
  h.run(12 * RATE_500K_2M.nominal.clocks());

  // FD FRAMES IN SPLIT MODE
  // The main copy of channel 0 sends a frame of 64 bytes of 0xff, whose data phase
  // carries a dominant stuff bit after every five recessive bits and so never has
  // eleven recessive nominal bits. The checker copy of channel 1 and both copies of
  // channel 3 send frames of their own. TXD is the main TX delayed by STAGGER on every
  // channel. MODE asks for lockstep once channel 0 is in its data phase, and the
  // entry waits for bus idle on every channel.
  FrameSpec spec;
  spec.id = uint32_t(rng()) & 0x7ff;
  spec.dlc = 15;
  spec.data.assign(64, 0xff);
  const FrameLayout full = build_frame(spec);
  const FrameLayout checker_frame = random_frame(rng, 8, 12, false);
  const FrameLayout main3 = random_frame(rng, 8, 12, true);
  const FrameLayout checker3 = random_frame(rng, 8, 12, false);
  const uint64_t start = h.cycle() + 40;
  const std::vector<uint64_t> full_offsets = full.offsets(MIXED_RATES[0]);
  bench.send_one(0, true, frame_wave(full, full_offsets, full.eof_last), start);
  bench.send_one(1, false, frame_wave(checker_frame, checker_frame.offsets(MIXED_RATES[1]), checker_frame.eof_last),
                 start + 500);
  bench.send_one(3, true, frame_wave(main3, main3.offsets(MIXED_RATES[3]), main3.eof_last), start + 100);
  bench.send_one(3, false, frame_wave(checker3, checker3.offsets(MIXED_RATES[3]), checker3.eof_last), start + 37);
  const uint64_t end0 = start + STAGGER + full_offsets.back();
  const uint64_t end3 = start + 100 + STAGGER + main3.offsets(MIXED_RATES[3]).back();
  const uint64_t data_phase = start + STAGGER + full_offsets[full.brs + 1];
  h.run(data_phase + rng() % 400 - h.cycle());
  const uint64_t request = h.cycle();
  c.expect(h.set_mode(MODE_ROLLBACK, 400000), "lockstep with rollback entered");
  const uint64_t entered = h.cycle();
  const uint32_t armed = (h.read_reg(reg::STATUS) & FLM_STATUS_CAN_ARMED_MASK) >> FLM_STATUS_CAN_ARMED_SHIFT;
  c.expect(armed == 0xf, "channels Armed after the entry: " + hex(armed));
  bench.clear_scripts();
  std::printf("  MODE written in %" PRIu64 " (channel 0 data phase %" PRIu64 " to %" PRIu64 "), lockstep seen in %" PRIu64
              "\n",
              request, data_phase, start + STAGGER + full_offsets[full.crc_delimiter], entered);

  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    const std::string name = "ch" + num(uint64_t(ch)) + " split";
    uint64_t wrong = 0;
    for (uint64_t t = start; t <= std::max(end0, end3) + STAGGER; t++)
      wrong += bench.txd(ch, t) != bench.main_tx(ch, t - STAGGER);
    c.expect(wrong == 0, name + ": TXD differs from the main TX delayed by 2 in " + num(wrong) + " cycles");
    uint64_t reset = 0;
    for (uint64_t t = request; t < entered && !reset; t++)
      if ((bench.at(t).main_reset >> ch) & 1) reset = t;
    if (!c.expect(reset != 0, name + ": no reset pulse of the main copy")) continue;
    // idle from the cycle after the eleventh recessive sample point, counted from the
    // last dominant delayed RX, which shows LOOP_TOTAL cycles after TXD
    uint64_t dominant = 0;
    for (uint64_t t = reset; t > start && !dominant; t--)
      if (!bench.chk_rx(ch, t)) dominant = t;
    const Timing& nominal = MIXED_RATES[ch].nominal;
    const uint64_t idle = dominant + 1 - LOOP_TOTAL + (IDLE_BITS - 1) * nominal.clocks() + nominal.sample();
    uint64_t txd_dominant = 0;
    for (uint64_t t = reset; t > start && !txd_dominant; t--)
      if (!bench.txd(ch, t)) txd_dominant = t;
    std::printf("  %s: last dominant TXD in %" PRIu64 ", delayed RX in %" PRIu64 ", copies reset in %" PRIu64 "\n",
                name.c_str(), txd_dominant, dominant, reset);
    c.expect(!dominant || reset >= idle,
             name + ": copies reset in " + num(reset) + ", before bus idle in " + num(idle));
    c.expect(reset > end0 && reset > end3, name + ": copies reset in " + num(reset) + " while a frame was on the bus");
  }

  // FIRST FD FRAME AFTER THE ENTRY
  std::array<uint64_t, CAN_CHANNELS> last_d{};
  int flags = 0;
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    const RatePair& rate = MIXED_RATES[ch];
    const FrameLayout frame = random_frame(rng, 8, 12, ch % 2 == 1);
    OwnCase oc;
    oc.ch = ch;
    oc.frame = &frame;
    oc.rate = rate;
    oc.k = pick(rng, frame.data_bits);
    oc.flip_main = rng() & 1;
    oc.name = "ch" + num(uint64_t(ch)) + " first frame after the entry, data bit " + num(uint64_t(oc.k)) + ", " + rate.name;
    if (!c.expect(wait_ready(h, ch, 0, 60 * rate.nominal.clocks() + 20000), oc.name + ": channel not Armed")) continue;
    // the copies send once they have integrated after the entry's reset
    const uint64_t integrated = entered + (IDLE_BITS + 1) * rate.nominal.clocks();
    OwnOutcome out = own_disagreement(h, bench, c, oc, RESTART_EXACT,
                                      h.cycle() + 40 >= integrated ? 40 : integrated - h.cycle());
    last_d[ch] = out.d;
    flags += out.ok;
  }
  c.expect(!h.rst_req(), "reset request raised");
  c.take(h.errors);
  result.detail = "entry " + num(entered - request) + " cycles after the MODE write, " + num(uint64_t(flags)) +
                  " flags on their cycle";
  return result;
}

CanResult canfd_selftest_inject(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  PortBench bench(h);
  std::mt19937_64 rng(options.seed * 1000003u + 67);
  setup(h, MODE_ROLLBACK, c);
  h.write_reg(reg::CKPT_TIMER, 0);

  // INJECTIONS IN DATA PHASES
  // Every channel sends an FD frame of 64 bytes, and CKPT_REQ is written once every
  // channel is in its data phase. The injection into guardian c is in A+11+c, A the
  // main's snap_ack. The frames go out unchanged, no channel flags, and the
  // checkpoint commits. In the second round the checker copy of channel 0 inverts a
  // data bit that starts after the commit, and the flag comes one data bit later.
  int rounds = 0;
  for (int round = 0; round < 2; round++) {
    const std::string lead = round == 0 ? "clean frames" : "disagreement after the injection";
    bool ready = true;
    for (int ch = 0; ch < CAN_CHANNELS; ch++) ready &= wait_ready(h, ch, 0, 60 * 160 + 20000);
    if (!c.expect(ready, lead + ": channels not Armed")) break;
    const uint32_t mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    const uint32_t commits = h.read_reg(reg::CNT_COMMIT) & 0xffff;
    const uint32_t rollbacks = h.read_reg(reg::CNT_ROLLBACK) & 0xffff;
    h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);
    bench.clear_scripts();
    std::array<FrameLayout, CAN_CHANNELS> frames;
    std::array<std::vector<uint64_t>, CAN_CHANNELS> starts;
    uint64_t data_from = 0, end = 0;
    const uint64_t base = h.cycle() + 40;
    for (int ch = 0; ch < CAN_CHANNELS; ch++) {
      frames[ch] = random_frame(rng, 15, 15, ch == 1);
      const std::vector<uint64_t> offsets = frames[ch].offsets(MIXED_RATES[ch]);
      const uint64_t start = base + 7 * uint64_t(ch);
      starts[ch] = absolute(offsets, start + STAGGER);
      bench.send(ch, frame_wave(frames[ch], offsets, frames[ch].eof_last), start);
      data_from = std::max(data_from, starts[ch][frames[ch].brs + 1]);
      end = std::max(end, starts[ch].back());
    }
    uint64_t ack = 0;
    bench.on_snap_ack = [&](uint64_t cycle) {
      if (!ack) ack = cycle;
    };
    h.run(data_from + rng() % 200 - h.cycle());
    const size_t committed = h.commits.size();
    h.write_reg(reg::CKPT_REQ, 1);
    h.run_until(2000, [&] { return ack != 0; });
    if (!c.expect(ack != 0, lead + ": no snap_ack")) break;
    uint64_t d = 0, flag = 0;
    if (round == 1) {
      if (!c.expect(h.run_until(4000, [&] { return h.commits.size() > committed; }), lead + ": no commit")) break;
      const std::vector<uint64_t>& s0 = starts[0];
      int k = frames[0].brs + 1;
      while (k < frames[0].crc_delimiter && s0[k] < h.cycle() + 4) k++;
      if (!c.expect(k < frames[0].crc_delimiter, lead + ": stimulus, the commit came after the data phase")) break;
      d = s0[k];
      flag = s0[k + 1];
      bench.invert[0] = {d, s0[k + 1] - 1};
      bench.stop_at_flag(0, flag);
    }
    h.run(std::max(end, d) - h.cycle() + (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 4) * 160);
    bench.on_snap_ack = nullptr;
    bench.invert[0] = {};

    for (int ch = 0; ch < CAN_CHANNELS; ch++) {
      const std::string name = lead + ", ch" + num(uint64_t(ch));
      const uint64_t injection = ack + 11 + uint64_t(ch);
      const std::vector<uint64_t>& s = starts[ch];
      const bool in_data = injection >= s[frames[ch].brs + 1] && injection < s[frames[ch].crc_delimiter];
      const uint64_t k = uint64_t(std::upper_bound(s.begin(), s.end(), injection) - s.begin()) - 1;
      std::printf("  %s: injection in %" PRIu64 ", bit %" PRIu64 " of the frame\n", name.c_str(), injection, k);
      c.expect(in_data, name + ": stimulus, the injection cycle is not in the data phase");
      if (round == 1 && ch == 0) {
        const uint64_t first = first_disagreement(bench, ch, s.front() - STAGGER, h.cycle());
        if (!c.expect(first == d, name + ": first disagreement in " + num(first) + ", expected " + num(d))) continue;
        check_passed(c, bench, ch, s.front(), d, name);
        check_flag(c, bench, ch, MIXED_RATES[ch].nominal, d, flag, flag, h.cycle(), RESTART_EXACT, name);
        c.expect(edge_at(h, d + PIN_LATENCY), name + ": no err_o edge at D+3");
        continue;
      }
      const uint64_t first = first_disagreement(bench, ch, s.front() - STAGGER, h.cycle());
      c.expect(first == 0, name + ": the copies disagreed in " + num(first));
      check_passed(c, bench, ch, s.front(), h.cycle() - 1, name);
      uint64_t pulses = 0;
      for (uint64_t t = s.front(); t < h.cycle(); t++) pulses += bench.restart(ch, t);
      c.expect(pulses == 0, name + ": " + num(pulses) + " restart pulses");
    }
    uint64_t edges = 0;
    for (uint64_t e : h.err_edges) edges += e >= ack && (round == 0 || e < d);
    c.expect(edges == 0, lead + ": err_o toggled " + num(edges) + " times after snap_ack" +
                             (round == 1 ? ", before the disagreement" : ""));
    const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
    const uint32_t now_mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    const uint32_t now_commits = h.read_reg(reg::CNT_COMMIT) & 0xffff;
    const uint32_t now_rollbacks = h.read_reg(reg::CNT_ROLLBACK) & 0xffff;
    std::printf("  %s: snap_ack in %" PRIu64 ", CNT_COMMIT +%u, CNT_MISMATCH +%u, CNT_ROLLBACK +%u\n", lead.c_str(), ack,
                now_commits - commits, now_mismatches - mismatches, now_rollbacks - rollbacks);
    c.expect(!h.rst_req() && cause == FLM_CAUSE_NONE, lead + ": fatal fault, FAULT_CAUSE " + num(cause));
    c.expect(now_commits >= commits + 1, lead + ": the self-tested checkpoint did not commit");
    c.expect(now_mismatches == mismatches + uint32_t(round),
             lead + ": CNT_MISMATCH rose by " + num(now_mismatches - mismatches) + ", expected " + num(uint64_t(round)));
    c.expect(now_rollbacks == rollbacks + uint32_t(round),
             lead + ": CNT_ROLLBACK rose by " + num(now_rollbacks - rollbacks) + ", expected " + num(uint64_t(round)));
    if (round == 0) c.expect(!(h.read_reg(reg::IRQ_STATUS) & FLM_IRQ_CAN), lead + ": IRQ_CAN raised");
    rounds++;
  }
  bench.clear_scripts();
  c.take(h.errors);
  result.detail = num(uint64_t(rounds)) + " rounds";
  return result;
}

CanResult canfd_reset_data_phase(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  PortBench bench(h);
  std::mt19937_64 rng(options.seed * 1000003u + 71);
  h.check_reset_values = true;
  setup(h, MODE_ROLLBACK, c);

  // RESET IN MID DATA PHASE
  // Every channel carries an FD frame, and rst_ni is asserted in a data bit of channel
  // 0 (a different one per seed). TXD is recessive from the assertion. After the
  // release every channel is Held, both sets have their reset value and the copies
  // stay recessive until they have integrated. The channel is Armed at the first bus
  // idle without a restart.
  bool ready = true;
  for (int ch = 0; ch < CAN_CHANNELS; ch++) ready &= wait_ready(h, ch, 0, 60 * 160 + 20000);
  c.expect(ready, "channels not Armed before the reset");
  std::array<FrameLayout, CAN_CHANNELS> frames;
  std::array<std::vector<uint64_t>, CAN_CHANNELS> starts;
  const uint64_t base = h.cycle() + 40;
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    frames[ch] = random_frame(rng, 12, 15, ch == 2);
    const std::vector<uint64_t> offsets = frames[ch].offsets(MIXED_RATES[ch]);
    const uint64_t start = base + 13 * uint64_t(ch);
    starts[ch] = absolute(offsets, start + STAGGER);
    bench.send(ch, frame_wave(frames[ch], offsets, frames[ch].eof_last), start);
  }
  const int k = frames[0].data_bits[rng() % frames[0].data_bits.size()];
  const uint64_t asserted = starts[0][k] + rng() % RATE_1M_8M.data.clocks();
  h.run(asserted - h.cycle());
  constexpr int reset_cycles = 8;
  reset_block(h, reset_cycles);
  const uint64_t released = h.cycle();
  bench.clear_scripts();
  h.restart_program();
  h.mode = MODE_FAIL_SILENT;
  for (int ch = 0; ch < CAN_CHANNELS; ch++) h.set_can_bit_clocks(ch, int(RATE_RESET.nominal.clocks()));
  std::printf("  rst_ni asserted in %" PRIu64 ", in data bit %d of channel 0, released in %" PRIu64 "\n", asserted, k,
              released);

  // the copies' reset ends in the cycle after main_can_ctl_o.reset falls
  h.run_until(20, [&] { return h.cycle() > released && !(bench.at(h.cycle() - 1).main_reset & 1); });
  const uint64_t copies_out = h.cycle();
  c.expect(!(bench.at(copies_out - 1).main_reset & 1), "main_can_ctl_o.reset still set 20 cycles after the release");
  uint64_t armed_seen = 0;
  const uint64_t bit = RATE_RESET.nominal.clocks();
  while (!armed_seen && h.cycle() < released + 14 * bit) {
    const uint32_t status = h.read_reg(reg::STATUS);
    if ((status >> FLM_STATUS_CAN_ARMED_SHIFT) & 1) armed_seen = h.cycle();
  }
  bench.clear_scripts();
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    const std::string name = "ch" + num(uint64_t(ch));
    uint64_t dominant = 0;
    for (uint64_t t = asserted; t < (armed_seen ? armed_seen - 4 : h.cycle()); t++) dominant += !bench.txd(ch, t);
    c.expect(dominant == 0, name + ": TXD dominant in " + num(dominant) + " cycles from rst_ni to the channel Armed");
    uint64_t pulses = 0;
    for (uint64_t t = released; t < h.cycle(); t++) pulses += bench.restart(ch, t);
    c.expect(pulses == 0, name + ": " + num(pulses) + " restart pulses after the reset");
  }
  // The bit timing runs free from the release, so the eleventh nominal sample point
  // is between ten and twelve bits later.
  std::printf("  channel 0 Armed seen in %" PRIu64 " (release +%" PRIu64 ")\n", armed_seen, armed_seen - released);
  if (c.expect(armed_seen != 0, "channel 0 not Armed within 14 bits of the release")) {
    c.expect(armed_seen >= released + (IDLE_BITS - 1) * bit, "channel 0 Armed before eleven recessive bits");
    c.expect(armed_seen <= released + (IDLE_BITS + 1) * bit + 8, "channel 0 Armed later than the first bus idle");
  }
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    c.expect(h.read_reg(reg::CAN_BT0 + 4 * ch) == TIMING_RESET, "ch" + num(uint64_t(ch)) + ": CAN_BT not at its reset value");
    c.expect(h.read_reg(REG_CAN_DBT0 + 4 * ch) == TIMING_RESET,
             "ch" + num(uint64_t(ch)) + ": CAN_DBT not at its reset value");
  }

  // FIRST FRAME AFTER THE RESET
  // Sent as soon as STATUS shows channel 0 Armed and the copies have integrated, in
  // fail-silent mode and at the reset timing, where BRS is a whole nominal bit. A
  // disagreement in its data phase flags one bit later and is fatal.
  const FrameLayout frame = random_frame(rng, 8, 10, false);
  OwnCase oc;
  oc.ch = 0;
  oc.frame = &frame;
  oc.rate = RATE_RESET;
  oc.k = pick(rng, frame.data_bits);
  oc.flip_main = rng() & 1;
  oc.name = "first frame after the reset, data bit " + num(uint64_t(oc.k)) + ", " + RATE_RESET.name;
  const uint64_t integrated = copies_out + (IDLE_BITS + 1) * bit;
  OwnOutcome out = own_disagreement(h, bench, c, oc, NO_RESTART, h.cycle() + 1 >= integrated ? 1 : integrated - h.cycle());
  const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
  const uint64_t rise = reset_request_from(bench, out.start, h.cycle());
  c.expect(rise == out.d + PIN_LATENCY,
           oc.name + ": rst_req_o rose in " + num(rise) + ", expected D+3 (" + num(out.d + PIN_LATENCY) + ")");
  c.expect(cause == FLM_CAUSE_CAN_FAILSILENT, oc.name + ": FAULT_CAUSE " + num(cause) + ", expected CAUSE_CAN_FAILSILENT");

  // A second reset, and the data set written before a frame at 1 Mbit/s and 8 Mbit/s
  setup(h, MODE_ROLLBACK, c);
  const FrameLayout second = random_frame(rng, 8, 10, false);
  oc.frame = &second;
  oc.rate = RATE_1M_8M;
  oc.k = pick(rng, second.data_bits);
  oc.name = "after a second reset, data bit " + num(uint64_t(oc.k)) + ", " + RATE_1M_8M.name;
  if (c.expect(wait_ready(h, 0, 0, 60 * bit + 20000), oc.name + ": channel not Armed"))
    own_disagreement(h, bench, c, oc, RESTART_EXACT);
  c.take(h.errors);
  result.detail = "Armed " + num(armed_seen - released) + " cycles after the release";
  return result;
}

CanResult canfd_dbt_write(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  PortBench bench(h);
  std::mt19937_64 rng(options.seed * 1000003u + 79);
  reset_block(h);

  // RESET VALUE, KEY AND FIELDS
  bool slverr = false;
  const uint32_t id = h.read_reg(reg::ID, &slverr);
  c.expect(id == ID_WITH_FD && !slverr, "ID reads " + hex(id) + ", expected " + hex(ID_WITH_FD));
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    const uint32_t value = h.read_reg(REG_CAN_DBT0 + 4 * ch, &slverr);
    c.expect(value == TIMING_RESET && !slverr, "CAN_DBT" + num(uint64_t(ch)) + " reads " + hex(value) + " after reset");
  }
  h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);
  slverr = h.write_reg(REG_CAN_DBT0 + 4, RATE_1M_8M.data.reg());
  c.expect(slverr, "CAN_DBT1 write with configuration closed: no PSLVERR");
  c.expect(h.read_reg(REG_CAN_DBT0 + 4) == TIMING_RESET, "CAN_DBT1 changed by a write with configuration closed");
  c.expect(h.read_reg(reg::IRQ_STATUS) & FLM_IRQ_LOCKED_WR, "refused CAN_DBT1 write did not raise IRQ_LOCKED_WR");
  h.write_reg(reg::KEY, reg::KEY_OPEN_VALUE);
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    const uint32_t pattern = ch % 2 ? 0xffffffffu : 0xa5a5a5a5u;
    slverr = h.write_reg(REG_CAN_DBT0 + 4 * ch, pattern);
    const uint32_t value = h.read_reg(REG_CAN_DBT0 + 4 * ch);
    c.expect(!slverr && value == (pattern & TIMING_FIELDS),
             "CAN_DBT" + num(uint64_t(ch)) + " written " + hex(pattern) + " reads " + hex(value) + ", expected " +
                 hex(pattern & TIMING_FIELDS));
    c.expect(h.read_reg(reg::CAN_BT0 + 4 * ch) == TIMING_RESET, "CAN_BT" + num(uint64_t(ch)) + " changed by a CAN_DBT write");
  }
  // a byte write changes only its byte
  uint32_t rdata = 0;
  h.apb(true, REG_CAN_DBT0, 0x00000011u, rdata, slverr, 50, 0x1);
  c.expect(!slverr && h.read_reg(REG_CAN_DBT0) == ((0xa5a5a5a5u & TIMING_FIELDS & ~0xffu) | 0x11u),
           "CAN_DBT0 after a write of byte 0 reads " + hex(h.read_reg(REG_CAN_DBT0)));
  setup_registers(h, MODE_ROLLBACK, c, MIXED_RATES);

  // WRITES WHILE A FRAME IS ON THE BUS
  // The copies send with the timing the channel must follow. A write in the
  // arbitration phase applies to the whole data phase, PHASE2 of BRS included. A write
  // in data bit w applies from the next data bit on, because the segments are taken
  // at every bit start and w keeps its own.
  struct WriteCase {
    int channel;
    RatePair before, after;
    bool in_data_phase;
    bool at_brs;
    bool at_delimiter;
  };
  const std::vector<WriteCase> table = {
      {0, RATE_1M_5M, RATE_1M_8M, false, true, false},  {1, RATE_1M_5M, RATE_1M_8M, false, false, false},
      {2, RATE_1M_8M, RATE_1M_5M, true, false, false},  {3, RATE_1M_5M, RATE_1M_8M, true, false, true},
      {0, RATE_1M_8M, RATE_1M_5M, false, false, true},
  };
  std::array<uint64_t, CAN_CHANNELS> last_d{};
  int flags = 0;
  for (const WriteCase& wc : table) {
    const int ch = wc.channel;
    const uint64_t bit = wc.before.nominal.clocks();
    const FrameLayout frame = random_frame(rng, 9, 12, ch == 3);
    const int w = wc.in_data_phase ? frame.data_bits[rng() % (frame.data_bits.size() / 2)] : 3 + int(rng() % 8);
    // per-bit rates: before up to bit w, after from bit w+1
    std::vector<uint64_t> offsets(frame.bits.size() + 1, 0);
    for (size_t k = 0; k < frame.bits.size(); k++)
      offsets[k + 1] = offsets[k] + frame.length(k, int(k) <= w ? wc.before : wc.after);
    int target = frame.crc_delimiter;
    if (wc.at_brs) target = frame.brs;
    if (!wc.at_brs && !wc.at_delimiter) {
      std::vector<int> later;
      for (int k : frame.data_bits)
        if (k > w + 1) later.push_back(k);
      target = pick(rng, later);
    }
    const std::string name = "ch" + num(uint64_t(ch)) + " CAN_DBT write in " +
                             (wc.in_data_phase ? "data bit " : "arbitration bit ") + num(uint64_t(w)) + " from " +
                             wc.before.name + " to " + wc.after.name + ", disagreement in bit " + num(uint64_t(target));
    const uint64_t not_before = last_d[ch] ? last_d[ch] + FTTI_CYCLES + 64 : 0;
    if (!c.expect(wait_ready(h, ch, not_before, 60 * bit + FTTI_CYCLES + 20000), name + ": channel not Armed")) continue;
    set_rates(h, c, ch, wc.before);
    bench.clear_scripts();
    const uint64_t start = h.cycle() + 40;
    const Wave clean = frame_wave(frame, offsets, target);
    const Wave flipped = frame_wave(frame, offsets, target, target);
    if (rng() & 1) bench.send(ch, flipped, start, &clean);
    else bench.send(ch, clean, start, &flipped);
    const std::vector<uint64_t> starts = absolute(offsets, start + STAGGER);
    // the access phase is the cycle after the call, and takes effect in the one after
    h.run(starts[w] + 2 - h.cycle());
    const size_t writes = bench.apb_writes.size();
    h.write_reg(REG_CAN_DBT0 + 4 * ch, wc.after.data.reg());
    uint64_t access = 0;
    for (size_t i = writes; i < bench.apb_writes.size(); i++)
      if (bench.apb_writes[i].second == REG_CAN_DBT0 + 4 * uint64_t(ch)) access = bench.apb_writes[i].first;
    c.expect(access >= starts[w] && access + 1 < starts[w + 1],
             name + ": stimulus, access phase in " + num(access) + ", not inside bit " + num(uint64_t(w)));
    const uint64_t d = starts[target], flag = starts[target + 1];
    h.run(d - h.cycle() + (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 4) * bit + 64);
    const uint64_t first = first_disagreement(bench, ch, start, h.cycle());
    if (!c.expect(first == d, name + ": first disagreement in " + num(first) + ", expected " + num(d))) continue;
    check_passed(c, bench, ch, start, d, name);
    FlagTimes times = check_flag(c, bench, ch, wc.after.nominal, d, flag, flag, h.cycle(), RESTART_EXACT, name);
    c.expect(edge_at(h, d + PIN_LATENCY), name + ": no err_o edge at D+3");
    flags += times.flag == flag;
    last_d[ch] = d;
    bench.clear_scripts();
  }

  // LOCK
  h.write_reg(reg::KEY, reg::KEY_LOCK_VALUE);
  const uint32_t held = h.read_reg(REG_CAN_DBT0 + 8);
  h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);
  slverr = h.write_reg(REG_CAN_DBT0 + 8, RATE_500K_2M.data.reg() ^ 0x1);
  c.expect(slverr, "CAN_DBT2 write while locked: no PSLVERR");
  c.expect(h.read_reg(REG_CAN_DBT0 + 8) == held, "CAN_DBT2 changed by a write while locked");
  slverr = h.write_reg(reg::KEY, reg::KEY_OPEN_VALUE);
  c.expect(slverr, "KEY_OPEN while locked: no PSLVERR");
  slverr = h.write_reg(REG_CAN_DBT0 + 8, 0);
  c.expect(slverr && h.read_reg(REG_CAN_DBT0 + 8) == held, "CAN_DBT2 written after KEY_OPEN while locked");
  c.expect(h.read_reg(reg::IRQ_STATUS) & FLM_IRQ_LOCKED_WR, "refused writes while locked did not raise IRQ_LOCKED_WR");
  c.expect(!h.rst_req(), "reset request raised");
  c.take(h.errors);
  result.detail = num(uint64_t(flags)) + " flags on their cycle";
  return result;
}

CanResult canfd_rollback(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  PortBench bench(h);
  std::mt19937_64 rng(options.seed * 1000003u + 83);
  setup(h, MODE_ROLLBACK, c);
  const int ch = 0;
  const RatePair& rate = MIXED_RATES[ch];
  const uint64_t bit = rate.nominal.clocks();
  c.expect(wait_running(h), "main half runs");

  // A ROLLBACK CAUSED ELSEWHERE
  // A retire mismatch starts a rollback while channel 0 is in the data phase of a
  // frame of 64 bytes. The checker copy inverts its TX for four cycles from D, before
  // the re-arm in round 0 and after main_rst_no rises in round 1. The flag starts at
  // the first data bit boundary after D.
  uint64_t last_d = 0;
  for (int round = 0; round < 2; round++) {
    const std::string name = round == 0 ? "in a rollback, before the re-arm" : "in a rollback, after the re-arm";
    const uint64_t not_before = last_d ? last_d + FTTI_CYCLES + 64 : 0;
    if (!c.expect(wait_ready(h, ch, not_before, 60 * bit + FTTI_CYCLES + 20000), name + ": channel not Armed")) break;
    h.run(3000);
    const uint32_t mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    h.write_reg(reg::IRQ_STATUS, FLM_IRQ_ALL);
    bench.clear_scripts();
    const FrameLayout frame = random_frame(rng, 15, 15, round == 1);
    const std::vector<uint64_t> offsets = frame.offsets(rate);
    const uint64_t start = h.cycle() + 20;
    const std::vector<uint64_t> starts = absolute(offsets, start + STAGGER);
    bench.send(ch, frame_wave(frame, offsets, frame.eof_last), start);
    h.run(starts[frame.brs + 1] + rng() % 100 - h.cycle());
    const size_t faults = h.faults.size();
    h.plan_fault({h.cycle(), false, S_RETIRE});
    if (!c.expect(h.run_until(2000, [&] { return h.faults.size() > faults && h.faults.back().diverge_cycle; }),
                  name + ": retire fault not injected"))
      break;
    const uint64_t first_d = h.faults.back().diverge_cycle;
    uint64_t at = first_d + 5;
    if (round == 1) {
      const uint64_t rise = h.main_rst_rise;
      h.run_until(3000, [&] { return h.main_rst_rise != rise && h.main_rst_rise > first_d; });
      at = h.main_rst_rise + 4;
    }
    c.expect(at < starts[frame.crc_delimiter], name + ": stimulus, D after the data phase");
    bench.invert[ch] = {at, at + 3};
    const uint64_t flag = boundary_after(starts, at);
    bench.stop_at_flag(ch, flag);
    h.run(at - std::min(at, h.cycle()) + (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 6) * bit);
    bench.invert[ch] = {};
    const uint64_t d = first_disagreement(bench, ch, start, h.cycle());
    if (!c.expect(d == at, name + ": first CAN disagreement in " + num(d) + ", expected " + num(at))) continue;
    std::printf("  %s: retire divergence in %" PRIu64 ", CAN disagreement in %" PRIu64 "\n", name.c_str(), first_d, d);
    check_passed(c, bench, ch, start, d, name);
    check_flag(c, bench, ch, rate.nominal, d, flag, flag, h.cycle(), round == 0 ? RESTART_EXACT : NO_RESTART, name);
    const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
    const uint32_t now = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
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

  // MASKED CHANNEL
  // After a disagreement in a data bit the channel is masked until STAGGER+2 cycles
  // after its restart pulse. The checker copy goes dominant in the masked time, and
  // then in the cycle before the re-arm (round 0, no effect, and the next frame goes
  // out clean) or in the re-arm cycle (round 1, a second disagreement within the FTTI,
  // CAUSE_CAN_REPEAT).
  for (int round = 0; round < 2; round++) {
    const std::string name = round == 0 ? "masked up to the re-arm" : "masked, dominant in the re-arm cycle";
    setup(h, MODE_ROLLBACK, c);
    if (!c.expect(wait_ready(h, ch, 0, 60 * bit + 20000), name + ": channel not Armed")) break;
    const uint32_t mismatches = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    const FrameLayout frame = random_frame(rng, 8, 12, false);
    const std::vector<uint64_t> offsets = frame.offsets(rate);
    const int k = pick(rng, frame.data_bits);
    bench.clear_scripts();
    const uint64_t start = h.cycle() + 40;
    const Wave flipped = frame_wave(frame, offsets, k, k);
    bench.clear_scripts();
    bench.send(ch, frame_wave(frame, offsets, k), start, &flipped);
    const uint64_t d = start + STAGGER + offsets[k];
    const uint64_t flag = start + STAGGER + offsets[k + 1];
    for (uint64_t masked : {d + 5, flag + 100, flag + FLAG_BITS * bit + 100, flag + (FLAG_BITS + DELIMITER_BITS + 2) * bit}) {
      h.run(masked - h.cycle());
      bench.invert[ch] = {masked, masked};
    }
    h.run_until(20 * bit, [&] { return bench.restart(ch, h.cycle() - 1); });
    const uint64_t restart = h.cycle() - 1;
    if (!c.expect(bench.restart(ch, restart), name + ": no restart pulse")) break;
    const uint64_t rearm = restart + STAGGER + 2;
    const uint64_t probe = round == 0 ? rearm - 1 : rearm;
    bench.invert[ch] = {probe, probe};
    h.run(probe - h.cycle() + (round == 0 ? 40 : (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 2) * bit));
    bench.invert[ch] = {};
    uint64_t dominant = 0;
    for (uint64_t t = d + 1; t <= probe; t++) dominant += !bench.txd(ch, t) && (t < flag || t >= flag + FLAG_BITS * bit);
    c.expect(dominant == 0, name + ": TXD dominant in " + num(dominant) + " cycles outside the flag");
    const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
    const uint32_t now = h.read_reg(reg::CNT_MISMATCH) & 0xffff;
    std::printf("  %s: disagreement in %" PRIu64 ", restart in %" PRIu64 ", checker dominant in %" PRIu64
                ", FAULT_CAUSE %u, CNT_MISMATCH +%u\n",
                name.c_str(), d, restart, probe, cause, now - mismatches);
    c.expect(bench.txd(ch, flag) == 0 && bench.txd(ch, flag - 1) == 1, name + ": flag not from D+" + num(flag - d));
    if (round == 0) {
      c.expect(now == mismatches + 1, name + ": CNT_MISMATCH rose by " + num(now - mismatches) + ", expected 1");
      c.expect(!h.rst_req() && cause == FLM_CAUSE_NONE, name + ": fatal fault, FAULT_CAUSE " + num(cause));
      c.expect(edge_at(h, d + PIN_LATENCY), name + ": no err_o edge at D+3");
      // the next frame goes out clean
      const FrameLayout next = random_frame(rng, 8, 10, true);
      const std::vector<uint64_t> next_offsets = next.offsets(rate);
      const uint64_t next_start = h.cycle() + 20 * bit;
      bench.clear_scripts();
      bench.send(ch, frame_wave(next, next_offsets, next.eof_last), next_start);
      h.run(next_start - h.cycle() + next_offsets.back() + 4 * bit);
      c.expect(first_disagreement(bench, ch, next_start, h.cycle()) == 0, name + ", next frame: the copies disagreed");
      check_passed(c, bench, ch, next_start, h.cycle() - 1, name + ", next frame");
    } else {
      c.expect(h.rst_req() && cause == FLM_CAUSE_CAN_REPEAT,
               name + ": FAULT_CAUSE " + num(cause) + ", expected CAUSE_CAN_REPEAT");
      const uint64_t rise = reset_request_from(bench, d, h.cycle());
      c.expect(rise == probe + PIN_LATENCY,
               name + ": rst_req_o rose in " + num(rise) + ", expected D+3 of the second disagreement in " + num(probe));
      // no frame on the bus, so the flag only has to start within one bit
      check_flag(c, bench, ch, rate.nominal, probe, probe + 1, probe + bit, h.cycle(), NO_RESTART, name);
    }
  }
  bench.clear_scripts();

  // COPIES THAT GO ON THROUGH THE FLAG
  // The checker copy inverts one data bit and both copies then send the rest of the
  // frame, so that their agreed edges go on during the flag. The flag still lasts six
  // nominal bit times from the first boundary after D, and the restart comes at bus idle.
  uint64_t stretched = 0;
  {
    const std::string name = "copies that go on sending after a data bit disagreement";
    setup(h, MODE_ROLLBACK, c);
    if (c.expect(wait_ready(h, ch, 0, 60 * bit + 20000), name + ": channel not Armed")) {
      const FrameLayout frame = random_frame(rng, 12, 15, false);
      const std::vector<uint64_t> offsets = frame.offsets(rate);
      const int k = frame.data_bits[rng() % (frame.data_bits.size() / 4)];
      bench.clear_scripts();
      const uint64_t start = h.cycle() + 40;
      const Wave clean = frame_wave(frame, offsets, frame.eof_last);
      const Wave flipped = frame_wave(frame, offsets, frame.eof_last, k);
      bench.send(ch, clean, start, &flipped);
      const uint64_t d = start + STAGGER + offsets[k];
      const uint64_t flag = start + STAGGER + offsets[k + 1];
      h.run(start + STAGGER + offsets.back() - h.cycle() + (FLAG_BITS + DELIMITER_BITS + IDLE_BITS + 4) * bit + 64);
      const uint64_t first = first_disagreement(bench, ch, start, h.cycle());
      if (c.expect(first == d, name + ": first disagreement in " + num(first) + ", expected " + num(d))) {
        check_passed(c, bench, ch, start, d, name);
        check_flag(c, bench, ch, rate.nominal, d, flag, flag, h.cycle(), RESTART_EXACT, name);
        uint64_t dominant = 0, last_edge = 0;
        for (uint64_t t = flag; t < h.cycle() && !bench.txd(ch, t); t++) dominant++;
        for (uint64_t t = flag; t < flag + dominant; t++)
          if (bench.main_tx(ch, t - STAGGER) != bench.main_tx(ch, t - STAGGER - 1) &&
              bench.chk_tx(ch, t) != bench.chk_tx(ch, t - 1) && bench.main_tx(ch, t - STAGGER) == bench.chk_tx(ch, t))
            last_edge = t;
        std::printf("  %s: TXD dominant for %" PRIu64 " cycles from the flag start, six bits are %" PRIu64
                    ", last agreed edge of the copies in flag+%" PRIu64 ", their frame ends in flag+%" PRIu64 "\n",
                    name.c_str(), dominant, FLAG_BITS * bit, last_edge ? last_edge - flag : 0,
                    start + STAGGER + offsets.back() - flag);
        stretched = dominant;
      }
      bench.clear_scripts();
    }
  }

  // REPEAT WINDOW
  // Two disagreements in data bits of two FD frames, gap cycles apart. The second is
  // fatal (CAUSE_CAN_REPEAT) only while gap < FTTI, on the same channel.
  struct RepeatCase {
    uint64_t gap;
    uint32_t ftti;
    int second_channel;
  };
  const std::vector<RepeatCase> repeats = {{5999, 6000, 0}, {6000, 6000, 0}, {3000, 6000, 1}};
  for (const RepeatCase& rc : repeats) {
    const int sc = rc.second_channel;
    const std::string name = "gap " + num(rc.gap) + " with FTTI " + num(rc.ftti) + ", second on ch" + num(uint64_t(sc));
    setup(h, MODE_ROLLBACK, c);
    h.write_reg(reg::FTTI, rc.ftti);
    bench.clear_scripts();
    if (!c.expect(wait_ready(h, 0, 0, 60 * bit + 20000), name + ": channel not Armed")) continue;
    const FrameLayout first_frame = random_frame(rng, 8, 10, false);
    const FrameLayout second_frame = random_frame(rng, 8, 10, false);
    const std::vector<uint64_t> first_offsets = first_frame.offsets(rate);
    const std::vector<uint64_t> second_offsets = second_frame.offsets(MIXED_RATES[sc]);
    const uint64_t start = h.cycle() + 40;
    const int k1 = pick(rng, first_frame.data_bits);
    const int k2 = pick(rng, second_frame.data_bits);
    bench.send(0, frame_wave(first_frame, first_offsets, first_frame.eof_last), start);
    const uint64_t d = start + STAGGER + first_offsets[k1];
    bench.invert[0] = {d, d + 3};
    bench.stop_at_flag(0, start + STAGGER + first_offsets[k1 + 1]);
    const uint64_t second = d + rc.gap;
    const uint64_t next = second - STAGGER - second_offsets[k2];
    h.run(next - 100 - h.cycle());
    c.expect((h.read_reg(reg::STATUS) >> (FLM_STATUS_CAN_ARMED_SHIFT + sc)) & 1,
             name + ": channel not Armed before the second frame");
    bench.clear_scripts();
    bench.send(sc, frame_wave(second_frame, second_offsets, second_frame.eof_last), next);
    bench.invert[sc] = {second, second + 3};
    bench.stop_at_flag(sc, next + STAGGER + second_offsets[k2 + 1]);
    h.run(second - h.cycle() + 30 * bit);
    bench.invert[sc] = {};
    bench.invert[0] = {};
    const uint64_t first = first_disagreement(bench, 0, start, h.cycle());
    const uint64_t later = first_disagreement(bench, sc, d + 4, h.cycle());
    if (!c.expect(first == d && later == second, name + ": the copies disagreed in " + num(first) + " and " +
                                                     num(later) + ", expected D and D+gap"))
      continue;
    const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
    const bool expect_fatal = rc.gap < rc.ftti && sc == 0;
    std::printf("  %s: second disagreement %s, FAULT_CAUSE %u\n", name.c_str(), h.rst_req() ? "fatal" : "recovered",
                cause);
    if (expect_fatal)
      c.expect(h.rst_req() && cause == FLM_CAUSE_CAN_REPEAT, name + ": FAULT_CAUSE " + num(cause) + ", expected CAUSE_CAN_REPEAT");
    else
      c.expect(!h.rst_req() && cause == FLM_CAUSE_NONE, name + ": the second disagreement was fatal, FAULT_CAUSE " + num(cause));
    c.expect(edge_at(h, second + PIN_LATENCY), name + ": no err_o edge at the second D+3");
    const uint64_t flag = second + MIXED_RATES[sc].data.clocks();
    c.expect(bench.txd(sc, flag) == 0 && bench.txd(sc, flag - 1) == 1,
             name + ": second flag not one data bit after the second disagreement");
  }
  bench.clear_scripts();
  c.take(h.errors);
  result.detail = "flag of six bits lasted " + num(stretched) + " cycles with copies that go on sending";
  return result;
}

CanResult canfd_failsilent(const HarnessOptions& options) {
  CanResult result;
  Check c{result, ""};
  Harness h(options);
  if (!h.ok()) {
    c.expect(false, h.load_error());
    return result;
  }
  PortBench bench(h);
  std::mt19937_64 rng(options.seed * 1000003u + 97);

  // ONE CHANNEL
  // A disagreement in the data phase is fatal: the flag one bit later, rst_req_o in
  // D+3, CAUSE_CAN_FAILSILENT, and the channel recessive after its flag without a
  // restart.
  struct SilentCase {
    int channel;
    bool brs;
  };
  for (const SilentCase& sc : {SilentCase{0, false}, SilentCase{2, true}}) {
    setup(h, MODE_FAIL_SILENT, c);
    const RatePair& rate = MIXED_RATES[sc.channel];
    const FrameLayout frame = random_frame(rng, 8, 12, sc.channel == 2);
    OwnCase oc;
    oc.ch = sc.channel;
    oc.frame = &frame;
    oc.rate = rate;
    oc.k = sc.brs ? frame.brs : pick(rng, frame.data_bits);
    oc.flip_main = rng() & 1;
    oc.name = "fail-silent ch" + num(uint64_t(sc.channel)) + (sc.brs ? " BRS" : " data bit ") +
              (sc.brs ? "" : num(uint64_t(oc.k))) + ", " + rate.name;
    if (!c.expect(wait_ready(h, sc.channel, 0, 60 * 160 + 20000), oc.name + ": channel not Armed")) continue;
    OwnOutcome out = own_disagreement(h, bench, c, oc, NO_RESTART);
    if (!out.d) continue;
    h.run(20 * rate.nominal.clocks());
    uint64_t dominant = 0;
    for (uint64_t t = out.flag + FLAG_BITS * rate.nominal.clocks(); t < h.cycle(); t++) dominant += !bench.txd(oc.ch, t);
    c.expect(dominant == 0, oc.name + ": TXD dominant after the flag");
    const uint64_t rise = reset_request_from(bench, out.start, h.cycle());
    c.expect(rise == out.d + PIN_LATENCY,
             oc.name + ": rst_req_o rose in " + num(rise) + ", expected D+3 (" + num(out.d + PIN_LATENCY) + ")");
    const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
    c.expect(cause == FLM_CAUSE_CAN_FAILSILENT, oc.name + ": FAULT_CAUSE " + num(cause) + ", expected CAUSE_CAN_FAILSILENT");
    const uint32_t irq = h.read_reg(reg::IRQ_STATUS);
    c.expect((irq & FLM_IRQ_CAN) && (irq & FLM_IRQ_FATAL), oc.name + ": IRQ_CAN and IRQ_FATAL not both set");
  }

  // THE OTHER CHANNELS IN THEIR DATA PHASES
  // Channel 1 disagrees while the others are in the data phases of their frames. The
  // fatal fault is seen in D+3, and every other channel goes recessive from its next
  // bit boundary, a data bit boundary.
  setup(h, MODE_FAIL_SILENT, c);
  bool ready = true;
  for (int ch = 0; ch < CAN_CHANNELS; ch++) ready &= wait_ready(h, ch, 0, 60 * 160 + 20000);
  c.expect(ready, "others: channels not Armed");
  std::array<FrameLayout, CAN_CHANNELS> frames;
  std::array<std::vector<uint64_t>, CAN_CHANNELS> starts;
  for (int ch = 0; ch < CAN_CHANNELS; ch++) frames[ch] = random_frame(rng, 15, 15, ch == 3);
  const std::vector<uint64_t> offsets1 = frames[1].offsets(MIXED_RATES[1]);
  const int k = frames[1].data_bits[frames[1].data_bits.size() / 2 + rng() % 64];
  const uint64_t start1 = h.cycle() + 40 + 6000;
  const uint64_t d = start1 + STAGGER + offsets1[k];
  const uint64_t fatal = d + PIN_LATENCY;
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    const std::vector<uint64_t> offsets = frames[ch].offsets(MIXED_RATES[ch]);
    // the others are in data bit brs+20+ch at the fatal fault, a few cycles into it
    const uint64_t start = ch == 1 ? start1 : fatal - STAGGER - offsets[frames[ch].brs + 20 + ch] - uint64_t(ch);
    starts[ch] = absolute(offsets, start + STAGGER);
    const Wave clean = frame_wave(frames[ch], offsets, frames[ch].eof_last);
    if (ch == 1) {
      const Wave flipped = frame_wave(frames[ch], offsets, frames[ch].eof_last, k);
      bench.send(ch, clean, start, &flipped);
      bench.stop_at_flag(ch, start + STAGGER + offsets[k + 1]);
    } else {
      bench.send(ch, clean, start);
    }
  }
  uint64_t end = 0;
  for (int ch = 0; ch < CAN_CHANNELS; ch++) end = std::max(end, starts[ch].back());
  h.run(end - h.cycle() + 20 * 160);
  const uint64_t last = h.cycle() - 1;
  const uint64_t first = first_disagreement(bench, 1, starts[1].front(), last);
  c.expect(first == d, "others ch1: first disagreement in " + num(first) + ", expected " + num(d));
  check_flag(c, bench, 1, MIXED_RATES[1].nominal, d, starts[1][k + 1], starts[1][k + 1], last + 1, NO_RESTART,
             "others ch1");
  const uint64_t rise = reset_request_from(bench, starts[1].front(), h.cycle());
  c.expect(rise == fatal, "others: rst_req_o rose in " + num(rise) + ", expected D+3 (" + num(fatal) + ")");
  const uint32_t cause = h.read_reg(reg::FAULT_CAUSE) & FLM_CAUSE_MASK;
  c.expect(cause == FLM_CAUSE_CAN_FAILSILENT, "others: FAULT_CAUSE " + num(cause) + ", expected CAUSE_CAN_FAILSILENT");
  for (int ch = 0; ch < CAN_CHANNELS; ch++) {
    if (ch == 1) continue;
    const std::string name = "others ch" + num(uint64_t(ch));
    // a boundary in the fatal cycle itself may count as the next one or not
    const uint64_t next = boundary_after(starts[ch], fatal - 1);
    const uint64_t after = boundary_after(starts[ch], fatal);
    check_passed(c, bench, ch, starts[ch].front(), next - 1, name);
    uint64_t dominant = 0, at = 0;
    for (uint64_t t = after; t <= last; t++) {
      if (!bench.txd(ch, t) && !at) at = t;
      dominant += !bench.txd(ch, t);
    }
    c.expect(dominant == 0, name + ": TXD dominant in " + num(dominant) + " cycles from the first bit boundary after "
                                   "the fatal fault (" + num(after) + "), first " + num(at));
    uint64_t pulses = 0;
    for (uint64_t t = starts[ch].front(); t <= last; t++) pulses += bench.restart(ch, t);
    c.expect(pulses == 0, name + ": copies restarted after the fatal fault");
    std::printf("  %s: fatal fault in %" PRIu64 ", next data bit boundary %" PRIu64 "\n", name.c_str(), fatal, after);
  }
  bench.clear_scripts();
  c.take(h.errors);
  result.detail = "3 fatal disagreements";
  return result;
}
