#include "model.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <zlib.h>

RefModel::RefModel(const SpikeLog& log, const std::vector<uint8_t>& image, uint64_t core_seed)
    : log_(log), image_(image), core_seed_(core_seed) {
  for (size_t i = 0; i < log.insns.size(); i++) {
    const Insn& insn = log.insns[i];
    if (insn.load && in_fifo(insn.addr)) fifo_index_.push_back(i);
    if (!insn.store || !in_periph(insn.addr) || in_fifo(insn.addr)) continue;
    if (insn.addr >= ERROR_BASE && insn.addr < ERROR_BASE + 0x1000) continue;
    writes_.push_back({insn.addr & ~7ull, lane_data(insn.addr, insn.store_value), lane_strb(insn.addr, insn.size)});
    write_index_.push_back(i);
  }
}

std::vector<uint64_t> RefModel::tcm_at(size_t index) const {
  std::vector<uint64_t> mem(32768, 0);
  for (size_t i = 0; i < image_.size() && i < TCM_BYTES; i++)
    mem[i / 8] |= uint64_t(image_[i]) << (8 * (i % 8));
  for (size_t i = 0; i < index && i < log_.insns.size(); i++) {
    const Insn& insn = log_.insns[i];
    if (!insn.store || !in_tcm(insn.addr)) continue;
    uint64_t strb = lane_strb(insn.addr, insn.size);
    uint64_t data = lane_data(insn.addr, insn.store_value);
    uint64_t mask = 0;
    for (int b = 0; b < 8; b++)
      if ((strb >> b) & 1) mask |= 0xffull << (8 * b);
    uint64_t& word = mem[(insn.addr - TCM_BASE) / 8];
    word = (word & ~mask) | (data & mask);
  }
  return mem;
}

ArchState RefModel::state_at(size_t index) const {
  ArchState s = CoreHalf::initial_state(log_, core_seed_);
  for (size_t i = 0; i < index && i < log_.insns.size(); i++) {
    const Insn& insn = log_.insns[i];
    if (!insn.rd_we) continue;
    uint64_t value = insn.rd_value;
    auto it = fifo_values_.find(i);
    if (it != fifo_values_.end()) value = it->second;
    auto known = known_loads_.find(i);
    if (known != known_loads_.end()) value = known->second;
    s[insn.rd] = value;
  }
  s[STATE_PC] = index < log_.insns.size() ? log_.insns[index].pc : 0;
  s[STATE_INDEX] = index;
  s[STATE_INSTRET] = index;
  return s;
}

std::vector<DeviceWrite> RefModel::writes_before(size_t index) const {
  return std::vector<DeviceWrite>(writes_.begin(), writes_.begin() + std::ptrdiff_t(write_count_before(index)));
}

size_t RefModel::write_count_before(size_t index) const {
  return size_t(std::lower_bound(write_index_.begin(), write_index_.end(), index) - write_index_.begin());
}

size_t RefModel::fifo_reads_before(size_t index) const {
  size_t n = 0;
  while (n < fifo_index_.size() && fifo_index_[n] < index) n++;
  return n;
}

