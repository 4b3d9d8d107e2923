#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "can.h"
#include "harness.h"

// FRAMES
enum class FdField {
  SOF,
  ID,
  SRR,
  IDE,
  EXT_ID,
  RTR,  // RRS in an FD frame
  FDF,  // r0 of a classical base frame, r1 of a classical extended frame
  RES,
  BRS,
  ESI,
  DLC,
  DATA,
  STUFF,  // dynamic stuff bit, indexed by its order in the frame
  STUFF_COUNT,
  FIXED_STUFF,
  CRC,
  CRC_DELIMITER,
  ACK_SLOT,
  ACK_DELIMITER,
  END_OF_FRAME,
};
const char* field_name(FdField field);

struct FdFrame {
  uint32_t id = 0;
  bool extended = false;
  bool fd = true;
  bool brs = true;
  bool esi = false;
  bool remote = false;  // classical frames only
  int dlc = 0;
  std::vector<uint8_t> data;
};

int frame_bytes(int dlc, bool fd);
// smallest DLC that carries at least this many bytes
int dlc_for(int bytes);
// An FD or classical data frame with a data pattern drawn from pattern
FdFrame fd_frame(uint32_t id, int bytes, bool brs, bool extended = false, uint32_t pattern = 1);
FdFrame classical_frame(uint32_t id, int bytes, bool extended = false, uint32_t pattern = 1);
bool same_frame(const FdFrame& a, const FdFrame& b);
std::string frame_text(const FdFrame& frame);

struct FdBit {
  int value;
  FdField field;
  int index;
};

// Bits of a frame from SOF to the last EOF bit, stuff bits included
struct FdBits {
  std::vector<FdBit> bits;
  int brs = -1;  // BRS of an FD frame with BRS set, where the data set takes over
  int crc_delimiter = 0;
  int arbitration_last = 0;
  int dynamic_stuff = 0;
  int crc_width = 15;
  uint32_t crc = 0;
  int find(FdField field, int index) const;
  // the bit is timed by the data set up to its sample point
  bool data_bit(int k) const { return brs >= 0 && k > brs && k <= crc_delimiter; }
};
FdBits frame_bits(const FdFrame& frame);

// ISO 11898-1:2015 CRCs over a bit list, first bit first, from the standard's
// initial value (a 1 in the top bit of CRC-17 and CRC-21) or a chosen one
uint32_t crc_bits(const std::vector<int>& bits, int width);
uint32_t crc_bits(const std::vector<int>& bits, int width, uint32_t init);

// BIT TIMING
struct FdTiming {
  int brp = 4, prop = 6, phase1 = 3, phase2 = 3, sjw = 0;
  int quantum() const { return brp + 1; }
  int clocks() const { return quantum() * (4 + prop + phase1 + phase2); }
  int sample() const { return quantum() * (3 + prop + phase1) - 1; }  // clock index in the bit
  int phase2_clocks() const { return quantum() * (phase2 + 1); }
  int sjw_clocks() const { return quantum() * (sjw + 1); }
  uint32_t reg() const;
};

struct FdRates {
  std::string name;
  FdTiming nominal, data;
  // bit lengths where the set switches, from the first clock of the bit
  int brs_clocks() const { return nominal.sample() + 1 + data.phase2_clocks(); }
  int crc_delimiter_clocks() const { return data.sample() + 1 + nominal.phase2_clocks(); }
};
FdRates rates_500k_2m();
FdRates rates_1m_5m();
FdRates rates_1m_8m();

// CONTROLLER
// A CAN FD controller at the bit level, for the two copies of a channel and for
// the other nodes: arbitration, ACK, active error flags, retransmission and
// transmitter delay compensation in the data phase. It keeps no error counters.
class FdNode {
 public:
  explicit FdNode(const FdRates& rates, const std::string& name = "node");
  void set_rates(const FdRates& rates) { rates_ = rates; }
  void queue(const FdFrame& frame, uint64_t start) { pending_.push_back({frame, start}); }
  // Invert one bit of the next frame on the bus, sent or received
  void flip(FdField field, int index) { flip_ = {true, field, index}; }
  // Invert the first bit, of any kind, that starts at or after a cycle
  void flip_at(uint64_t cycle) {
    flip_cycle_ = cycle;
    flip_by_cycle_ = true;
  }
  // Start an error flag after sampling this bit of the next frame on the bus
  void error_at(FdField field, int index) { error_plan_ = {true, field, index}; }
  // Take this bit of the next received frame inverted, as an upset of the receive path
  void upset_rx(FdField field, int index) { rx_upset_ = {true, field, index}; }
  int rx_upsets = 0;
  // Recessive bits after which a pending frame starts: 10 starts it in the third
  // bit of intermission, as a node whose timing leads by nearly a bit would
  int start_after = 11;
  void clock(uint64_t cycle, int rx, bool restart);
  int tx() const { return forced_ ? 0 : tx_; }
  size_t pending() const { return pending_.size(); }
  bool quiet() const { return state_ == State::WAIT && tx_ == 1 && !forced_; }
  bool in_data_set() const { return data_set_; }
  bool sending() const { return state_ == State::SEND; }
  bool receiving() const { return state_ == State::RECEIVE; }
  const std::string& name() const { return name_; }
  bool acknowledge = true;  // drive the ACK slot and error flags
  // Clocks by which the ACK of a received frame is moved from this node's own
  // ACK slot, negative for an earlier one
  int ack_delay = 0;
  // Dominant TX for a number of clocks from a cycle, whatever the node sends
  void glitch(uint64_t first, uint64_t clocks) {
    glitch_first_ = first;
    glitch_end_ = first + clocks;
  }
  bool listen_only = false;

