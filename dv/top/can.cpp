#include "can.h"

#include <algorithm>
#include <cstdlib>

static uint16_t crc15(const std::vector<int>& bits) {
  uint16_t crc = 0;
  for (int bit : bits) {
    int next = bit ^ ((crc >> 14) & 1);
    crc = (crc << 1) & 0x7fff;
    if (next) crc ^= 0x4599;
  }
  return crc;
}

static void push(std::vector<int>& v, uint32_t value, int width) {
  for (int i = width - 1; i >= 0; i--) v.push_back((value >> i) & 1);
}

std::vector<int> can_frame_bits(const CanFrame& frame, int* ack_slot) {
  std::vector<int> raw;
  raw.push_back(0);  // SOF
  push(raw, frame.id & 0x7ff, 11);
  raw.push_back(0);  // RTR
  raw.push_back(0);  // IDE
  raw.push_back(0);  // r0
  push(raw, uint32_t(frame.data.size()), 4);
  for (uint8_t byte : frame.data) push(raw, byte, 8);
  push(raw, crc15(raw), 15);

  std::vector<int> out;
  int run = 0, value = -1;
  for (int bit : raw) {
    out.push_back(bit);
    if (bit == value) run++;
    else {
      value = bit;
      run = 1;
    }
    if (run == 5) {
      out.push_back(!bit);
      value = !bit;
      run = 1;
    }
  }
  out.push_back(1);  // CRC delimiter
  *ack_slot = int(out.size());
  out.push_back(1);  // ACK slot, recessive from the transmitter
  out.push_back(1);  // ACK delimiter
  for (int i = 0; i < 7; i++) out.push_back(1);
  return out;
}

CanSync can_resync(int phase, int bit_clocks, int sample_clock, int quantum, int sjw_quanta, bool sending_dominant) {
  CanSync sync;
  const int q = phase / quantum;
  const bool late = phase <= sample_clock;
  const int error = late ? q : q - bit_clocks / quantum;
  sync.late = late;
  if (error == 0 || (late && sending_dominant)) return sync;
  if (std::abs(error) <= sjw_quanta) {
    sync.kind = CanSync::RESTART;
  } else {
    sync.kind = late ? CanSync::LENGTHEN : CanSync::SHORTEN;
    sync.clocks = sjw_quanta * quantum;
  }
  return sync;
}

int can_resync_shift(const CanSync& sync, int phase, int bit_clocks) {
  switch (sync.kind) {
    case CanSync::RESTART: return phase + 1 - (sync.late ? 0 : bit_clocks);
    case CanSync::LENGTHEN: return sync.clocks;
    case CanSync::SHORTEN: return -sync.clocks;
    default: return 0;
  }
}

void CanCopy::end_frame() {
  sending_ = false;
  intermission_ = false;
  tx_ = 1;
}

void CanCopy::clock(uint64_t cycle, int rx, bool restart) {
  step(cycle, rx, restart);
  if (cycle + 1 >= glitch_first_ && cycle + 1 < glitch_end_) tx_ = 0;
}

// The first cycle of SOF is the next one.
void CanCopy::start_frame(uint64_t cycle) {
  bits_ = can_frame_bits(pending_.front().frame, &ack_slot_);
  frame_bits_ = bits_.size();
  bits_.resize(frame_bits_ + CAN_INTERMISSION_BITS, 1);
  sending_ = true;
  intermission_ = false;
  bit_ = 0;
  phase_ = 0;
  bit_end_ = bit_clocks_;
  sample_at_ = sample_clock_;
  flipped_bit_ = flip_index_ == 0;
  if (flipped_bit_) flip_index_ = -1;
  tx_ = bits_[0] ^ (flipped_bit_ ? 1 : 0);
  frame_start = cycle + 1;
  frame_length = bits_.size();
  bit_starts.assign(1, cycle + 1);
  resyncs.clear();
  sampled_rx_ = 1;
  synchronized_ = false;
}