std::string RefModel::check_retire(size_t index, uint64_t value) {
  char text[200];
  if (index >= log_.insns.size()) return "retired past the end of the program";
  const Insn& insn = log_.insns[index];
  if (insn.load && in_fifo(insn.addr)) {
    // the k-th side-effecting read of the program gets the k-th value of the device
    size_t rank = fifo_reads_before(index);
    uint64_t expected = AxiPeripheral::fifo_value(rank);
    uint64_t masked = value;
    if (insn.size < 8) expected = load_extract(expected, 0, insn.size, insn.sign);
    auto it = fifo_values_.find(index);
    if (it != fifo_values_.end() && it->second != masked) {
      std::snprintf(text, sizeof text,
                    "re-executed side-effecting read at index %zu returned %016" PRIx64
                    ", first execution %016" PRIx64,
                    index, masked, it->second);
      return text;
    }
    fifo_values_[index] = masked;
    if (masked != expected) {
      std::snprintf(text, sizeof text,
                    "side-effecting read %zu (index %zu) returned %016" PRIx64 ", expected %016" PRIx64,
                    rank, index, masked, expected);
      return text;
    }
    return "";
  }
  auto known = known_loads_.find(index);
  if (known != known_loads_.end()) {
    if (value == known->second) return "";
    std::snprintf(text, sizeof text, "load %zu pc %08" PRIx64 " wrote x%d = %016" PRIx64 ", expected %016" PRIx64,
                  index, insn.pc, insn.rd, value, known->second);
    return text;
  }
  if (insn.rd_we && value != insn.rd_value) {
    std::snprintf(text, sizeof text,
                  "retire %zu pc %08" PRIx64 " wrote x%d = %016" PRIx64 ", expected %016" PRIx64,
                  index, insn.pc, insn.rd, value, insn.rd_value);
    return text;
  }
  return "";
}

std::string RefModel::check_device_writes(const std::vector<DeviceWrite>& seen,
                                          size_t committed_index, bool committed_known) const {
  const std::vector<DeviceWrite>& expected = writes_;
  char text[240];
  for (size_t i = 0; i < seen.size(); i++) {
    if (i >= expected.size()) return "device saw more writes than the program issued";
    const DeviceWrite& a = seen[i];
    const DeviceWrite& b = expected[i];
    uint64_t mask = 0;
    for (int k = 0; k < 8; k++)
      if ((b.strb >> k) & 1) mask |= 0xffull << (8 * k);
    if (a.addr != b.addr || a.strb != b.strb || (a.data & mask) != (b.data & mask)) {
      std::snprintf(text, sizeof text,
                    "device write %zu is %08" PRIx64 "/%02" PRIx64 "/%016" PRIx64
                    ", expected %08" PRIx64 "/%02" PRIx64 "/%016" PRIx64
                    " (duplicate, reordered or corrupted)",
                    i, a.addr, a.strb, a.data, b.addr, b.strb, b.data & mask);
      return text;
    }
  }
  if (committed_known) {
    size_t allowed = write_count_before(committed_index);
    if (seen.size() > allowed) {
      std::snprintf(text, sizeof text,
                    "device saw %zu writes, only %zu belong to committed intervals", seen.size(),
                    allowed);
      return text;
    }
  }
  return "";
}

std::string RefModel::check_fifo(const std::vector<uint64_t>& pops, size_t reached_index) const {
  size_t reached = fifo_reads_before(reached_index);
  char text[160];
  // one read may be issued ahead of the retire point
  if (pops.size() > reached + 1) {
    std::snprintf(text, sizeof text,
                  "device was popped %zu times, the program issued %zu side-effecting reads",
                  pops.size(), reached);
    return text;
  }
  return "";
}

std::string RefModel::check_restore(const ArchState& restored, size_t committed_index) const {
  ArchState expected = state_at(committed_index);
  char text[200];
  for (int i = 0; i < STATE_WORDS; i++) {
    if (restored[i] != expected[i]) {
      std::snprintf(text, sizeof text,
                    "restored word %d is %016" PRIx64 ", committed checkpoint (index %zu) has %016" PRIx64,
                    i, restored[i], committed_index, expected[i]);
      return text;
    }
  }
  return "";
}

std::string RefModel::check_tcm(const std::vector<uint64_t>& mem, size_t index) const {
  std::vector<uint64_t> expected = tcm_at(index);
  char text[200];
  for (size_t i = 0; i < expected.size(); i++) {
    if (mem[i] != expected[i]) {
      std::snprintf(text, sizeof text,
                    "TCM doubleword %zu is %016" PRIx64 ", expected %016" PRIx64 " at index %zu", i,
                    mem[i], expected[i], index);
      return text;
    }
  }
  return "";
}

