#include "canfd.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "flm_regs.h"

namespace {

constexpr uint32_t CAN_DBT0 = 0x0A0;
constexpr int FLAG_BITS = 6;
constexpr int DELIMITER_BITS = 8;
constexpr int EOF_BITS = 7;

// FD_TRACE=1 prints the events of every controller model
bool trace_on() {
  static const bool on = std::getenv("FD_TRACE") != nullptr;
  return on;
}

}  // namespace

const char* field_name(FdField field) {
  static const char* const names[] = {"SOF",  "ID",          "SRR",         "IDE",           "extended ID",
                                      "RTR",  "FDF",         "res",         "BRS",           "ESI",
                                      "DLC",  "data",        "stuff bit",   "stuff count",   "fixed stuff bit",
                                      "CRC",  "CRC delimiter", "ACK slot", "ACK delimiter", "EOF"};
  return names[int(field)];
}

// FRAMES
int frame_bytes(int dlc, bool fd) {
  static const int lengths[16] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 20, 24, 32, 48, 64};
  if (!fd) return std::min(dlc, 8);
  return lengths[dlc & 15];
}

int dlc_for(int bytes) {
  for (int dlc = 0; dlc < 16; dlc++)
    if (frame_bytes(dlc, true) >= bytes) return dlc;
  return 15;
}

static std::vector<uint8_t> pattern_bytes(int count, uint32_t pattern) {
  std::vector<uint8_t> data;
  uint32_t state = pattern * 2654435761u + 12345u;
  for (int i = 0; i < count; i++) {
    state = state * 1103515245u + 12345u;
    data.push_back(uint8_t(state >> 16));
  }
  return data;
}

FdFrame fd_frame(uint32_t id, int bytes, bool brs, bool extended, uint32_t pattern) {
  FdFrame frame;
  frame.id = id;
  frame.extended = extended;
  frame.fd = true;
  frame.brs = brs;
  frame.dlc = dlc_for(bytes);
  frame.data = pattern_bytes(frame_bytes(frame.dlc, true), pattern);
  return frame;
}

FdFrame classical_frame(uint32_t id, int bytes, bool extended, uint32_t pattern) {
  FdFrame frame;
  frame.id = id;
  frame.extended = extended;
  frame.fd = false;
  frame.brs = false;
  frame.dlc = bytes;
  frame.data = pattern_bytes(bytes, pattern);
  return frame;
}

bool same_frame(const FdFrame& a, const FdFrame& b) {
  return a.id == b.id && a.extended == b.extended && a.fd == b.fd && (!a.fd || a.brs == b.brs) &&
         a.remote == b.remote && a.dlc == b.dlc && a.data == b.data;
}

std::string frame_text(const FdFrame& frame) {
  char text[96];
  std::snprintf(text, sizeof text, "%s %s id %x, %d bytes%s", frame.fd ? "FD" : "classical",
                frame.extended ? "extended" : "base", frame.id, int(frame.data.size()),
                frame.fd ? (frame.brs ? ", BRS" : ", no BRS") : "");
  return text;
}

uint32_t crc_bits(const std::vector<int>& bits, int width) {
  return crc_bits(bits, width, width == 15 ? 0 : 1u << (width - 1));
}

uint32_t crc_bits(const std::vector<int>& bits, int width, uint32_t init) {
  uint32_t mask = (1u << width) - 1;
  uint32_t poly = (width == 15 ? 0x4599u : width == 17 ? 0x3685Bu : 0x302899u) & mask;
  uint32_t crc = init;
  for (int bit : bits) {
    uint32_t feedback = (uint32_t(bit) ^ (crc >> (width - 1))) & 1;
    crc = (crc << 1) & mask;
    if (feedback) crc ^= poly;
  }
  return crc;
}

static int gray_count(int stuff) {
  int count = stuff & 7;
  int gray = count ^ (count >> 1);
  int parity = __builtin_popcount(unsigned(gray)) & 1;
  return gray << 1 | parity;
}

int FdBits::find(FdField field, int index) const {
  for (size_t k = 0; k < bits.size(); k++)
    if (bits[k].field == field && bits[k].index == index) return int(k);
  return -1;
}