void CanCopy::step(uint64_t cycle, int rx, bool restart) {
  bool edge = last_rx_ == 1 && rx == 0;
  last_rx_ = rx;
  if (restart) {
    sending_ = false;
    intermission_ = false;
    flip_index_ = -1;
    pulse_bit_ = -1;
    short_bit_ = -1;
    tx_ = 1;
    idle_clocks_ = 0;
    frame_length = 0;
    return;
  }
  if (!sending_ && !intermission_) {
    idle_clocks_ = rx ? idle_clocks_ + 1 : 0;
    tx_ = 1;
    if (!pending_.empty() && pending_.front().start <= cycle && idle_clocks_ >= 11 * bit_clocks_) start_frame(cycle);
    return;
  }

  // RESYNCHRONIZATION
  if (edge && bit_ < frame_bits_ && sampled_rx_ && !synchronized_) {
    synchronized_ = true;
    CanSync sync = can_resync(phase_, bit_end_, sample_at_, quantum_, sjw_quanta_, tx_ == 0);
    int shift = can_resync_shift(sync, phase_, bit_end_);
    if (sync.kind == CanSync::RESTART && sync.late) {
      // the bit in progress starts again in the next clock
      phase_ = -1;
      bit_end_ = bit_clocks_;
      sample_at_ = sample_clock_;
    } else if (sync.kind == CanSync::RESTART) {
      bit_end_ = phase_ + 1;
    } else if (sync.kind == CanSync::LENGTHEN) {
      bit_end_ += sync.clocks;
      sample_at_ += sync.clocks;
    } else if (sync.kind == CanSync::SHORTEN) {
      bit_end_ -= sync.clocks;
    }
    if (shift) {
      frame_start = uint64_t(int64_t(frame_start) + shift);
      if (sync.kind == CanSync::RESTART && phase_ < 0) bit_starts.back() = cycle + 1;
      resyncs.push_back({cycle, bit_, shift});
    }
  }

  // SAMPLE POINT
  if (intermission_) idle_clocks_ = rx ? idle_clocks_ + 1 : 0;
  if (phase_ == sample_at_) {
    sampled_rx_ = rx;
    synchronized_ = false;
  }
  if (phase_ == sample_at_ && sending_) {
    int sent_bit = bits_[bit_] ^ (flipped_bit_ ? 1 : 0);
    if (rx != sent_bit && !(int(bit_) == ack_slot_ && rx == 0)) {
      // The frame is dropped, never retried, so that both copies keep the same
      // queue whichever of them saw the error.
      bit_errors++;
      failed.push_back(pending_.front().frame);
      pending_.pop_front();
      end_frame();
      idle_clocks_ = 0;
      return;
    }
  }
  phase_++;
  if (phase_ >= bit_end_) {
    phase_ = 0;
    bit_end_ = bit_clocks_;
    sample_at_ = sample_clock_;
    bit_++;
    flipped_bit_ = false;
    if (bit_ == frame_bits_) {
      sent.push_back(pending_.front().frame);
      pending_.pop_front();
      sending_ = false;
      intermission_ = true;
      idle_clocks_ = 0;
    }
    if (bit_ == bits_.size()) {
      end_frame();
      if (back_to_back && !pending_.empty() && pending_.front().start <= cycle + 1) start_frame(cycle);
      return;
    }
    bit_starts.push_back(cycle + 1);
    if (int(bit_) == pulse_bit_) {
      glitch(cycle + 1 + uint64_t(pulse_offset_), uint64_t(pulse_clocks_));
      pulse_bit_ = -1;
    }
    if (int(bit_) == short_bit_) {
      bit_end_ -= short_clocks_;
      frame_start -= uint64_t(short_clocks_);
      short_bit_ = -1;
    }
    if (flip_ && sending_) {
      flipped_bit_ = true;
      flip_ = false;
    }
    if (flip_index_ == int(bit_)) {
      flipped_bit_ = true;
      flip_index_ = -1;
    }
  }
  tx_ = bits_[bit_] ^ (flipped_bit_ ? 1 : 0);
}