uint32_t slot_crc(const std::vector<uint64_t>& words, uint64_t header0) {
  uLong crc = crc32(0L, Z_NULL, 0);
  unsigned char bytes[8];
  auto feed = [&](uint64_t word) {
    for (int b = 0; b < 8; b++) bytes[b] = uint8_t(word >> (8 * b));
    crc = crc32(crc, bytes, 8);
  };
  for (uint64_t word : words) feed(word);
  feed(header0);
  return uint32_t(crc);
}

void SlotModel::reset() {
  for (int s = 0; s < 2; s++) {
    words_[s].assign(STATE_WORDS, 0);
    committed_[s].clear();
    known_[s] = false;
    spoiled_[s] = false;
    header0_[s] = false;
    seq_[s] = 0;
  }
  newest_ = -1;
  slot_ = 0;
  position_ = 0;
  in_progress_ = false;
  acked_ = false;
  current_seq_ = 0;
  next_seq_ = 1;
}

void SlotModel::spoil(int slot) { spoiled_[slot] = true; }

void SlotModel::request() {
  in_progress_ = true;
  acked_ = false;
  current_seq_ = next_seq_++;
  slot_ = target();
  position_ = 0;
}

void SlotModel::snap() {
  if (!in_progress_) request();
  acked_ = true;
  slot_ = target();
  position_ = 0;
}

void SlotModel::word(uint64_t data) {
  if (words_[slot_].size() != size_t(STATE_WORDS)) words_[slot_].assign(STATE_WORDS, 0);
  if (position_ < words_[slot_].size()) words_[slot_][position_] = data;
  position_++;
}

void SlotModel::header0() { header0_[slot_] = true; }

void SlotModel::commit(int slot) {
  committed_[slot] = words_[slot];
  known_[slot] = true;
  spoiled_[slot] = false;
  header0_[slot] = false;
  seq_[slot] = current_seq_;
  newest_ = slot;
  in_progress_ = false;
}

int SlotModel::rollback() {
  int torn = in_progress_ && acked_ ? 1 : 0;
  in_progress_ = false;
  acked_ = false;
  return torn;
}

SlotModel::Check SlotModel::block_reset() {
  in_progress_ = false;
  Check check;
  for (int s = 0; s < 2; s++) {
    check.valid[s] = !torn(s);
    check.seq[s] = check.valid[s] ? seq_[s] : 0;
    check.torn += check.valid[s] ? 0 : 1;
  }
  if (check.valid[0] && check.valid[1]) check.newest = newer(seq_[1], seq_[0]) ? 1 : 0;
  else if (check.valid[0] || check.valid[1]) check.newest = check.valid[1] ? 1 : 0;
  check.next_seq = check.newest < 0 ? 1 : seq_[check.newest] + 1;
  check.target = check.newest < 0 ? 0 : 1 - check.newest;
  // an invalid slot is never trusted again, and the newest valid one leads
  for (int s = 0; s < 2; s++)
    if (!check.valid[s]) known_[s] = false;
  newest_ = check.newest;
  next_seq_ = check.next_seq;
  return check;
}

bool SlotModel::torn(int slot) const {
  return !known_[slot] || spoiled_[slot] || header0_[slot] || words_[slot] != committed_[slot];
}

std::vector<uint64_t> PinModel::edges(uint64_t until, uint64_t release, bool settle_edge) const {
  std::vector<uint64_t> result;
  for (size_t i = 0; i < events_.size(); i++) {
    const Event& e = events_[i];
    // two events in one cycle make one edge, with the pattern of the later and more severe one
    if (i + 1 < events_.size() && events_[i + 1].start == e.start) continue;
    uint64_t half = e.kind == Kind::FATAL ? 2 : 8;
    bool last = i + 1 == events_.size();
    uint64_t end = last ? until + 1 : events_[i + 1].start;
    uint64_t freed = e.release ? e.release : last ? release : 0;
    uint64_t c = e.start;
    if (e.kind == Kind::RECOVERABLE && freed) {
      uint64_t settle = std::max(freed, e.start + 16);
      for (; (settle_edge ? c <= settle : c < settle) && c < end; c += half) result.push_back(c);
      if (result.size() % 2 == 1 && c < end) result.push_back(c);
      continue;
    }
    for (; c < end; c += half) result.push_back(c);
  }
  return result;
}