FdBits frame_bits(const FdFrame& frame) {
  std::vector<FdBit> head;
  auto put = [&](uint32_t value, int width, FdField field) {
    for (int i = width - 1; i >= 0; i--) head.push_back({int((value >> i) & 1), field, width - 1 - i});
  };
  bool fd = frame.fd;
  int rtr = fd ? 0 : frame.remote;

  // arbitration and control fields
  head.push_back({0, FdField::SOF, 0});
  if (frame.extended) {
    put(frame.id >> 18, 11, FdField::ID);
    put(1, 1, FdField::SRR);
    put(1, 1, FdField::IDE);
    put(frame.id & 0x3ffff, 18, FdField::EXT_ID);
    put(rtr, 1, FdField::RTR);
    put(fd, 1, FdField::FDF);
    put(0, 1, FdField::RES);
  } else {
    put(frame.id & 0x7ff, 11, FdField::ID);
    put(rtr, 1, FdField::RTR);
    put(0, 1, FdField::IDE);
    put(fd, 1, FdField::FDF);
    if (fd) put(0, 1, FdField::RES);
  }
  if (fd) {
    put(frame.brs, 1, FdField::BRS);
    put(frame.esi, 1, FdField::ESI);
  }
  put(uint32_t(frame.dlc), 4, FdField::DLC);
  int bytes = frame.remote && !fd ? 0 : frame_bytes(frame.dlc, fd);
  for (int i = 0; i < bytes; i++) put(i < int(frame.data.size()) ? frame.data[i] : 0, 8, FdField::DATA);
  for (size_t k = 0; k < head.size(); k++)
    if (head[k].field == FdField::DATA) head[k].index = int(k) - int(head.size()) + 8 * bytes;

  // dynamic stuffing
  FdBits out;
  std::vector<int> plain;
  int run = 0, value = -1;
  auto stuffed = [&](const FdBit& bit, bool last) {
    out.bits.push_back(bit);
    run = bit.value == value ? run + 1 : 1;
    value = bit.value;
    if (run == 5 && !(fd && last)) {
      value = !value;
      out.bits.push_back({value, FdField::STUFF, out.dynamic_stuff++});
      run = 1;
    }
  };
  for (size_t k = 0; k < head.size(); k++) {
    plain.push_back(head[k].value);
    stuffed(head[k], k + 1 == head.size());
  }

  // CRC field
  if (!fd) {
    out.crc_width = 15;
    out.crc = crc_bits(plain, 15);
    for (int i = 14; i >= 0; i--) stuffed({int((out.crc >> i) & 1), FdField::CRC, 14 - i}, false);
  } else {
    out.crc_width = bytes <= 16 ? 17 : 21;
    std::vector<FdBit> tail;
    int count = gray_count(out.dynamic_stuff);
    for (int i = 3; i >= 0; i--) tail.push_back({(count >> i) & 1, FdField::STUFF_COUNT, 3 - i});
    std::vector<int> input;
    for (const FdBit& bit : out.bits) input.push_back(bit.value);
    for (const FdBit& bit : tail) input.push_back(bit.value);
    out.crc = crc_bits(input, out.crc_width);
    for (int i = out.crc_width - 1; i >= 0; i--)
      tail.push_back({int((out.crc >> i) & 1), FdField::CRC, out.crc_width - 1 - i});
    int fixed = 0;
    out.bits.push_back({!out.bits.back().value, FdField::FIXED_STUFF, fixed++});
    for (size_t j = 0; j < tail.size(); j++) {
      out.bits.push_back(tail[j]);
      if ((j + 1) % 4 == 0 && j + 1 < tail.size())
        out.bits.push_back({!tail[j].value, FdField::FIXED_STUFF, fixed++});
    }
  }

  // fixed form
  out.crc_delimiter = int(out.bits.size());
  out.bits.push_back({1, FdField::CRC_DELIMITER, 0});
  out.bits.push_back({1, FdField::ACK_SLOT, 0});
  out.bits.push_back({1, FdField::ACK_DELIMITER, 0});
  for (int i = 0; i < EOF_BITS; i++) out.bits.push_back({1, FdField::END_OF_FRAME, i});
  out.arbitration_last = out.find(FdField::RTR, 0);
  if (fd && frame.brs) out.brs = out.find(FdField::BRS, 0);
  return out;
}

// BIT TIMING
uint32_t FdTiming::reg() const {
  return uint32_t(sjw) << FLM_CAN_BT_SJW_SHIFT | uint32_t(phase2) << FLM_CAN_BT_PHASE2_SHIFT |
         uint32_t(phase1) << FLM_CAN_BT_PHASE1_SHIFT | uint32_t(prop) << FLM_CAN_BT_PROP_SHIFT |
         uint32_t(brp) << FLM_CAN_BT_BRP_SHIFT;
}

FdRates rates_500k_2m() { return {"500 kbit/s with 2 Mbit/s", {9, 6, 3, 3, 0}, {1, 9, 4, 3, 3}}; }
FdRates rates_1m_5m() { return {"1 Mbit/s with 5 Mbit/s", {4, 6, 3, 3, 0}, {0, 6, 3, 3, 3}}; }
FdRates rates_1m_8m() { return {"1 Mbit/s with 8 Mbit/s", {4, 6, 3, 3, 0}, {0, 2, 2, 2, 1}}; }

// CONTROLLER
FdNode::FdNode(const FdRates& rates, const std::string& name) : rates_(rates), name_(name) {
  set_bit_length(false);
}

void FdNode::set_bit_length(bool data) {
  const FdTiming& t = data ? rates_.data : rates_.nominal;
  data_set_ = data;
  sample_at_ = t.sample();
  end_at_ = t.clocks();
}

void FdNode::clock(uint64_t cycle, int rx, bool restart) {
  step(cycle, rx, restart);
  forced_ = (cycle + 1 >= ack_from_ && cycle + 1 < ack_to_ && state_ == State::RECEIVE) ||
            (cycle + 1 >= glitch_first_ && cycle + 1 < glitch_end_);
}

