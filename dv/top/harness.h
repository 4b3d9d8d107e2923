#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vflm_top.h"
#include "can.h"
#include "core_half.h"
#include "devices.h"
#include "hier.h"
#include "loopback.h"
#include "model.h"
#include "ports.h"
#include "regs.h"
#include "spike_log.h"

constexpr int CAN_CHANNELS = 4;
constexpr int STAGGER = 2;
constexpr int PIN_LATENCY = 3;
constexpr int CAN_RESET_BIT_CLOCKS = 80;  // CAN_BTc reset value, 1 Mbit/s

enum Slice { S_AW, S_AR, S_W, S_READY, S_TCM, S_RETIRE, S_CAN, S_CKPT, S_STATE, NUM_FAULT_SLICES };
extern const char* const SLICE_NAMES[NUM_FAULT_SLICES];

enum Mode { MODE_FAIL_SILENT = 0, MODE_ROLLBACK = 1, MODE_SPLIT = 2, MODE_VOTING = 3 };

enum Half { HALF_MAIN, HALF_CHECKER, HALF_THIRD, NUM_HALVES };
extern const char* const HALF_NAMES[NUM_HALVES];

struct FaultPlan {
  uint64_t earliest = 0;
  bool main = false;  // which half is corrupted
  Slice slice = S_RETIRE;
  bool third = false;  // the third half instead, whatever main says
  int bit = -1;  // a chosen bit of the slice's packed port value, else a random one
  Half half() const { return third ? HALF_THIRD : main ? HALF_MAIN : HALF_CHECKER; }
};

struct FaultRecord {
  FaultPlan plan;
  uint64_t inject_cycle = 0;
  uint64_t diverge_cycle = 0;  // D: the cycle the checker drives the differing value
  int bit = 0;
  bool injected = false;
  uint64_t snapshots = 0;  // of the corrupted half at injection
};

struct CommitRecord {
  uint64_t cycle;
  int slot;
  uint32_t seq;
  size_t index;  // replay position of the committed state
  bool crc_ok;
  bool matches_stream;
};

struct HarnessOptions {
  std::string main_log, chk_log, image;
  std::string chk_image;  // with chk_log, the checker's own program for split mode
  uint64_t seed = 1;
  std::string vcd;
  std::string slot_path[2];
  std::string log_path;
  int can_bit_clocks = 80;
  int axi_max_delay = 8;
  int axi_ready_percent = 70;
  bool loopback = false;  // a stand-in of wires replaces the block
};

class Harness {
 public:
  explicit Harness(const HarnessOptions& options);
  ~Harness();

  bool ok() const { return load_error_.empty(); }
  const std::string& load_error() const { return load_error_; }