const char* const SELFTEST_TARGET_NAMES[ST_TARGETS] = {"AW",     "AR",  "W",    "READY",  "TCM",    "RETIRE",
                                                       "CAN",    "CKPT", "guardian 0", "guardian 1",
                                                       "guardian 2", "guardian 3"};

int SelftestModel::width(int target) {
  // AX struct 61 bits, W struct 73 bits, tcm_req_t 89, retire_t 135, core_stat_t 69
  static const int widths[ST_TARGETS] = {62, 62, 74, 2, 89, 135, 4, 69, 1, 1, 1, 1};
  return target >= 0 && target < ST_TARGETS ? widths[target] : 1;
}

int SelftestModel::port_bit(int target, int bit) {
  // axi_req_t from the top: aw[199:139], aw_valid 138, w[137:65], w_valid 64,
  // b_ready 63, ar[62:2], ar_valid 1, r_ready 0
  switch (target) {
    case ST_AW: return 138 + bit;
    case ST_AR: return 1 + bit;
    case ST_W: return 64 + bit;
    case ST_READY: return bit == 1 ? 63 : 0;
    default: return bit;
  }
}

MissOutcome SelftestModel::miss(int target, uint64_t inject, bool rollback_mode, unsigned rollbacks,
                                unsigned rb_limit) {
  MissOutcome out;
  out.seen = inject + 2;
  out.pin = inject + 3;
  bool repeat = repeat_flag(target);
  if (!rollback_mode || repeat) {
    out.fatal = true;
    out.fatal_pin = out.pin;
    out.cause = 6;  // CAUSE_SELFTEST
    out.irq_status = 1u << 1;
    return out;
  }
  flags_ |= 1u << target;
  out.rollback = true;
  out.cnt_rollback = 1;
  out.irq_status = 1u << 0;
  if (rb_limit && rollbacks >= rb_limit) {
    out.escalates = true;
    out.fatal_pin = out.pin + 1;
    out.cause = 8;  // CAUSE_RB_REPEAT
    out.irq_status |= 1u << 1;
  }
  return out;
}

std::vector<ProgramWrite> program_writes(const SpikeLog& log, int max_beats) {
  std::vector<ProgramWrite> writes;
  size_t i = 0;
  while (i < log.insns.size()) {
    const Insn& insn = log.insns[i];
    if (!insn.store || in_tcm(insn.addr)) {
      i++;
      continue;
    }
    ProgramWrite w;
    w.first = i;
    w.beats = max_beats > 1 ? int(store_burst(log, i, max_beats)) : 1;
    w.addr = w.beats > 1 ? insn.addr & ~7ull : insn.addr;
    writes.push_back(w);
    i += size_t(w.beats);
  }
  return writes;
}

int HeldBeatModel::word(size_t write, int beat) const {
  if (write >= writes_.size() || writes_[write].beats > MAX_BURST) return -1;
  uint64_t before = 0;
  for (size_t k = 0; k < write; k++)
    if (writes_[k].beats <= MAX_BURST) before += uint64_t(writes_[k].beats);
  return int((before + uint64_t(beat)) % WORDS);
}

void HeldBeatModel::flip(size_t write, int beat, int bit) {
  auto& bits = flips_[{write, beat}];
  if (bit < 64) bits.first ^= 1ull << bit;
  else bits.second ^= 1ull << (bit - 64);
}