void FdNode::step(uint64_t cycle, int rx, bool restart) {
  if (restart) {
    state_ = State::WAIT;
    tx_ = 1;
    integrated_ = false;
    idle_at_start_ = false;
    recessive_ = 0;
    error_pending_ = false;
    checks_.clear();
    count_ = 0;
    set_bit_length(false);
    last_rx_ = rx;
    sampled_rx_ = 1;
    synchronized_ = false;
    return;
  }
  bool edge = last_rx_ == 1 && rx == 0;
  last_rx_ = rx;

  // SYNCHRONIZATION
  if (edge && state_ == State::WAIT && integrated_ && recessive_ >= 10) {
    count_ = 0;
    synchronized_ = true;
    set_bit_length(false);
    // A pending frame joins at the first identifier bit, without an SOF of its own.
    idle_at_start_ = false;
    send_sof_ = false;
    start_frame(cycle, !listen_only && !pending_.empty() && pending_.front().start <= cycle);
    send_sof_ = true;
  } else if (edge && sampled_rx_ && !synchronized_) {
    // A transmitter never resynchronizes from BRS to the end of the CRC
    // delimiter, where its echo comes back later than a data bit.
    const FdTiming& t = data_set_ ? rates_.data : rates_.nominal;
    bool echo = out_.brs >= 0 && position_ >= out_.brs && position_ <= out_.crc_delimiter;
    bool allowed = !(state_ == State::SEND && (data_set_ || echo));
    if (allowed) {
      synchronized_ = true;
      CanSync sync = can_resync(count_, end_at_, sample_at_, t.quantum(), t.sjw + 1, tx() == 0);
      const int shift = can_resync_shift(sync, count_, end_at_);
      if (sync.kind == CanSync::RESTART && sync.late) {
        // the bit in progress starts again in the next clock
        count_ = -1;
        set_bit_length(data_set_);
      } else if (sync.kind == CanSync::RESTART) {
        end_at_ = count_ + 1;
      } else if (sync.kind == CanSync::LENGTHEN) {
        sample_at_ += sync.clocks;
        end_at_ += sync.clocks;
      } else if (sync.kind == CanSync::SHORTEN) {
        end_at_ -= sync.clocks;
      }
      if (shift) resyncs.push_back({cycle, position_, shift});
      if (trace_on() && sync.kind != CanSync::NONE)
        std::printf("  [%s] sync %d at %llu, clock %d, shift %d, %s set\n", name_.c_str(), int(sync.kind),
                    (unsigned long long)cycle, count_, shift, data_set_ ? "data" : "nominal");
    }
  }
  if (state_ == State::SEND && res_fall_ && edge && cycle >= res_fall_) {
    tdc_clocks = int(cycle - res_fall_);
    res_fall_ = 0;
  }

  // SAMPLE POINTS
  if (count_ == sample_at_) {
    sampled_rx_ = rx;
    synchronized_ = false;
    // An ACK moved ahead of the CRC delimiter's sample point is not taken as a form error.
    const bool own_ack = state_ == State::RECEIVE && next_field_ == FdField::CRC_DELIMITER && ack_to_ &&
                         cycle >= ack_from_ && cycle < ack_to_;
    sample(own_ack ? 1 : rx);
  }
  while (state_ == State::SEND && !error_pending_ && !checks_.empty() && checks_.front().cycle <= cycle) {
    Check check = checks_.front();
    checks_.pop_front();
    if (check.cycle == cycle && rx != check.value) {
      checks_.clear();
      fail("bit error at the secondary sample point");
    }
  }

  // A request on an idle bus starts its frame in the next clock.
  count_++;
  if (state_ == State::WAIT && idle_at_start_ && ready(cycle + 1)) {
    count_ = 0;
    set_bit_length(false);
    start_frame(cycle + 1, true);
    return;
  }
  if (count_ >= end_at_) {
    count_ = 0;
    begin_bit(cycle + 1);
  }
}

bool FdNode::ready(uint64_t cycle) const {
  return !listen_only && integrated_ && recessive_ >= start_after && !pending_.empty() && pending_.front().start <= cycle;
}

void FdNode::start_frame(uint64_t cycle, bool send) {
  idle_at_start_ = false;
  if (trace_on()) std::printf("  [%s] %s at %llu\n", name_.c_str(), send ? "sends" : "receives", (unsigned long long)cycle);
  state_ = send ? State::SEND : State::RECEIVE;
  if (send) {
    out_ = frame_bits(pending_.front().frame);
    if (send_sof_) tx_ = 0;
    sof_cycles.push_back(cycle);
    joined.push_back(!send_sof_);
  }
  position_ = 0;
  sof_cycle_ = cycle;
  res_fall_ = 0;
  checks_.clear();
  header_.clear();
  crc_input_.clear();
  crc_seen_.clear();
  run_value_ = -1;
  run_length_ = 0;
  dynamic_stuff_ = fixed_stuff_ = 0;
  stuff_count_bits_ = stuff_count_value_ = crc_taken_ = since_fixed_ = 0;
  eof_bits_ = 0;
  ide_ = fd_ = rtr_ = brs_ = false;
  data_bytes_ = -1;
  crc_ok_ = false;
  next_field_ = FdField::SOF;
  next_index_ = 0;
  next_stuff_ = next_fixed_ = false;
  bit_starts.push_back({cycle, FdField::SOF, 0, false, send});
}

void FdNode::fail(const std::string& why) {
  if (trace_on())
    std::printf("  [%s] %s at %s %d, clock %d of the bit\n", name_.c_str(), why.c_str(), field_name(next_field_),
                next_index_, count_);
  errors++;
  last_error = why;
  if (data_set_) {
    // the rest of the bit is a nominal phase segment 2
    data_set_ = false;
    end_at_ = count_ + 1 + rates_.nominal.phase2_clocks();
  }
  checks_.clear();
  if (listen_only || !acknowledge) {
    state_ = State::WAIT;
    return;
  }
  error_pending_ = true;
}

void FdNode::begin_bit(uint64_t cycle) {
  static const char* const states[] = {"between frames", "frame", "frame", "error flag", "error delimiter"};
  next_bit(cycle);
  if (flip_by_cycle_ && cycle >= flip_cycle_ && !listen_only) {
    flip_by_cycle_ = false;
    tx_ ^= 1;
    flipped_bits.push_back(cycle);
    flipped_states.push_back(states[int(state_)]);
    flipped_recessive.push_back(recessive_);
  }
}