  // RECORDS
  struct Received {
    FdFrame frame;
    uint64_t sof;
  };
  struct BitStart {
    uint64_t cycle;
    FdField field;
    int index;
    bool data;  // timed by the data set from its first clock
    bool own;   // a bit this node sends
  };
  std::vector<FdFrame> sent;
  std::vector<Received> received;
  std::vector<BitStart> bit_starts;  // bits of own frames, and of received frames up to the CRC delimiter
  std::vector<uint64_t> flag_starts, sof_cycles;
  std::vector<bool> joined;  // the frame of each SOF cycle started on another node's SOF
  std::vector<uint64_t> flipped_bits;  // first clock of each flipped bit
  std::vector<std::string> flipped_states;  // what the node was doing in it
  std::vector<int> flipped_recessive;       // recessive nominal bits counted before it
  int errors = 0, lost_arbitration = 0;
  int tdc_clocks = -1;  // last transmitter delay measured, from TX to RX
  std::string last_error;
  struct Resync {
    uint64_t cycle;
    int position;  // bit of the frame, stuff bits included
    int shift;     // clocks the bit grid moved
  };
  std::vector<Resync> resyncs;

 private:
  enum class State { WAIT, SEND, RECEIVE, FLAG, DELIMITER };
  struct Job {
    FdFrame frame;
    uint64_t start;
  };
  struct Plan {
    bool armed = false;
    FdField field = FdField::SOF;
    int index = 0;
  };
  struct Check {
    uint64_t cycle;
    int value;
  };

  void begin_bit(uint64_t cycle);
  void next_bit(uint64_t cycle);
  bool ready(uint64_t cycle) const;
  void sample(int rx);
  void start_frame(uint64_t cycle, bool send);
  void fail(const std::string& why);
  void end_frame();
  void take_bit(int value);
  void next_field();
  void set_bit_length(bool data);

  FdRates rates_;
  std::string name_;
  std::deque<Job> pending_;
  Plan flip_, error_plan_, rx_upset_;
  uint64_t flip_cycle_ = 0;
  bool flip_by_cycle_ = false;
  bool send_sof_ = true;
  State state_ = State::WAIT;
  uint64_t glitch_first_ = 0, glitch_end_ = 0;
  uint64_t ack_from_ = 0, ack_to_ = 0;  // a moved ACK
  bool forced_ = false;  // TX dominant for a moved ACK or a glitch in the next cycle
  void step(uint64_t cycle, int rx, bool restart);
  int tx_ = 1, last_tx_ = 1, last_rx_ = 1;
  int sampled_rx_ = 1;         // RX at the last sample point
  bool synchronized_ = false;  // a synchronization since the last sample point
  bool integrated_ = false;
  bool idle_at_start_ = false;  // the bus was idle at the start of this bit
  int recessive_ = 0;
  // bit clock: count is the clock index of the current cycle in its bit
  int count_ = 0, sample_at_ = 0, end_at_ = 0;
  bool data_set_ = false;
  bool error_pending_ = false;
  int flag_bits_ = 0;

  // the frame on the bus
  FdBits out_;  // own frame while sending
  int position_ = 0;  // bit of the frame now on the bus, stuff bits included
  bool sent_flipped_ = false;
  int current_value_ = 1;
  FdField current_field_ = FdField::SOF;
  int current_index_ = 0;
  uint64_t res_fall_ = 0;
  std::deque<Check> checks_;  // secondary sample points of own data bits

  // receive side
  std::vector<int> header_;  // destuffed bits from SOF to the end of the data field
  std::vector<int> crc_input_;
  std::vector<int> crc_seen_;
  int run_value_ = -1, run_length_ = 0, dynamic_stuff_ = 0, fixed_stuff_ = 0;
  int stuff_count_bits_ = 0, stuff_count_value_ = 0, crc_taken_ = 0, since_fixed_ = 0;
  int ack_bit_ = 0, eof_bits_ = 0;
  bool ide_ = false, fd_ = false, rtr_ = false, brs_ = false;
  int data_bytes_ = -1;
  bool crc_ok_ = false;
  FdField next_field_ = FdField::SOF;
  int next_index_ = 0;
  bool next_stuff_ = false, next_fixed_ = false;
  uint64_t sof_cycle_ = 0;
};

// BUS
// One channel's bus: wired-AND of the block's TXD, delayed by the transceiver,
// and every other node, with can_rxd_i the bus delayed by the rest of the loop.
class FdBus {
 public:
  explicit FdBus(int loop_delay = 14);
  void clock(int txd, int others);
  int bus() const { return bus_; }
  int rxd() const { return to_rxd_.front(); }

