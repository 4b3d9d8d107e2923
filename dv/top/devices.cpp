#include "devices.h"

void TcmMacro::load_image(const std::vector<uint8_t>& image) {
  std::fill(mem.begin(), mem.end(), 0);
  for (size_t i = 0; i < image.size() && i < TCM_BYTES; i++)
    mem[i / 8] |= uint64_t(image[i]) << (8 * (i % 8));
}

void TcmMacro::clock(const TcmMemReq& req) {
  // read first: a read of the address written in the same cycle returns the old data
  if (req.re) {
    rdata_ = mem[req.raddr & 0x7fff];
    reads++;
    if (req.we && (req.waddr & 0x7fff) == (req.raddr & 0x7fff)) {
      collisions++;
      if (undefined_collisions) rdata_ = ~(rdata_ ^ req.wdata) ^ 0x5a5a5a5a5a5a5a5aull;
    }
  }
  if (req.we) {
    uint64_t mask = 0;
    for (int b = 0; b < 8; b++)
      if ((req.wstrb >> b) & 1) mask |= 0xffull << (8 * b);
    uint64_t& word = mem[req.waddr & 0x7fff];
    word = (word & ~mask) | (req.wdata & mask);
    writes++;
  }
}

AxiPeripheral::AxiPeripheral(const char* name, uint64_t seed)
    : name_(name), rng_(seed), ram_(PERIPH_BYTES / 8, 0) {
  drive();
}

uint64_t AxiPeripheral::read_word(uint64_t addr) {
  if (in_data_register(addr)) {
    uint64_t value = data_value(data_reads.size());
    data_reads.push_back({addr, value});
    return value;
  }
  if (in_fifo(addr)) {
    uint64_t value = fifo_value(pops.size());
    pops.push_back(value);
    return value;
  }
  if (in_periph(addr)) return ram_[(addr - PERIPH_BASE) / 8];
  return 0;
}

void AxiPeripheral::clock(const AxiReq& req, bool rst_n) {
  cycle_++;
  if (!rst_n) {
    // the bus side is reset with the block; stored registers survive
    aw_q_.clear();
    b_q_.clear();
    ar_q_.clear();
    r_q_.clear();
    aw_ready_ = w_ready_ = ar_ready_ = false;
    drive();
    return;
  }
  std::uniform_int_distribution<int> percent(0, 99);
  std::uniform_int_distribution<int> delay(0, max_delay_);

  // WRITE ADDRESS AND DATA
  if (req.aw_valid && out_.aw_ready) {
    Pending p{req.aw.id, req.aw.addr, req.aw.len, req.aw.size, int(req.aw.len) + 1, 0, 0};
    if (req.aw.addr >= ERROR_BASE && req.aw.addr < ERROR_BASE + 0x1000) p.resp = 2;
    if (!in_periph(req.aw.addr)) p.resp = 3;
    aw_q_.push_back(p);
  }
  if (req.w_valid && out_.w_ready) {
    if (aw_q_.empty()) {
      protocol_error = name_ + ": W beat before its AW (not supported by this model)";
    } else {
      Pending& p = aw_q_.front();
      uint64_t beat = p.len + 1 - p.beats_left;
      uint64_t addr = (p.addr & ~7ull) + 8 * beat;
      if (p.resp == 0) {
        uint64_t mask = 0;
        for (int b = 0; b < 8; b++)
          if ((req.w_strb >> b) & 1) mask |= 0xffull << (8 * b);
        if (!in_fifo(addr)) {
          uint64_t& word = ram_[(addr - PERIPH_BASE) / 8];
          word = (word & ~mask) | (req.w_data & mask);
        }
        writes.push_back({addr, req.w_data, req.w_strb});
      }
      p.beats_left--;
      if (req.w_last != (p.beats_left == 0)) protocol_error = name_ + ": WLAST misplaced";
      if (p.beats_left == 0) {
        p.due = cycle_ + delay(rng_);
        if (int(p.id) == slow_b_id) p.due += uint64_t(slow_b_extra);
        b_q_.push_back(p);
        aw_q_.pop_front();
      }
    }
  }
  if (out_.b_valid && req.b_ready) b_q_.erase(b_q_.begin() + long(b_pick_));

  // READ ADDRESS AND DATA
  if (req.ar_valid && out_.ar_ready) {
    Pending p{req.ar.id, req.ar.addr, req.ar.len, req.ar.size, int(req.ar.len) + 1, 0, 0};
    reads.push_back(req.ar.addr);
    uint64_t due = cycle_;
    if (read_max_ > 0) due += std::uniform_int_distribution<int>(read_min_, read_max_)(rng_);
    else due += delay(rng_);
    for (uint64_t beat = 0; beat <= p.len; beat++) {
      AxiRsp r;
      uint64_t addr = (p.addr & ~7ull) + 8 * beat;
      r.r_id = p.id;
      r.r_resp = (addr >= ERROR_BASE && addr < ERROR_BASE + 0x1000) ? 2
                 : in_periph(addr) || in_data_register(addr) ? 0
                                                             : 3;
      // the device takes its side effect when it answers, never twice
      r.r_data = r.r_resp == 0 ? read_word(addr) : 0;
      r.r_last = beat == p.len;
      r.r_valid = true;
      r_q_.push_back({due + beat, r});
    }
  }
  if (out_.r_valid && req.r_ready) r_q_.pop_front();

  aw_ready_ = percent(rng_) < ready_percent_;
  w_ready_ = percent(rng_) < ready_percent_;
  ar_ready_ = percent(rng_) < ready_percent_;
  drive();
}

void AxiPeripheral::drive() {
  AxiRsp o;
  o.aw_ready = aw_ready_ && !hold_aw;
  o.w_ready = w_ready_ && !aw_q_.empty();
  o.ar_ready = ar_ready_ && !hold_ar;
  b_pick_ = 0;
  for (size_t i = 0; b_any_order && i < b_q_.size(); i++) {
    bool older_same = false;
    for (size_t j = 0; j < i; j++) older_same |= b_q_[j].id == b_q_[i].id;
    if (!older_same && b_q_[i].due <= cycle_) {
      b_pick_ = i;
      break;
    }
  }
  if (!hold_b && !b_q_.empty() && b_q_[b_pick_].due <= cycle_) {
    o.b_valid = true;
    o.b_id = b_q_[b_pick_].id;
    o.b_resp = b_q_[b_pick_].resp;
  }
  if (!r_q_.empty() && r_q_.front().first <= cycle_) {
    o.r_valid = true;
    o.r_id = r_q_.front().second.r_id;
    o.r_data = r_q_.front().second.r_data;
    o.r_resp = r_q_.front().second.r_resp;
    o.r_last = r_q_.front().second.r_last;
  }
  out_ = o;
}