void FdNode::next_bit(uint64_t cycle) {
  set_bit_length(data_set_);
  if (error_pending_) {
    error_pending_ = false;
    state_ = State::FLAG;
    flag_bits_ = 0;
    tx_ = 0;
    recessive_ = 0;
    flag_starts.push_back(cycle);
    return;
  }
  switch (state_) {
    case State::WAIT:
      tx_ = 1;
      idle_at_start_ = recessive_ >= 11;
      if (ready(cycle)) start_frame(cycle, true);
      return;
    case State::FLAG:
      if (++flag_bits_ == FLAG_BITS) {
        state_ = State::DELIMITER;
        tx_ = 1;
      }
      return;
    case State::DELIMITER:
      tx_ = 1;
      return;
    case State::SEND: {
      position_++;
      if (position_ >= int(out_.bits.size())) {
        state_ = State::WAIT;
        tx_ = 1;
        return;
      }
      const FdBit& bit = out_.bits[position_];
      tx_ = bit.value;
      if (flip_.armed && flip_.field == bit.field && flip_.index == bit.index) {
        flip_.armed = false;
        tx_ ^= 1;
        flipped_bits.push_back(cycle);
        flipped_states.push_back(field_name(bit.field));
        flipped_recessive.push_back(0);
      }
      if (bit.field == FdField::RES && out_.bits[position_ - 1].value == 1 && tx_ == 0) res_fall_ = cycle;
      bit_starts.push_back({cycle, bit.field, bit.index, data_set_, true});
      if (data_set_) {
        int offset = std::max(tdc_clocks, 0);
        checks_.push_back({cycle + uint64_t(offset + rates_.data.sample()), bit.value});
      }
      return;
    }
    case State::RECEIVE: {
      tx_ = 1;
      if (next_field_ == FdField::ACK_SLOT && crc_ok_ && acknowledge && !listen_only && !ack_delay) tx_ = 0;
      if (next_field_ == FdField::CRC_DELIMITER && crc_ok_ && acknowledge && !listen_only && ack_delay) {
        // the delimiter of a frame with BRS switches back to nominal bits at its sample point
        const int64_t length = data_set_ ? rates_.crc_delimiter_clocks() : rates_.nominal.clocks();
        ack_from_ = uint64_t(int64_t(cycle) + length + ack_delay);
        ack_to_ = ack_from_ + uint64_t(rates_.nominal.clocks());
      }
      if (flip_.armed && flip_.field == next_field_ && flip_.index == next_index_ && !listen_only) {
        flip_.armed = false;
        tx_ ^= 1;
        flipped_bits.push_back(cycle);
        flipped_states.push_back(field_name(next_field_));
        flipped_recessive.push_back(0);
      }
      if (next_field_ != FdField::ACK_SLOT && next_field_ != FdField::ACK_DELIMITER &&
          next_field_ != FdField::END_OF_FRAME)
        bit_starts.push_back({cycle, next_field_, next_index_, data_set_, false});
      return;
    }
  }
}

void FdNode::sample(int rx) {
  if (rx_upset_.armed && state_ == State::RECEIVE && next_field_ == rx_upset_.field && next_index_ == rx_upset_.index) {
    rx_upset_.armed = false;
    rx ^= 1;
    rx_upsets++;
    if (trace_on()) std::printf("  [%s] receive upset at %s %d\n", name_.c_str(), field_name(next_field_), next_index_);
  }
  if (!data_set_) recessive_ = rx ? recessive_ + 1 : 0;
  if (recessive_ >= 11) integrated_ = true;
  if (error_pending_) return;
  switch (state_) {
    case State::WAIT:
    case State::FLAG:
      return;
    case State::DELIMITER:
      if (recessive_ >= DELIMITER_BITS) state_ = State::WAIT;
      return;
    case State::SEND: {
      const FdBit& bit = out_.bits[position_];
      if (!data_set_ && rx != bit.value) {
        if (bit.value == 1 && position_ <= out_.arbitration_last && bit.field != FdField::STUFF) {
          // arbitration lost: the rest of the frame is received
          lost_arbitration++;
          if (trace_on()) std::printf("  [%s] lost arbitration at %s %d\n", name_.c_str(), field_name(bit.field), bit.index);
          state_ = State::RECEIVE;
          tx_ = 1;
          take_bit(rx);
          return;
        }
        if (bit.field != FdField::ACK_SLOT) {
          fail(std::string("bit error in ") + field_name(bit.field));
          return;
        }
      }
      if (bit.field == FdField::ACK_SLOT && rx == 1) {
        fail("no ACK");
        return;
      }
      take_bit(bit.value);
      return;
    }
    case State::RECEIVE:
      take_bit(rx);
      return;
  }
}