void CanNode::sample(int bit) {
  if (after_crc_ >= 0) return;
  if (run_ == 5) {
    if (bit == run_value_) {
      stuff_errors++;
      active_ = false;
      return;
    }
    run_value_ = bit;
    run_ = 1;
    return;  // stuff bit
  }
  if (bit == run_value_) run_++;
  else {
    run_value_ = bit;
    run_ = 1;
  }
  fields_.push_back(bit);
  if (fields_.size() == 19) {
    int dlc = 0;
    for (int i = 15; i < 19; i++) dlc = dlc * 2 + fields_[i];
    if (dlc > 8) dlc = 8;
    expected_ = 19 + 8 * dlc + 15;
  }
  if (fields_.size() >= 19 && int(fields_.size()) == expected_) {
    std::vector<int> head(fields_.begin(), fields_.end() - 15);
    uint16_t crc = 0;
    for (int i = 0; i < 15; i++) crc = (crc << 1) | fields_[fields_.size() - 15 + i];
    if (crc == crc15(head)) {
      CanFrame frame;
      for (int i = 1; i < 12; i++) frame.id = (frame.id << 1) | fields_[i];
      int dlc = (expected_ - 34) / 8;
      for (int b = 0; b < dlc; b++) {
        uint8_t byte = 0;
        for (int i = 0; i < 8; i++) byte = (byte << 1) | fields_[19 + 8 * b + i];
        frame.data.push_back(byte);
      }
      received.push_back(frame);
      after_crc_ = 0;  // next bit is the CRC delimiter, then the ACK slot
    } else {
      active_ = false;
    }
  }
}

void CanNode::clock(int bus) {
  now_++;
  if (!active_) {
    tx_ = 1;
    if (bus == 0 && last_bus_ == 1 && idle_clocks_ >= 11 * bit_clocks_) {
      active_ = true;
      phase_ = 0;
      run_ = 0;
      run_value_ = -1;
      fields_.clear();
      expected_ = 0;
      after_crc_ = -1;
      ack_start_ = ack_end_ = 0;
    }
    idle_clocks_ = bus ? idle_clocks_ + 1 : 0;
    last_bus_ = bus;
    if (!active_) return;
  }
  last_bus_ = bus;
  idle_clocks_ = bus ? idle_clocks_ + 1 : 0;
  if (phase_ == bit_clocks_ * 7 / 10) {
    if (after_crc_ < 0) sample(bus);
  }
  phase_++;
  if (phase_ == bit_clocks_) {
    phase_ = 0;
    if (after_crc_ >= 0) {
      after_crc_++;
      // The ACK slot starts one bit after the CRC delimiter, on the bus a loop
      // delay behind the copies' grid, and is moved to reach them at ack_offset.
      if (after_crc_ == 1) {
        ack_start_ = uint64_t(int64_t(now_ + 1 + uint64_t(bit_clocks_)) + ack_offset - CAN_LOOP_CLOCKS);
        ack_end_ = ack_start_ + uint64_t(bit_clocks_);
      }
      if (after_crc_ == 11) active_ = false;
    }
  }
  tx_ = ack_end_ && now_ + 1 >= ack_start_ && now_ + 1 < ack_end_ ? 0 : 1;
  if (!active_ && now_ + 1 >= ack_end_) ack_start_ = ack_end_ = 0;
}

bool PinVcd::open(const std::string& path, int channels) {
  file_ = std::fopen(path.c_str(), "w");
  if (!file_) return false;
  channels_ = channels;
  std::fprintf(file_, "$timescale 1 us $end\n$scope module can $end\n");
  for (int c = 0; c < channels; c++) {
    std::fprintf(file_, "$var wire 1 t%d txd%d $end\n", c, c);
    std::fprintf(file_, "$var wire 1 r%d rxd%d $end\n", c, c);
  }
  std::fprintf(file_, "$upscope $end\n$enddefinitions $end\n");
  last_txd_.assign(channels, -1);
  last_rxd_.assign(channels, -1);
  return true;
}

void PinVcd::sample(uint64_t cycle, const int* txd, const int* rxd) {
  if (!file_) return;
  last_cycle_ = cycle;
  bool stamped = false;
  for (int c = 0; c < channels_; c++) {
    for (int pin = 0; pin < 2; pin++) {
      int value = pin ? rxd[c] : txd[c];
      int& last = pin ? last_rxd_[c] : last_txd_[c];
      if (value == last) continue;
      if (!stamped) std::fprintf(file_, "#%llu\n", (unsigned long long)cycle);
      stamped = true;
      std::fprintf(file_, "%d%c%d\n", value, pin ? 'r' : 't', c);
      last = value;
    }
  }
}

void PinVcd::close() {
  // a closing time stamp, so that a reader sees the idle bus after the last edge
  if (file_) std::fprintf(file_, "#%llu\n", (unsigned long long)last_cycle_ + 1);
  if (file_) std::fclose(file_);
  file_ = nullptr;
}