 private:
  std::deque<int> to_bus_, to_rxd_;
  int bus_ = 1;
};

// SIGROK
struct SigrokFrame {
  uint32_t id = 0;
  std::vector<uint8_t> data;
  bool fd = false;
  bool clean = false;  // ACK and EOF without a warning
};
struct SigrokRead {
  bool ran = false;
  std::string error;
  int pieces = 0, flagged = 0;
  std::vector<SigrokFrame> frames;
  struct Span {
    uint64_t first, last;  // first falling edge and last rising edge of RXD
    int frames, clean;
  };
  std::vector<Span> spans;
  // the piece that holds an RXD cycle, or null
  const Span* span_at(uint64_t cycle) const {
    for (const Span& span : spans)
      if (cycle >= span.first && cycle <= span.last) return &span;
    return nullptr;
  }
};
// The decoder's own reading of a frame's bit list: false when it cannot place
// the fields, with the reason
bool sigrok_can_read(const FdFrame& frame, const FdRates& rates, std::string* reason);
// sigrok-cli's CAN decoder over one channel's RXD in a capture of one time unit
// per clock, cut at every run of ten recessive nominal bits
SigrokRead sigrok_read(const std::string& vcd, int channel, const FdRates& rates);

// BENCH
// FD copies, other nodes, a bus and a decoder on the chosen channels of a
// harness. The copies replace the harness's classical copies there, and the
// checker copy gets every frame and restart STAGGER cycles after the main copy.
class FdBench {
 public:
  FdBench(Harness& h, const FdRates& rates, uint32_t channels, const std::string& vcd, int loop_delay = 14);
  ~FdBench();
  FdBench(const FdBench&) = delete;
  FdBench& operator=(const FdBench&) = delete;

  struct Channel {
    FdNode main, checker, third, decoder;
    std::vector<FdNode> others;
    FdBus bus;
    bool used = false;
    Channel(const FdRates& rates, int loop_delay);
  };
  Channel& channel(int c) { return *channels_[c]; }
  // CAN_BTc and CAN_DBTc of the channel, and the harness's nominal bit time
  void write_timing(int c);
  // A frame on every copy, the checker and the third STAGGER cycles after the main copy
  void queue(int c, const FdFrame& frame, uint64_t start);
  void flip(int c, bool main, FdField field, int index) { (main ? channel(c).main : channel(c).checker).flip(field, index); }
  // Another node on the bus of channel c, returned by its number
  int add_node(int c);
  FdNode& node(int c, int n) { return channel(c).others[n]; }
  const FdRates& rates() const { return rates_; }
  // Every copy and node quiet with nothing pending, and the decoder between frames
  bool settled(int c) const;
  void close_vcd() { vcd_.close(); }
  const std::string& vcd_path() const { return vcd_path_; }

  // TRANSMIT DELAY
  // A change of the main TX while the channel passes the copies, and the clocks
  // until TXD takes the same value
  struct Delay {
    uint64_t edges = 0, data_edges = 0;
    int min = 1 << 30, max = -1;
    std::vector<uint64_t> off;  // cycles of main TX edges not seen 2 clocks later
  };
  Delay delay[CAN_CHANNELS];

  // TRACE
  struct Sample {
    uint8_t txd = 0xf, main_tx = 0xf, chk_tx = 0xf, thd_tx = 0xf, rxd = 0xf, main_data = 0;
  };
  const Sample& at(uint64_t cycle) const {
    static const Sample idle;
    return cycle < trace_.size() ? trace_[cycle] : idle;
  }
  int txd(int c, uint64_t t) const { return (at(t).txd >> c) & 1; }
  int main_tx(int c, uint64_t t) const { return (at(t).main_tx >> c) & 1; }
  int chk_tx(int c, uint64_t t) const { return (at(t).chk_tx >> c) & 1; }
  int thd_tx(int c, uint64_t t) const { return (at(t).thd_tx >> c) & 1; }
  // the third copies take part in the transmit delay check, as in voting
  bool voting = false;

 private:
  void drive(bool main, BitVec& can);
  void record(uint64_t cycle, const BlockIn& in, const BlockOut& out);
  uint32_t rxd(uint32_t harness_rxd) const;

  Harness& h_;
  FdRates rates_;
  uint32_t mask_;
  std::vector<std::unique_ptr<Channel>> channels_;
  std::function<void(bool, BitVec&, BitVec&, BitVec&, BitVec&, BitVec&)> previous_port_;
  std::function<void(uint64_t, const BlockIn&, const BlockOut&)> previous_cycle_;
  std::function<uint32_t(uint32_t)> previous_rxd_;
  std::function<void(uint32_t&)> previous_thd_;
  std::vector<Sample> trace_;
  std::array<bool, CAN_CHANNELS> blocked_{};  // from a disagreement to the re-arm
  std::array<uint64_t, CAN_CHANNELS> rearm_{};
  PinVcd vcd_;
  std::string vcd_path_;
};