// Destuffing and the fields of the frame now on the bus, one sampled bit at a time
void FdNode::take_bit(int value) {
  FdField field = next_field_;
  int index = next_index_;
  if (error_plan_.armed && error_plan_.field == field && error_plan_.index == index) {
    error_plan_.armed = false;
    fail(std::string("error flag planned at ") + field_name(field));
    return;
  }

  int head_length = data_bytes_ < 0 ? 1 << 20 : (ide_ ? (fd_ ? 41 : 39) : (fd_ ? 22 : 19)) + 8 * data_bytes_;
  bool in_head = int(header_.size()) < head_length;
  int crc_width = !fd_ ? 15 : data_bytes_ <= 16 ? 17 : 21;

  if (next_stuff_) {
    next_stuff_ = false;
    if (value == run_value_) {
      fail("stuff error");
      return;
    }
    run_value_ = value;
    run_length_ = 1;
    dynamic_stuff_++;
    if (in_head) crc_input_.push_back(value);
  } else if (next_fixed_) {
    next_fixed_ = false;
    if (value == run_value_) {
      fail("fixed stuff bit error");
      return;
    }
    run_value_ = value;
    fixed_stuff_++;
  } else if (in_head || (!fd_ && int(crc_seen_.size()) < 15)) {
    if (in_head) {
      header_.push_back(value);
      crc_input_.push_back(value);
    } else {
      crc_seen_.push_back(value);
    }
    run_length_ = value == run_value_ ? run_length_ + 1 : 1;
    run_value_ = value;
    size_t p = header_.size() - 1;
    if (in_head) {
      if (p == 13) ide_ = value;
      if (p == (ide_ ? 33u : 14u)) fd_ = value;
      if (p == (ide_ ? 32u : 12u)) rtr_ = value;
      if (fd_ && p == (ide_ ? 35u : 16u)) {
        brs_ = value;
        if (brs_) {
          // the data set takes over at this sample point
          data_set_ = true;
          end_at_ = count_ + 1 + rates_.data.phase2_clocks();
        }
      }
      size_t dlc_last = ide_ ? (fd_ ? 40 : 38) : (fd_ ? 21 : 18);
      if (p == dlc_last) {
        int dlc = 0;
        for (size_t i = dlc_last - 3; i <= dlc_last; i++) dlc = dlc * 2 + header_[i];
        data_bytes_ = rtr_ && !fd_ ? 0 : frame_bytes(dlc, fd_);
        if (trace_on()) std::printf("  [%s] DLC %d, clock %d of the bit\n", name_.c_str(), dlc, count_);
        head_length = int(dlc_last) + 1 + 8 * data_bytes_;
        crc_width = !fd_ ? 15 : data_bytes_ <= 16 ? 17 : 21;
      }
      bool head_done = int(header_.size()) == head_length;
      if (head_done && !fd_) crc_input_.assign(header_.begin(), header_.end());
      if (head_done && fd_) {
        next_fixed_ = true;
      } else if (run_length_ == 5) {
        next_stuff_ = true;
      }
    } else if (run_length_ == 5) {
      next_stuff_ = true;
    }
    if (!fd_ && int(crc_seen_.size()) == 15) crc_ok_ = crc_bits(crc_input_, 15) == [&] {
      uint32_t crc = 0;
      for (int bit : crc_seen_) crc = crc << 1 | uint32_t(bit);
      return crc;
    }();
  } else if (fd_ && crc_taken_ < 4 + crc_width) {
    if (crc_taken_ < 4) {
      stuff_count_value_ = stuff_count_value_ << 1 | value;
      crc_input_.push_back(value);
    } else {
      crc_seen_.push_back(value);
    }
    crc_taken_++;
    run_value_ = value;
    if (crc_taken_ % 4 == 0 && crc_taken_ < 4 + crc_width) next_fixed_ = true;
    if (crc_taken_ == 4 + crc_width) {
      uint32_t crc = 0;
      for (int bit : crc_seen_) crc = crc << 1 | uint32_t(bit);
      crc_ok_ = crc == crc_bits(crc_input_, crc_width) && stuff_count_value_ == gray_count(dynamic_stuff_);
    }
  } else if (field == FdField::CRC_DELIMITER) {
    if (data_set_) {
      // the nominal set takes back at this sample point
      data_set_ = false;
      end_at_ = count_ + 1 + rates_.nominal.phase2_clocks();
    }
    if (!value) {
      fail("dominant CRC delimiter");
      return;
    }
  } else if (field == FdField::ACK_DELIMITER) {
    if (!value) {
      fail("dominant ACK delimiter");
      return;
    }
    if (state_ == State::RECEIVE && !crc_ok_) {
      fail("CRC error");
      return;
    }
  } else if (field == FdField::END_OF_FRAME) {
    eof_bits_++;
    if (!value && !(state_ == State::RECEIVE && eof_bits_ == EOF_BITS)) {
      fail("dominant EOF bit");
      return;
    }
    if (state_ == State::RECEIVE && eof_bits_ == EOF_BITS - 1) {
      FdFrame frame;
      frame.extended = ide_;
      frame.fd = fd_;
      frame.brs = brs_;
      frame.remote = rtr_ && !fd_;
      size_t id_end = 12;
      for (size_t i = 1; i < id_end; i++) frame.id = frame.id << 1 | uint32_t(header_[i]);
      if (ide_)
        for (size_t i = 14; i < 32; i++) frame.id = frame.id << 1 | uint32_t(header_[i]);
      size_t dlc_last = ide_ ? (fd_ ? 40 : 38) : (fd_ ? 21 : 18);
      if (fd_) frame.esi = header_[dlc_last - 4];
      for (size_t i = dlc_last - 3; i <= dlc_last; i++) frame.dlc = frame.dlc * 2 + header_[i];
      for (int b = 0; b < data_bytes_; b++) {
        uint8_t byte = 0;
        for (int i = 0; i < 8; i++) byte = uint8_t(byte << 1 | header_[dlc_last + 1 + 8 * b + i]);
        frame.data.push_back(byte);
      }
      received.push_back({frame, sof_cycle_});
    }
    if (eof_bits_ == EOF_BITS) {
      if (state_ == State::SEND && !pending_.empty()) {
        sent.push_back(pending_.front().frame);
        pending_.pop_front();
      }
      state_ = State::WAIT;
      return;
    }
  }

  // NEXT BIT
  head_length = data_bytes_ < 0 ? 1 << 20 : head_length;
  if (next_stuff_) {
    next_field_ = FdField::STUFF;
    next_index_ = dynamic_stuff_;
  } else if (next_fixed_) {
    next_field_ = FdField::FIXED_STUFF;
    next_index_ = fixed_stuff_;
  } else if (int(header_.size()) < head_length) {
    size_t p = header_.size();
    int dlc_first = ide_ ? (fd_ ? 37 : 35) : (fd_ ? 18 : 15);
    if (p == 0) next_field_ = FdField::SOF, next_index_ = 0;
    else if (p <= 11) next_field_ = FdField::ID, next_index_ = int(p) - 1;
    else if (p == 12) next_field_ = FdField::RTR, next_index_ = 0;
    else if (p == 13) next_field_ = FdField::IDE, next_index_ = 0;
    else if (ide_ && p <= 31) next_field_ = FdField::EXT_ID, next_index_ = int(p) - 14;
    else if (ide_ && p == 32) next_field_ = FdField::RTR, next_index_ = 0;
    else if (p == (ide_ ? 33u : 14u)) next_field_ = FdField::FDF, next_index_ = 0;
    else if (int(p) < dlc_first && p == (ide_ ? 34u : 15u)) next_field_ = FdField::RES, next_index_ = 0;
    else if (int(p) < dlc_first && p == (ide_ ? 35u : 16u)) next_field_ = FdField::BRS, next_index_ = 0;
    else if (int(p) < dlc_first) next_field_ = FdField::ESI, next_index_ = 0;
    else if (int(p) < dlc_first + 4) next_field_ = FdField::DLC, next_index_ = int(p) - dlc_first;
    else next_field_ = FdField::DATA, next_index_ = int(p) - dlc_first - 4;
    if (ide_ && p == 12) next_field_ = FdField::SRR;
  } else if (!fd_ && crc_seen_.size() < 15) {
    next_field_ = FdField::CRC;
    next_index_ = int(crc_seen_.size());
  } else if (fd_ && crc_taken_ < 4 + crc_width) {
    next_field_ = crc_taken_ < 4 ? FdField::STUFF_COUNT : FdField::CRC;
    next_index_ = crc_taken_ < 4 ? crc_taken_ : crc_taken_ - 4;
  } else if (field != FdField::CRC_DELIMITER && field != FdField::ACK_SLOT && field != FdField::ACK_DELIMITER &&
             field != FdField::END_OF_FRAME) {
    next_field_ = FdField::CRC_DELIMITER;
    next_index_ = 0;
  } else if (field == FdField::CRC_DELIMITER) {
    next_field_ = FdField::ACK_SLOT;
  } else if (field == FdField::ACK_SLOT) {
    next_field_ = FdField::ACK_DELIMITER;
  } else {
    next_field_ = FdField::END_OF_FRAME;
    next_index_ = eof_bits_;
  }
  if (next_field_ == FdField::ACK_SLOT || next_field_ == FdField::ACK_DELIMITER) next_index_ = 0;
}