  // CLOCK
  void step();
  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) step();
  }
  bool run_until(uint64_t limit, const std::function<bool()>& done);
  void set_reset(bool asserted) { rst_n_ = !asserted; }
  uint64_t cycle() const { return cycle_; }

  // APB4
  bool apb(bool write, uint32_t addr, uint32_t wdata, uint32_t& rdata, bool& slverr,
           int max_cycles = 50, uint32_t strb = 0xf);
  uint32_t read_reg(uint32_t addr, bool* slverr = nullptr);
  bool write_reg(uint32_t addr, uint32_t value);  // returns PSLVERR
  bool set_mode(Mode mode, uint64_t limit = 200000);
  void configure_windows();
  // CAN_WIN enabled at base (address bits 31:16), and the harness told of it
  void open_can_window(uint32_t base) {
    write_reg(reg::CAN_WIN, (base << 16) | 1);
    can_window = base;
  }

  // FAULTS
  void plan_fault(const FaultPlan& plan) { plans_.push_back(plan); }
  std::vector<FaultRecord> faults;
  void flip_slot_bit(int slot, int word, int bit);
  // data bits of a slot word, false when the slot RAM is not reachable
  bool read_slot_word(int slot, int word, uint64_t& data) const;
  // Chosen flips: called in every cycle for each half with its packed outputs,
  // after the planned faults and before the block sees them
  std::function<void(bool main, BitVec& axi, BitVec& tcm, BitVec& retire, BitVec& stat, BitVec& can)>
      port_hook;
  // The same for all three halves, after port_hook
  std::function<void(Half half, BitVec& axi, BitVec& tcm, BitVec& retire, BitVec& stat, BitVec& can)>
      half_hook;
  // Called at the end of every cycle with the values at the block's ports in it
  std::function<void(uint64_t cycle, const BlockIn& in, const BlockOut& out)> cycle_hook;
  // Replaces can_rxd_i, given the harness's own bus, for a bench with a bus model of its own
  std::function<uint32_t(uint32_t rxd)> rxd_hook;

  // OBSERVATIONS
  std::vector<uint64_t> err_edges;
  std::vector<uint64_t> err_edges_from(uint64_t first) const {
    std::vector<uint64_t> edges;
    for (uint64_t c : err_edges)
      if (c >= first) edges.push_back(c);
    return edges;
  }
  std::vector<uint64_t> irq_rises;
  uint64_t rst_req_rise = 0;
  uint64_t main_rst_rise = 0, chk_rst_rise = 0, thd_rst_rise = 0;
  uint64_t apb_waits = 0;
  uint64_t release_cycle = 0;  // first cycle with rst_ni at 1
  int reset_value_errors = 0;
  const BlockOut& pins() const { return out_; }
  bool rst_req_seen = false;
  std::vector<CommitRecord> commits;
  std::vector<ArchState> main_snapshots;
  std::vector<uint64_t> main_restart_cycles;  // first instruction after a release
  std::vector<uint64_t> restore_cycles, chk_restore_cycles;
  std::vector<ArchState> main_restored, chk_restored;
  std::vector<uint64_t> thd_restore_cycles, thd_restart_cycles, thd_rst_falls;
  std::vector<ArchState> thd_restored;
  uint64_t thd_retired = 0, thd_run_cycles = 0;  // cycles with thd_rst_no high
  // The third half takes the checker's settings (stream delay, read-ahead,
  // backpressure) every cycle, off for a test that gives it its own
  bool thd_follows_checker = true;
  uint64_t chk_switch_cycle = 0;  // the checker started its own program
  size_t chk_writes_at_switch = 0;
  std::vector<std::string> errors;  // scoreboard failures
  bool check_retire = true;
  bool check_reset_values = false;  // tests of reset behaviour turn it on
  // writes of the interval before the last commit must have left at each commit
  // (a bound of the tests, not of the specification), off for a slow bus
  bool check_release_lag = true;
  // the peripheral's writes are the program's, in order (off when a test drives its own writes)
  bool check_program_writes = true;
  bool fault_window = false;
  // B and R toward the main stay shown with a stable payload until their
  // handshake or the assertion of main_rst_no
  bool check_response_hold = true;
  std::vector<uint64_t> response_hold_cycles;  // cycles in which that rule broke
  uint64_t main_retired = 0, main_tcm_stores = 0, main_tcm_stalls = 0;
  size_t main_max_index = 0;
  // flag_boundaries: expected first flag clock, 0 when the main copy was not transmitting
  std::array<std::vector<uint64_t>, CAN_CHANNELS> disagree_cycles, flag_starts, flag_boundaries;
  int txd_violations = 0;
  int can_reset_violations = 0;  // a copy's TX dominant in reset or before bus integration
  // CAN TX bits of the main (0), checker (1) and third (2) copies that a test inverts as
  // an upset in the cycle being driven, which the reset check leaves out. Benches add
  // theirs in port_hook and thd_can_hook.
  std::array<uint32_t, 3> can_upset{};

  // INTERRUPT LINES
  uint32_t irq_lines = 0;                   // driven on irq_i
  bool irq_toggle = false;                  // irq_i changes every few cycles, line 0 always set
  std::vector<uint64_t> irq_masked_cycles;  // main_irq_o forced to 0 with irq_i set
  std::vector<uint64_t> fifo_answer_cycles;  // side-effecting reads answered to the main
  std::vector<size_t> fifo_answer_index;

  // CAN REGISTER PORT
  uint32_t can_window = 0;  // CAN_WIN base (address bits 31:16), 0 when off
  std::vector<DeviceWrite> can_reg_writes;
  uint64_t can_reg_reads = 0, chk_can_reg_accesses = 0;
  std::map<uint64_t, uint64_t> can_regs, chk_can_regs;

  // FIRST REQUEST OF EACH KIND AFTER A RESET OR RELEASE
  struct FirstRequest {
    uint64_t cycle;
    char kind;  // t (TCM), w (AXI4 write), r (AXI4 read)
    bool accepted;
  };
  std::vector<FirstRequest> first_requests;

  // PERMANENT FAULTS AND BUS FAULTS
  int stuck_retire_bit = -1;  // checker retire bit stuck at 0
  std::vector<uint64_t> stuck_changes;  // cycles in which the stuck bit differed
  std::array<bool, CAN_CHANNELS> bus_stuck{};  // bus held dominant

  // main half AXI4 handshakes, for responses after a rollback
  uint64_t main_ar_count = 0, main_r_count = 0, chk_r_count = 0;

  // SYSTEM BUS
  struct BusRead {
    uint64_t cycle;   // first cycle presented on axi_req_o
    uint64_t addr;
    size_t b_before;  // B handshakes in earlier cycles
  };
  std::vector<BusRead> bus_reads;
  std::vector<uint64_t> bus_b_cycles;
  uint64_t bus_r_count = 0;
  bool slots_attached() const { return slot_view_[0].attached() && slot_view_[1].attached(); }

  // MODELS
  SpikeLog main_log, chk_log;
  std::vector<uint8_t> image, chk_image;
  std::unique_ptr<CoreHalf> main, chk, thd;
  TcmMacro tcm, chk_tcm;
  std::unique_ptr<AxiPeripheral> device, chk_device;
  std::vector<CanCopy> main_can, chk_can;
  // The third half's copies see what the checker's see and are reset and restarted with
  // them, also while thd_rst_no is low. thd_can_hook may replace their TX on thd_can_tx_i.
  std::vector<CanCopy> thd_can;
  std::function<void(uint32_t& can)> thd_can_hook;
  uint32_t thd_can_tx = 0xf;  // driven on thd_can_tx_i in the last cycle
  std::vector<CanNode> can_node;
  std::unique_ptr<RefModel> model;
  std::unique_ptr<RefModel> chk_model;  // the checker's own program
  Mode mode = MODE_FAIL_SILENT;
  bool err() const { return err_; }
  bool rst_req() const { return rst_req_; }
  bool irq() const { return irq_; }
  bool main_in_reset() const { return !main_rst_n_; }
  bool thd_in_reset() const { return !thd_rst_n_; }
  // writes are held to their commit and the pair rolls back
  bool rollback_like() const { return mode == MODE_ROLLBACK || mode == MODE_VOTING; }
  // what the third half drove in the cycle just run, after any flips
  struct ThirdPorts {
    AxiReq axi;
    TcmReq tcm;
    Retire retire;
    CoreStat stat;
    uint32_t can_tx = 0xf;
  };
  const ThirdPorts& thd_ports() const { return thd_in_; }
  // The main's halt in the cycle being driven, for a port_hook. halt comes from
  // a flop, so it is known before the inputs of the cycle are applied.
  bool main_halt_now() const;
  // Channels whose copies of one half are held in reset in the cycle being driven
  // (rst_ni or can_ctl reset), where their TX must be recessive
  uint32_t can_held(bool main) const;
  uint32_t can_held_thd() const { return can_held(false); }
  void fail(const std::string& text);
  void restart_program() {
    device->writes.clear();
    device->pops.clear();
    model->restart();
    main_max_index = 0;
    commits.clear();
    main_snapshots.clear();
  }
  void close_vcd() { vcd_.close(); }
  // Bit time of one channel for its copies, its bus node and the guardian checks
  void set_can_bit_clocks(int channel, int clocks);
  Loopback& loopback() { return loopback_; }

 private:
  void drive();
  void read_outputs();
  void sample();
  void apply_faults(BitVec& bits, Half half, Slice slice, bool active, int lo, int hi,
                    int valid_bit);
  void watch_slots();
  void watch_can();

  HarnessOptions options_;
  std::string load_error_;
  VerilatedContext* context_ = nullptr;
  Vflm_top* dut_ = nullptr;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  bool rst_n_ = false;

  // values sampled this cycle
  bool main_rst_n_ = false, chk_rst_n_ = false, thd_rst_n_ = false;
  ThirdPorts thd_in_;
  bool err_ = false, rst_req_ = false, irq_ = false, last_err_ = false, last_irq_ = false;
  ApbReq apb_req_;
  ApbRsp apb_rsp_;

  std::vector<FaultPlan> plans_;
  bool tcm_check_pending_ = false;
  uint64_t rst_low_cycle_ = 0;
  bool left_power_up_ = false;  // reset values are checked in every test until then
  uint64_t trace_until_ = 0;
  // TOP_TRACE=N prints the pins of the first N cycles
  BlockIn in_;
  BlockOut out_;
  Loopback loopback_;
  RamView slot_view_[2];
  uint64_t slot_h1_[2] = {~0ull, ~0ull};

  // CAN pins
  std::deque<std::array<int, CAN_CHANNELS>> txd_line_, rxd_line_, main_tx_hist_;
  std::array<int, CAN_CHANNELS> bus_{};
  struct GuardState {
    enum { HELD, ARMED, BLOCKED, FLAG, AFTER, REARM } state = HELD;
    uint64_t until = 0;
    uint64_t chk_restart_due = 0;
    uint64_t armed_at = 0;
    uint64_t rx_dominant = 0;  // last cycle with can_rxd_i dominant since the reset
    uint64_t shortest_bit = 0, longest_bit = 0;  // bit times since the reset
  };
  std::array<GuardState, CAN_CHANNELS> guard_{};
  // recessive RX clocks of each copy since its reset or restart, until integrated
  std::array<std::array<uint64_t, CAN_CHANNELS>, 3> can_quiet_{};
  std::array<std::array<bool, CAN_CHANNELS>, 3> can_integrating_{};
  std::array<std::array<uint64_t, CAN_CHANNELS>, 3> can_integrate_bit_{};
  std::array<uint32_t, 2> can_hooked_{};  // CAN TX bits that port_hook changed in the cycle
  void watch_can_reset();
  std::array<int, CAN_CHANNELS> can_bit_clocks_{};
  PinVcd vcd_;
  std::deque<uint32_t> irq_hist_, main_irq_hist_;
  std::deque<BitVec> main_can_reg_hist_;
  uint64_t can_reg_rdata_ = 0;
  AxiReq last_axi_;
  AxiRsp last_axi_rsp_;
  AxiRsp last_main_rsp_;
  AxiReq last_main_req_;
  bool last_main_live_ = false;
  std::array<bool, 3> first_req_pending_{};
  bool bus_ar_waiting_ = false;
  void watch_ports();
};

// COMMON STEPS
inline void reset_block(Harness& h, int cycles = 8) {
  h.set_reset(true);
  h.run(cycles);
  h.set_reset(false);
}

// The main half has retired a few instructions since the call.
inline bool wait_running(Harness& h, uint64_t limit = 5000) {
  uint64_t start = h.main_retired;
  return h.run_until(limit, [&] { return h.main_retired > start + 10; });
}

// Cycles the main takes to retire count more instructions, 0 when it needs over 4 per instruction
inline uint64_t retire_cycles(Harness& h, uint64_t count) {
  uint64_t start_cycle = h.cycle(), start = h.main_retired;
  if (!h.run_until(count * 4, [&] { return h.main_retired >= start + count; })) return 0;
  return h.cycle() - start_cycle;
}