HeldBeatModel::Release HeldBeatModel::release(size_t first, size_t last) const {
  Release out;
  for (size_t k = first; k < last && k < writes_.size(); k++) {
    for (int beat = 0; beat < writes_[k].beats; beat++) {
      auto it = flips_.find({k, beat});
      if (it == flips_.end()) continue;
      int flipped = __builtin_popcountll(it->second.first) + __builtin_popcountll(it->second.second);
      if (flipped == 1) {
        out.corrected++;
      } else if (flipped == 2) {
        out.uncorrectable = true;
        out.bad_write = k;
        out.bad_beat = beat;
        return out;
      } else if (flipped > 2) {
        out.unspecified = "more than two flipped bits in write " + std::to_string(k) + " beat " +
                          std::to_string(beat);
        return out;
      }
    }
    out.leave++;
  }
  return out;
}

void HeldCommandModel::toggle(Flips& flips, int bit) {
  if (bit < 64) flips.first ^= 1ull << bit;
  else flips.second ^= 1ull << (bit - 64);
}

int HeldCommandModel::count(const Flips& flips) {
  return __builtin_popcountll(flips.first) + __builtin_popcountll(flips.second);
}

void HeldCommandModel::flip_command(size_t write, int bit) { toggle(commands_[write], bit); }

void HeldCommandModel::flip_beat(size_t write, int beat, int bit) { toggle(beats_[{write, beat}], bit); }

HeldCommandModel::Release HeldCommandModel::release(const std::vector<int>& beats, size_t first, size_t last) const {
  Release out;
  auto command_bits = [this](size_t write) {
    auto it = commands_.find(write);
    return it == commands_.end() ? 0 : count(it->second);
  };
  for (size_t k = first; k < last && k < beats.size(); k++) {
    int flipped = command_bits(k);
    if (flipped > 2) {
      out.unspecified = "more than two flipped bits in command " + std::to_string(k);
      return out;
    }
    if (flipped == 2) {
      // no beat of the write is read, and no later command is taken
      out.uncorrectable = true;
      out.bad_write = k;
      out.bad_command = true;
      return out;
    }
    out.corrected += flipped;
    for (int beat = 0; beat < beats[k]; beat++) {
      auto it = beats_.find({k, beat});
      int bits = it == beats_.end() ? 0 : count(it->second);
      if (bits > 2) {
        out.unspecified = "more than two flipped bits in write " + std::to_string(k) + " beat " + std::to_string(beat);
        return out;
      }
      if (bits == 2) {
        out.uncorrectable = true;
        out.bad_write = k;
        // The next command can be decoded before this beat's result, and its
        // correction is then counted.
        if (k + 1 < last && command_bits(k + 1) == 1 && beat + 4 >= beats[k])
          out.unspecified = "a corrected command right behind an uncorrectable beat";
        return out;
      }
      out.corrected += bits;
    }
    out.leave++;
  }
  return out;
}

// AXI4 BURSTS

uint64_t axi_beat_addr(const AxiAx& ax, int beat) {
  const uint64_t bytes = 1ull << ax.size;
  const uint64_t aligned = ax.addr & ~(bytes - 1);
  if (ax.burst == 0 || beat == 0) return ax.addr;
  if (ax.burst == 2) {
    const uint64_t total = bytes * (ax.len + 1);
    const uint64_t boundary = ax.addr - ax.addr % total;
    return boundary + (aligned - boundary + uint64_t(beat) * bytes) % total;
  }
  return aligned + uint64_t(beat) * bytes;
}

uint64_t axi_lanes(uint64_t addr, uint64_t size) {
  const uint64_t bytes = 1ull << size;
  const uint64_t lower = addr & 7;
  const uint64_t upper = (addr & ~(bytes - 1) & 7) + bytes - 1;
  uint64_t lanes = 0;
  for (uint64_t lane = lower; lane <= upper && lane < 8; lane++) lanes |= 1ull << lane;
  return lanes;
}