// BUS
FdBus::FdBus(int loop_delay) {
  int first = loop_delay / 2;
  to_bus_.assign(size_t(first) + 1, 1);
  to_rxd_.assign(size_t(loop_delay - first), 1);
}

void FdBus::clock(int txd, int others) {
  to_bus_.push_back(txd);
  to_bus_.pop_front();
  bus_ = to_bus_.front() & others;
  to_rxd_.push_back(bus_);
  to_rxd_.pop_front();
}

// SIGROK
bool sigrok_can_read(const FdFrame& frame, const FdRates& rates, std::string* reason) {
  auto why = [&](const std::string& text) {
    if (reason) *reason = text;
    return false;
  };
  if (frame.fd && frame.esi) return why("ESI recessive: the decoder resynchronizes on the next falling edge only");
  if (!frame.fd && frame.remote && frame.dlc) return why("remote frame with a DLC above 0: the decoder expects data");
  if (!frame.fd && frame.dlc > 8) return why("classical DLC above 8: the decoder takes more than 8 bytes");
  if (frame.fd && frame_bytes(frame.dlc, true) == 16)
    return why("16 data bytes: the decoder takes the CRC-21 field of 32 bits, not CRC-17");

  // The decoder drops every bit after five equal bits of the other value, up to
  // 17 bits past the data field, fixed stuff bits included.
  FdBits bits = frame_bits(frame);
  std::vector<int> raw;
  int kept = 0, last_data = 999, dlc_start = 15, dropped = 0;
  bool extended = false;
  std::vector<int> fields;
  for (int k = 0; k <= bits.crc_delimiter; k++) {
    int value = bits.bits[k].value;
    bool stuff = bits.bits[k].field == FdField::STUFF;
    raw.push_back(value);
    kept++;
    if (kept <= last_data + 17 && raw.size() >= 6) {
      bool equal = true;
      for (size_t i = raw.size() - 6; i < raw.size() - 2; i++) equal &= raw[i] == raw[i + 1];
      if (equal && raw[raw.size() - 1] != raw[raw.size() - 2]) {
        kept--;
        if (!stuff) dropped++;
        continue;
      }
    }
    if (stuff) return why("the decoder misses a dynamic stuff bit");
    fields.push_back(value);
    int n = kept - 1;
    if (n == 13) extended = value;
    if (!extended && n == 14) dlc_start = value ? 18 : 15;
    if (extended && n == 14) dlc_start = 35;
    if (extended && n == 33 && value) dlc_start = 37;
    if (n == dlc_start + 3) {
      int dlc = 0;
      for (int i = dlc_start; i <= dlc_start + 3; i++) dlc = dlc * 2 + fields[i];
      last_data = dlc_start + 3 + 8 * frame_bytes(dlc, true);
    }
  }
  if (dropped == 0) return true;

  // One bit too few in a data phase only moves the decoder's sample point of the
  // CRC delimiter one data bit later, which still falls in the delimiter.
  int late = rates.data.clocks() + rates.data.clocks() * (rates.nominal.sample() + 1) / rates.nominal.clocks();
  if (dropped == 1 && bits.brs >= 0 && late < rates.crc_delimiter_clocks()) return true;
  return why("the decoder takes " + std::to_string(dropped) + " bit" + (dropped > 1 ? "s" : "") +
             " of the CRC field for dynamic stuff bits");
}

static std::string run_text(const std::string& cmd, bool* ok) {
  FILE* pipe = popen(cmd.c_str(), "r");
  std::string text;
  if (!pipe) {
    *ok = false;
    return text;
  }
  char line[512];
  while (std::fgets(line, sizeof line, pipe)) text += line;
  *ok = pclose(pipe) == 0;
  return text;
}

