#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "ports.h"
#include "spike_log.h"

constexpr int STATE_WORDS = 96;
constexpr int STATE_PC = 32;
constexpr int STATE_INDEX = 33;
constexpr int STATE_INSTRET = 34;

using ArchState = std::array<uint64_t, STATE_WORDS>;

// Inputs of a half in one cycle, as driven by the block
struct HalfInputs {
  bool rst_n = false;
  CoreCtrl ctrl;
  TcmRsp tcm;
  AxiRsp axi;
};

// Outputs of a half, registered
struct HalfOutputs {
  TcmReq tcm;
  AxiReq axi;
  Retire retire;
  CoreStat stat;
};

// Events of one clock edge, for the scoreboards
struct HalfEvents {
  bool retired = false;
  size_t index = 0;
  uint64_t value = 0;
  bool snapped = false;
  bool restored = false;
  bool started = false;  // first instruction after a reset or a release
  bool tcm_store = false;
  uint64_t tcm_addr = 0, tcm_data = 0, tcm_strb = 0;
  bool axi_write = false;
  uint64_t axi_addr = 0, axi_data = 0, axi_strb = 0;
  bool fifo_read = false;
  bool read_answer = false;  // an AXI4 read answered to this half
  bool fifo_answer = false;  // the same, for the side-effecting window
  std::string protocol_error;
};

// A core half that replays a Spike commit log. Register writes come from the
// log except for loads, which take the data returned by the block, and store
// data comes from the register file, so a corrupted register or TCM word
// reaches the outputs.
class CoreHalf {
 public:
  CoreHalf(const char* name, const SpikeLog& log, uint64_t seed);

  const HalfOutputs& outputs() const { return out_; }
  HalfEvents clock(const HalfInputs& in);

  ArchState state() const;
  ArchState shadow() const { return shadow_; }
  static ArchState initial_state(const SpikeLog& log, uint64_t seed);

  // fault hooks
  void flip_state_bit(int word, int bit);
  void flip_shadow_bit(int word, int bit);

  size_t index() const { return index_; }
  uint64_t snapshots() const { return snapshots_; }
  int stream_pos() const { return streaming_ && stream_hold_ == 0 ? stream_pos_ : -1; }
  void set_stream_delay(int cycles) { stream_delay_ = cycles; }
  void set_se_windows(bool active) { se_windows_ = active; }
  bool halted() const { return halted_; }
  bool running() const { return run_ && !halted_; }
  bool in_reset() const { return in_reset_; }

 private:
  enum class Op { IDLE, EXEC, TCM_ISSUE, TCM_WAIT, AXI_WRITE, AXI_BWAIT, AXI_READ, AXI_WAIT };

  void reset_state();
  void load_state(const ArchState& s);
  bool waiting_unaccepted() const;
  void issue(HalfEvents& ev);
  void complete(uint64_t value, HalfEvents& ev);
  void drive();

  std::string name_;
  const SpikeLog& log_;
  uint64_t seed_;
  HalfOutputs out_;

  bool in_reset_ = true;
  bool run_ = false;
  bool halted_ = false;
  bool halt_ack_ = false;
  size_t index_ = 0;
  std::array<uint64_t, 32> x_{};
  std::array<uint64_t, STATE_WORDS - STATE_INSTRET> extra_{};
  Op op_ = Op::IDLE;
  bool aw_done_ = false, w_done_ = false;
  bool suppress_issue_ = false;
  int outstanding_b_ = 0;
  int outstanding_r_ = 0;

  bool snap_ack_ = false;
  bool streaming_ = false;
  int stream_pos_ = 0;
  int stream_delay_ = 0;  // cycles between snap_ack and the first stream word
  int stream_hold_ = 0;
  uint64_t snapshots_ = 0;
  ArchState shadow_{};

  int restore_pos_ = 0;
  ArchState restore_buf_{};
  bool just_released_ = false;
  bool se_windows_ = false;  // side-effecting windows apply (rollback mode)
};