uint64_t axi_beat_lanes(const AxiAx& ax, int beat) { return axi_lanes(axi_beat_addr(ax, beat), ax.size); }

bool axi_wrap_legal(const AxiAx& ax) {
  const uint64_t bytes = 1ull << ax.size;
  const bool length = ax.len == 1 || ax.len == 3 || ax.len == 7 || ax.len == 15;
  return ax.burst == 2 && length && ax.addr % bytes == 0;
}

uint64_t window_beat_addr(const AxiAx& ax, int beat) {
  if (ax.burst == 0 || (ax.burst == 2 && axi_wrap_legal(ax))) return axi_beat_addr(ax, beat) & 0xfff;
  const uint64_t bytes = 1ull << ax.size;
  uint64_t addr = ax.addr & 0xfff;
  for (int k = 0; k < beat; k++) addr = ((addr & ~(bytes - 1)) + bytes) & 0xfff;
  return addr;
}

// VOTING
const char* const VOTE_OUTCOME_NAMES[4] = {"none", "outvote", "rollback", "fatal"};

uint32_t VoteModel::flags(const uint32_t slices[3]) const {
  static const int halves[NUM_PAIRS][2] = {{0, 1}, {0, 2}, {1, 2}};
  uint32_t set = 0;
  for (int p = 0; p < NUM_PAIRS; p++) {
    int a = halves[p][0], b = halves[p][1];
    bool out = (odd_out_ == ODD_CHECKER && (a == 1 || b == 1)) || (odd_out_ == ODD_THIRD && (a == 2 || b == 2));
    if (!out && (slices[a] | slices[b])) set |= 1u << p;
  }
  return set;
}

VoteOutcome VoteModel::decide(const uint32_t slices[3], OddHalf* odd) const {
  if (odd) *odd = ODD_NONE;
  uint32_t set = flags(slices);
  if (!set) return VoteOutcome::NONE;
  if (in_rollback_) return VoteOutcome::FATAL;
  // The CAN slice takes no part in the decision, so a CAN difference is a mismatch.
  const uint32_t can = 1u << CAN_SLICE;
  bool can_only_diff = ((slices[0] | slices[1] | slices[2]) & can) != 0;
  if (odd_out_ != ODD_NONE || can_only_diff) return VoteOutcome::ROLLBACK;
  const uint32_t mc = 1u << PAIR_MAIN_CHK, mt = 1u << PAIR_MAIN_THD, ct = 1u << PAIR_CHK_THD;
  if (set == (mc | ct)) {
    if (odd) *odd = ODD_CHECKER;
    return VoteOutcome::OUTVOTE;
  }
  if (set == (mt | ct)) {
    if (odd) *odd = ODD_THIRD;
    return VoteOutcome::OUTVOTE;
  }
  return VoteOutcome::ROLLBACK;
}

std::vector<VoteInjection> vote_selftest_order(OddHalf odd_out) {
  auto made = [odd_out](VotePair p) {
    if (odd_out == ODD_CHECKER) return p == PAIR_MAIN_THD;
    if (odd_out == ODD_THIRD) return p == PAIR_MAIN_CHK;
    return true;
  };
  std::vector<VoteInjection> order;
  for (int k = ST_AW; k <= ST_CKPT; k++) order.push_back({k, PAIR_MAIN_CHK, made(PAIR_MAIN_CHK)});
  for (int ch = 0; ch < 4; ch++) order.push_back({ST_GUARD0 + ch, PAIR_MAIN_CHK, true});
  for (int k = ST_AW; k <= ST_CKPT; k++) order.push_back({k, PAIR_MAIN_THD, made(PAIR_MAIN_THD)});
  for (int k = ST_AW; k <= ST_CKPT; k++) order.push_back({k, PAIR_CHK_THD, made(PAIR_CHK_THD)});
  for (int ch = 0; ch < 4; ch++) order.push_back({ST_GUARD0 + ch, PAIR_MAIN_THD, true});
  return order;
}