SigrokRead sigrok_read(const std::string& vcd, int channel, const FdRates& rates) {
  SigrokRead result;
  FILE* in = std::fopen(vcd.c_str(), "r");
  if (!in) {
    result.error = "no capture " + vcd;
    return result;
  }
  std::vector<std::pair<uint64_t, int>> changes;
  char line[256];
  uint64_t now = 0;
  std::string id = "r" + std::to_string(channel);
  while (std::fgets(line, sizeof line, in)) {
    if (line[0] == '#') now = std::strtoull(line + 1, nullptr, 10);
    else if ((line[0] == '0' || line[0] == '1') && std::strncmp(line + 1, id.c_str(), id.size()) == 0 &&
             (line[1 + id.size()] == '\n' || line[1 + id.size()] == 0))
      changes.push_back({now, line[0] - '0'});
  }
  std::fclose(in);

  bool ok = false;
  run_text("sigrok-cli --version > /dev/null 2>&1", &ok);
  if (!ok) {
    result.error = "sigrok-cli did not run";
    return result;
  }
  result.ran = true;

  // Pieces from a falling edge to ten recessive nominal bits, each decoded alone,
  // because the decoder does not find its way back after an error flag
  const uint64_t bit = uint64_t(rates.nominal.clocks());
  const uint64_t gap = 10 * bit;
  // The decoder has one sample point for both rates, and it must fall inside the
  // BRS bit, which ends a data phase segment 2 after the nominal sample point.
  int sample_percent = 100 * (rates.nominal.sample() + 1) / rates.nominal.clocks();
  size_t start = 0;
  for (size_t k = 0; k < changes.size(); k++) {
    bool last = k + 1 == changes.size();
    if (!(changes[k].second == 1 && (last || changes[k + 1].first - changes[k].first >= gap))) continue;
    size_t first = start;
    while (first <= k && changes[first].second == 1) first++;
    start = k + 1;
    if (first > k) continue;
    std::string piece = vcd + ".piece" + std::to_string(result.pieces++);
    FILE* out = std::fopen(piece.c_str(), "w");
    if (!out) {
      result.ran = false;
      result.error = "cannot write " + piece;
      return result;
    }
    std::fprintf(out, "$timescale 1 us $end\n$scope module can $end\n$var wire 1 r rxd $end\n"
                      "$upscope $end\n$enddefinitions $end\n#0\n1r\n");
    uint64_t base = changes[first].first - 4 * bit;
    for (size_t m = first; m <= k; m++)
      std::fprintf(out, "#%llu\n%dr\n", (unsigned long long)(changes[m].first - base), changes[m].second);
    std::fprintf(out, "#%llu\n", (unsigned long long)(changes[k].first - base + 12 * bit));
    std::fclose(out);
    std::string cmd = "sigrok-cli -I vcd -i " + piece + " -P can:can_rx=rxd:nominal_bitrate=" +
                      std::to_string(1000000 / rates.nominal.clocks()) +
                      ":fast_bitrate=" + std::to_string(1000000 / rates.data.clocks()) +
                      ":sample_point=" + std::to_string(sample_percent) + " -A can=fields:warnings 2>&1";
    std::string text = run_text(cmd, &ok);
    if (!std::getenv("FD_KEEP_PIECES")) std::remove(piece.c_str());
    if (!ok) {
      result.ran = false;
      result.error = "sigrok-cli failed on a piece: " + text.substr(0, 200);
      return result;
    }

    // A frame is clean when it reaches its EOF after an ACK with no warning. A
    // warning about EOF comes on the line after it.
    int frames = 0, clean = 0;
    SigrokFrame frame;
    bool open = false, acked = false, warned = false, eof = false;
    size_t from = 0;
    auto finish = [&] {
      frame.clean = open && acked && !warned;
      if (frame.clean) {
        clean++;
        result.frames.push_back(frame);
      }
      open = eof = false;
    };
    while (from < text.size()) {
      size_t end = text.find('\n', from);
      if (end == std::string::npos) end = text.size();
      std::string row = text.substr(from, end - from);
      from = end + 1;
      size_t colon = row.find(": ");
      std::string body = colon == std::string::npos ? row : row.substr(colon + 2);
      bool warning = body.find("must") != std::string::npos || body.find("not allowed") != std::string::npos ||
                     body.find("invalid") != std::string::npos;
      if (eof && !warning) finish();
      if (body == "Start of frame") {
        if (eof) finish();
        frames++;
        frame = SigrokFrame{};
        open = true;
        acked = warned = false;
      } else if (warning) {
        warned = true;
        if (eof) finish();
      } else if (body.rfind("Identifier: ", 0) == 0) {
        frame.id = uint32_t(std::strtoul(body.c_str() + 12, nullptr, 10));
      } else if (body.rfind("Full Identifier: ", 0) == 0) {
        frame.id = uint32_t(std::strtoul(body.c_str() + 17, nullptr, 10));
      } else if (body.rfind("Flexible data format: 1", 0) == 0) {
        frame.fd = true;
      } else if (body.rfind("Data byte ", 0) == 0) {
        size_t hex = body.find("0x");
        if (hex != std::string::npos) frame.data.push_back(uint8_t(std::strtoul(body.c_str() + hex, nullptr, 16)));
      } else if (body == "ACK slot: ACK") {
        acked = true;
      } else if (body == "End of frame") {
        eof = true;
      }
    }
    if (eof) finish();
    result.flagged += frames - clean;
    result.spans.push_back({changes[first].first, changes[k].first, frames, clean});
  }
  return result;
}

// BENCH
FdBench::Channel::Channel(const FdRates& rates, int loop_delay)
    : main(rates, "main copy"),
      checker(rates, "checker copy"),
      third(rates, "third copy"),
      decoder(rates, "decoder"),
      bus(loop_delay) {
  decoder.listen_only = true;
}

FdBench::FdBench(Harness& h, const FdRates& rates, uint32_t channels, const std::string& vcd, int loop_delay)
    : h_(h),
      rates_(rates),
      mask_(channels),
      previous_port_(h.port_hook),
      previous_cycle_(h.cycle_hook),
      previous_rxd_(h.rxd_hook),
      previous_thd_(h.thd_can_hook),
      vcd_path_(vcd) {
  for (int c = 0; c < CAN_CHANNELS; c++) {
    channels_.push_back(std::make_unique<Channel>(rates, loop_delay));
    channels_.back()->used = (mask_ >> c) & 1;
  }
  h_.port_hook = [this](bool main, BitVec& axi, BitVec& tcm, BitVec& retire, BitVec& stat, BitVec& can) {
    if (previous_port_) previous_port_(main, axi, tcm, retire, stat, can);
    drive(main, can);
  };
  h_.cycle_hook = [this](uint64_t cycle, const BlockIn& in, const BlockOut& out) {
    if (previous_cycle_) previous_cycle_(cycle, in, out);
    record(cycle, in, out);
  };
  h_.rxd_hook = [this](uint32_t value) { return rxd(previous_rxd_ ? previous_rxd_(value) : value); };
  h_.thd_can_hook = [this](uint32_t& can) {
    if (previous_thd_) previous_thd_(can);
    const uint32_t held = h_.can_held_thd();
    for (int c = 0; c < CAN_CHANNELS; c++) {
      if (!channels_[c]->used) continue;
      const int tx = ((held >> c) & 1) ? 1 : channels_[c]->third.tx();
      can = (can & ~(1u << c)) | uint32_t(tx) << c;
    }
  };
  if (!vcd.empty()) vcd_.open(vcd, CAN_CHANNELS);
}

FdBench::~FdBench() {
  h_.port_hook = previous_port_;
  h_.cycle_hook = previous_cycle_;
  h_.rxd_hook = previous_rxd_;
  h_.thd_can_hook = previous_thd_;
  vcd_.close();
}

void FdBench::write_timing(int c) {
  h_.write_reg(reg::CAN_BT0 + 4 * c, rates_.nominal.reg());
  h_.write_reg(CAN_DBT0 + 4 * c, rates_.data.reg());
  h_.set_can_bit_clocks(c, rates_.nominal.clocks());
}

void FdBench::queue(int c, const FdFrame& frame, uint64_t start) {
  channel(c).main.queue(frame, start);
  channel(c).checker.queue(frame, start + STAGGER);
  channel(c).third.queue(frame, start + STAGGER);
}

int FdBench::add_node(int c) {
  channel(c).others.emplace_back(rates_, "node " + std::to_string(channel(c).others.size()));
  return int(channel(c).others.size()) - 1;
}

bool FdBench::settled(int c) const {
  const Channel& ch = *channels_[c];
  bool quiet = ch.main.quiet() && ch.checker.quiet() && ch.decoder.quiet() && !ch.main.pending() &&
               !ch.checker.pending() && ch.third.quiet() && !ch.third.pending();
  for (const FdNode& node : ch.others) quiet &= node.quiet() && !node.pending();
  return quiet;
}

void FdBench::drive(bool main, BitVec& can) {
  const uint32_t held = h_.can_held(main);
  for (int c = 0; c < CAN_CHANNELS; c++) {
    if (!channels_[c]->used) continue;
    int tx = ((held >> c) & 1) ? 1 : main ? channels_[c]->main.tx() : channels_[c]->checker.tx();
    can.w[0] = (can.w[0] & ~(uint64_t(1) << c)) | (uint64_t(tx) << c);
  }
}

uint32_t FdBench::rxd(uint32_t harness_rxd) const {
  uint32_t value = harness_rxd;
  for (int c = 0; c < CAN_CHANNELS; c++)
    if (channels_[c]->used) value = (value & ~(1u << c)) | uint32_t(channels_[c]->bus.rxd()) << c;
  return value;
}

void FdBench::record(uint64_t cycle, const BlockIn& in, const BlockOut& out) {
  if (trace_.size() <= cycle) trace_.resize(cycle + 1);
  Sample& s = trace_[cycle];
  s.txd = uint8_t(out.can_txd & 0xf);
  s.main_tx = uint8_t(in.main_can_tx & 0xf);
  s.chk_tx = uint8_t(in.chk_can_tx & 0xf);
  s.thd_tx = uint8_t(h_.thd_can_tx & 0xf);
  s.rxd = uint8_t(in.can_rxd & 0xf);
  int pin_txd[CAN_CHANNELS], pin_rxd[CAN_CHANNELS];
  for (int c = 0; c < CAN_CHANNELS; c++) {
    pin_txd[c] = (out.can_txd >> c) & 1;
    pin_rxd[c] = (in.can_rxd >> c) & 1;
  }
  vcd_.sample(cycle, pin_txd, pin_rxd);

  for (int c = 0; c < CAN_CHANNELS; c++) {
    Channel& ch = *channels_[c];
    if (!ch.used) continue;
    if (ch.main.in_data_set()) s.main_data |= uint8_t(1u << c);

    // TRANSMIT DELAY
    // A main TX edge in cycle e on which the checker agrees in e+2, with no
    // disagreement up to e+4, must reach TXD in e+2.
    if (cycle >= 5 && !blocked_[c]) {
      uint64_t e = cycle - 4;
      auto main_tx = [&](uint64_t t) { return (at(t).main_tx >> c) & 1; };
      auto chk_tx = [&](uint64_t t) { return (at(t).chk_tx >> c) & 1; };
      int value = main_tx(e);
      bool agreed = true;
      for (uint64_t t = e + 2; t <= cycle; t++)
        agreed &= main_tx(t - 2) == chk_tx(t) && (!voting || main_tx(t - 2) == ((at(t).thd_tx >> c) & 1));
      if (value != main_tx(e - 1) && agreed) {
        int clocks = -1;
        for (int k = 0; k <= 4 && clocks < 0; k++)
          if (txd(c, e + k) == value && txd(c, e + k - 1) != value) clocks = k;
        Delay& d = delay[c];
        d.edges++;
        if ((at(e).main_data >> c) & 1) d.data_edges++;
        if (clocks < 0) clocks = 99;
        d.min = std::min(d.min, clocks);
        d.max = std::max(d.max, clocks);
        if (clocks != STAGGER && d.off.size() < 20) d.off.push_back(e);
      }
    }
    int chk_tx = (in.chk_can_tx >> c) & 1;
    const int thd_tx = voting ? int((h_.thd_can_tx >> c) & 1) : chk_tx;
    if (cycle >= STAGGER && (((at(cycle - STAGGER).main_tx >> c) & 1) != chk_tx || chk_tx != thd_tx)) blocked_[c] = true;
    if ((out.main_can_ctl.restart >> c) & 1) rearm_[c] = cycle + STAGGER + 2;
    if (rearm_[c] && cycle >= rearm_[c] + 4) {
      blocked_[c] = false;
      rearm_[c] = 0;
    }

    // BUS AND NODES
    int others = 1;
    for (const FdNode& node : ch.others) others &= node.tx();
    ch.bus.clock(pin_txd[c], others);
    for (FdNode& node : ch.others) node.clock(cycle, ch.bus.bus(), false);
    ch.decoder.clock(cycle, pin_rxd[c], false);
    bool main_restart = ((out.main_can_ctl.restart | out.main_can_ctl.reset) >> c) & 1;
    bool chk_restart = ((out.chk_can_ctl.restart | out.chk_can_ctl.reset) >> c) & 1;
    ch.main.clock(cycle, (out.main_can_rx >> c) & 1, main_restart);
    ch.checker.clock(cycle, (out.chk_can_rx >> c) & 1, chk_restart);
    ch.third.clock(cycle, (out.chk_can_rx >> c) & 1, chk_restart);
  }
}
