#include "harness.h"

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <algorithm>
#include <functional>

#include "check.h"
#include "verilated.h"
#include "verilated_vpi.h"

const char* const SLICE_NAMES[NUM_FAULT_SLICES] = {"aw",  "ar",     "w",   "ready", "tcm",
                                                   "retire", "can", "ckpt", "state"};
const char* const HALF_NAMES[NUM_HALVES] = {"main", "checker", "third"};

// clock edges before power-up, past the two-flop reset synchronizer
static constexpr int POWER_UP_CLOCKS = 4;

static std::vector<uint8_t> read_binary(const std::string& path) {
  std::ifstream in(path, std::ios::binary);
  return std::vector<uint8_t>((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
}

Harness::Harness(const HarnessOptions& options) : options_(options), rng_(options.seed) {
  std::string error;
  if (!main_log.read(options.main_log, error)) load_error_ = error;
  const std::string& chk_path = options.chk_log.empty() ? options.main_log : options.chk_log;
  if (load_error_.empty() && !chk_log.read(chk_path, error)) load_error_ = error;
  image = read_binary(options.image);
  if (load_error_.empty() && image.empty()) load_error_ = "empty TCM image " + options.image;
  if (!options.chk_image.empty()) {
    chk_image = read_binary(options.chk_image);
    if (load_error_.empty() && chk_image.empty()) load_error_ = "empty TCM image " + options.chk_image;
    if (load_error_.empty() && options.chk_log.empty()) load_error_ = "checker image without a checker log";
  }

  context_ = new VerilatedContext;
  std::string seed_arg = "+verilator+seed+" + std::to_string(options.seed);
  std::string reset_arg = "+verilator+rand+reset+2";
  if (const char* mode = std::getenv("TOP_RAND_RESET")) reset_arg = std::string("+verilator+rand+reset+") + mode;
  const char* argv[] = {"tb_top", reset_arg.c_str(), seed_arg.c_str()};
  context_->commandArgs(3, argv);
  // A failed assertion in the block is reported as a test failure instead of ending the run.
  context_->fatalOnError(false);
  dut_ = new Vflm_top(context_, "TOP");

  main = std::make_unique<CoreHalf>("main", main_log, 7);
  // The checker starts on the main's program, because the block starts in lockstep.
  chk = std::make_unique<CoreHalf>("checker", main_log, 7);
  thd = std::make_unique<CoreHalf>("third", main_log, 7);
  tcm.load_image(image);
  chk_tcm.load_image(chk_image.empty() ? image : chk_image);
  device = std::make_unique<AxiPeripheral>("device", options.seed * 3 + 1);
  chk_device = std::make_unique<AxiPeripheral>("checker device", options.seed * 5 + 2);
  device->set_latency(options.axi_max_delay, options.axi_ready_percent);
  chk_device->set_latency(options.axi_max_delay, options.axi_ready_percent);
  for (int c = 0; c < CAN_CHANNELS; c++) {
    main_can.emplace_back(options.can_bit_clocks);
    chk_can.emplace_back(options.can_bit_clocks);
    thd_can.emplace_back(options.can_bit_clocks);
    can_node.emplace_back(options.can_bit_clocks);
    can_bit_clocks_[c] = options.can_bit_clocks;
  }
  model = std::make_unique<RefModel>(main_log, image, 7);
  if (!chk_image.empty()) chk_model = std::make_unique<RefModel>(chk_log, chk_image, 7);
  for (int i = 0; i < 4; i++) {
    txd_line_.push_back({1, 1, 1, 1});
    rxd_line_.push_back({1, 1, 1, 1});
  }
  for (int i = 0; i < STAGGER; i++) main_tx_hist_.push_back({1, 1, 1, 1});
  bus_.fill(1);
  if (!options.vcd.empty()) vcd_.open(options.vcd, CAN_CHANNELS);
  if (const char* trace = std::getenv("TOP_TRACE")) trace_until_ = std::strtoull(trace, nullptr, 0);

  // POWER-UP
  // A reset net behind the block's synchronizer can start at 0 from the random
  // initial state, and its flops then see no edge when rst_ni falls. The block is
  // clocked with rst_ni at 1 until the synchronizer is released, so that rst_ni
  // falls as a real edge on every reset net. Assertions stay off until then,
  // because the state before the reset is random.
  const bool assertions = context_->assertOn();
  context_->assertOn(false);
  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->eval();
  for (int i = 0; i < POWER_UP_CLOCKS; i++) {
    context_->timeInc(1);
    dut_->clk_i = 1;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk_i = 0;
    dut_->eval();
  }
  context_->timeInc(1);
  dut_->rst_ni = 0;
  dut_->eval();
  context_->gotError(false);
  context_->assertOn(assertions);
  // Given paths are below flm_top (u_slots.u_ram.mem) or complete VPI names. A
  // path may end in :N for a slot that starts at word N of a shared array.
  for (int s = 0; s < 2; s++) {
    std::string path = options.slot_path[s];
    int offset = 0;
    size_t colon = path.rfind(':');
    if (colon != std::string::npos) {
      offset = std::atoi(path.c_str() + colon + 1);
      path.erase(colon);
    }
    if (!path.empty() && !slot_view_[s].attach(path, offset)) slot_view_[s].attach("TOP.flm_top." + path, offset);
  }
  if (!slots_attached()) {
    // Without given paths, the two 128 x 72 arrays whose path names a slot are
    // taken, or the two halves of one 256 x 72 array.
    std::vector<std::string> slots, shared;
    for (const RamInfo& ram : find_rams()) {
      if (ram.width != 72 || ram.path.find("slot") == std::string::npos) continue;
      if (ram.depth == 128) slots.push_back(ram.path);
      if (ram.depth == 256) shared.push_back(ram.path);
    }
    std::sort(slots.begin(), slots.end());
    if (slots.size() == 2) {
      slot_view_[0].attach(slots[0]);
      slot_view_[1].attach(slots[1]);
    } else if (shared.size() == 1) {
      slot_view_[0].attach(shared[0], 0);
      slot_view_[1].attach(shared[0], 128);
    }
  }
}

Harness::~Harness() {
  vcd_.close();
  dut_->final();
  delete dut_;
  delete context_;
}

void Harness::fail(const std::string& text) {
  if (errors.size() < 20) {
    std::printf("  [cycle %" PRIu64 "] %s\n", cycle_, text.c_str());
  }
  errors.push_back(text);
}

bool Harness::read_slot_word(int slot, int word, uint64_t& data) const {
  uint64_t high = 0;
  return slot_view_[slot].read(word, data, high);
}

// FAULT INJECTION
void Harness::apply_faults(BitVec& bits, Half half, Slice slice, bool active, int lo, int hi,
                           int valid_bit) {
  const bool is_main = half == HALF_MAIN;
  for (size_t i = 0; i < plans_.size(); i++) {
    FaultPlan& plan = plans_[i];
    if (plan.half() != half || plan.slice != slice || cycle_ < plan.earliest) continue;
    if (!active) continue;
    std::uniform_int_distribution<int> pick(lo, hi);
    int bit = plan.bit >= 0 ? plan.bit : valid_bit >= 0 && (rng_() & 3) == 0 ? valid_bit : pick(rng_);
    bits.flip(bit);
    FaultRecord record;
    record.plan = plan;
    record.inject_cycle = cycle_;
    record.diverge_cycle = is_main ? cycle_ + STAGGER : cycle_;
    record.bit = bit;
    record.injected = true;
    faults.push_back(record);
    plans_.erase(plans_.begin() + i);
    return;
  }
}

void Harness::drive() {
  BlockIn& in = in_;
  in = BlockIn{};
  in.rst_n = rst_n_;
  CoreHalf* halves[NUM_HALVES] = {main.get(), chk.get(), thd.get()};
  for (int h = 0; h < NUM_HALVES; h++) {
    const Half half = Half(h);
    const bool is_main = half == HALF_MAIN;
    // A half drives 0 on every output from the first cycle of its reset. The
    // replay model sees the reset one edge late, so its outputs are replaced
    // while the reset pin is low. The pin comes from a flop, so its value in
    // this cycle is known before the inputs are applied.
    static const HalfOutputs reset_outputs{};
    const bool pin = half == HALF_MAIN ? dut_->main_rst_no : half == HALF_CHECKER ? dut_->chk_rst_no : dut_->thd_rst_no;
    bool held = half == HALF_THIRD ? options_.loopback || !pin : !options_.loopback && !pin;
    const HalfOutputs& o = held ? reset_outputs : halves[h]->outputs();

    // architectural state corruption, seen only by a later checkpoint
    for (size_t i = 0; i < plans_.size(); i++) {
      FaultPlan& plan = plans_[i];
      if (plan.half() == half && plan.slice == S_STATE && cycle_ >= plan.earliest &&
          halves[h]->running()) {
        int word = plan.bit >= 0 ? plan.bit / 64 : STATE_INSTRET + 1 + int(rng_() % (STATE_WORDS - STATE_INSTRET - 1));
        int bit = plan.bit >= 0 ? plan.bit % 64 : int(rng_() % 64);
        halves[h]->flip_state_bit(word, bit);
        FaultRecord record;
        record.plan = plan;
        record.inject_cycle = cycle_;
        record.bit = word * 64 + bit;
        record.injected = true;
        record.snapshots = halves[h]->snapshots();
        faults.push_back(record);
        plans_.erase(plans_.begin() + i);
        break;
      }
    }

    // divergence cycle of a state fault: the corrupted word is streamed
    for (FaultRecord& record : faults) {
      if (record.plan.slice != S_STATE || record.plan.half() != half || record.diverge_cycle) continue;
      if (halves[h]->snapshots() > record.snapshots && halves[h]->stream_pos() == record.bit / 64)
        record.diverge_cycle = is_main ? cycle_ + STAGGER : cycle_;
    }

    // Every field is compared whatever the valids. AXI4 fields are flipped only
    // while their channel is idle, so that the flip never breaks the rule that a
    // presented request holds still, which assertions in the block may check.
    BitVec axi = pack(o.axi);
    apply_faults(axi, half, S_AW, !o.axi.aw_valid, 139, 199, -1);
    apply_faults(axi, half, S_AR, !o.axi.ar_valid, 2, 62, -1);
    apply_faults(axi, half, S_W, !o.axi.w_valid, 65, 137, -1);
    apply_faults(axi, half, S_READY, true, 0, 0, 63);
    BitVec tcm_bits = pack(o.tcm);
    apply_faults(tcm_bits, half, S_TCM, true, 0, 87, 88);
    BitVec retire = pack(o.retire);
    if (half == HALF_CHECKER && stuck_retire_bit >= 0 && retire.get(stuck_retire_bit, 1)) {
      retire.set(stuck_retire_bit, 1, 0);
      stuck_changes.push_back(cycle_);
    }
    apply_faults(retire, half, S_RETIRE, true, 0, 133, 134);
    BitVec stat = pack(o.stat);
    if (is_main) apply_faults(stat, half, S_CKPT, true, 1, 64, -1);
    else apply_faults(stat, half, S_CKPT, true, 0, 68, -1);

    const std::vector<CanCopy>& copies = is_main ? main_can : half == HALF_CHECKER ? chk_can : thd_can;
    uint32_t can_tx = half == HALF_THIRD ? can_held_thd() : can_held(is_main);
    for (int c = 0; c < CAN_CHANNELS; c++) can_tx |= uint32_t(copies[c].tx()) << c;
    BitVec can_bits;
    can_bits.w[0] = can_tx;
    apply_faults(can_bits, half, S_CAN, true, 0, CAN_CHANNELS - 1, -1);
    can_upset[half] = uint32_t(can_bits.w[0] ^ can_tx);
    uint64_t before_hook = can_bits.w[0];
    if (port_hook && half != HALF_THIRD) {
      port_hook(is_main, axi, tcm_bits, retire, stat, can_bits);
      can_hooked_[is_main ? 0 : 1] = uint32_t(can_bits.w[0] ^ before_hook);
      before_hook = can_bits.w[0];
    }
    if (half_hook) {
      half_hook(half, axi, tcm_bits, retire, stat, can_bits);
      can_upset[half] |= uint32_t(can_bits.w[0] ^ before_hook);
    }

    if (is_main) {
      in.main_axi = unpack_axi_req(axi);
      in.main_tcm = unpack_tcm_req(tcm_bits);
      in.main_can_tx = can_bits.w[0] & 0xf;
      in.main_stat = unpack_core_stat(stat);
      to_port(dut_->main_axi_req_i, axi);
      to_port(dut_->main_tcm_req_i, tcm_bits);
      to_port(dut_->main_retire_i, retire);
      to_port(dut_->main_stat_i, stat);
      dut_->main_can_tx_i = in.main_can_tx;
    } else if (half == HALF_THIRD) {
      thd_in_.axi = unpack_axi_req(axi);
      thd_in_.tcm = unpack_tcm_req(tcm_bits);
      thd_in_.retire = unpack_retire(retire);
      thd_in_.stat = unpack_core_stat(stat);
      uint32_t thd_tx = uint32_t(can_bits.w[0]);
      if (thd_can_hook) thd_can_hook(thd_tx);
      thd_can_tx = thd_tx & ((1u << CAN_CHANNELS) - 1);
      thd_in_.can_tx = thd_can_tx;
      to_port(dut_->thd_axi_req_i, axi);
      to_port(dut_->thd_tcm_req_i, tcm_bits);
      to_port(dut_->thd_retire_i, retire);
      to_port(dut_->thd_stat_i, stat);
      dut_->thd_can_tx_i = thd_can_tx;
    } else {
      in.chk_axi = unpack_axi_req(axi);
      in.chk_tcm = unpack_tcm_req(tcm_bits);
      in.chk_can_tx = can_bits.w[0] & 0xf;
      to_port(dut_->chk_axi_req_i, axi);
      to_port(dut_->chk_tcm_req_i, tcm_bits);
      to_port(dut_->chk_retire_i, retire);
      to_port(dut_->chk_stat_i, stat);
      dut_->chk_can_tx_i = in.chk_can_tx;
    }
  }

  in.axi_rsp = device->outputs();
  in.chk_axi_rsp = chk_device->outputs();
  in.tcm_rdata = tcm.rdata();
  in.chk_tcm_rdata = chk_tcm.rdata();
  in.can_rxd = 0;
  for (int c = 0; c < CAN_CHANNELS; c++) in.can_rxd |= uint32_t(rxd_line_.front()[c]) << c;
  if (rxd_hook) in.can_rxd = rxd_hook(in.can_rxd);
  in.apb = apb_req_;

  BitVec zero;
  dut_->rst_ni = rst_n_;
  dut_->main_can_reg_i = can_reg_rdata_;
  to_port(dut_->axi_rsp_i, pack(in.axi_rsp));
  to_port(dut_->chk_axi_rsp_i, pack(in.chk_axi_rsp));
  dut_->tcm_mem_rsp_i = in.tcm_rdata;
  dut_->chk_tcm_mem_rsp_i = in.chk_tcm_rdata;
  dut_->can_rxd_i = in.can_rxd;
  if (irq_toggle) irq_lines = 1u | ((uint32_t((cycle_ / 5) * 2654435761u) >> 11) & 0xe);
  dut_->irq_i = irq_lines & 0xf;
  to_port(dut_->apb_req_i, pack(in.apb));
}

uint32_t Harness::can_held(bool main) const {
  if (!rst_n_) return (1u << CAN_CHANNELS) - 1;
  if (options_.loopback) return 0;
  const CanCtl ctl = unpack_can_ctl(from_port(uint32_t(main ? dut_->main_can_ctl_o : dut_->chk_can_ctl_o)));
  return uint32_t(ctl.reset) & ((1u << CAN_CHANNELS) - 1);
}

// COPIES IN RESET
// A copy keeps TX recessive while its reset is 1, and after its reset or a restart
// until it has seen eleven recessive bits, which can end a bit early at an unknown
// sample phase, so ten bit times are taken.
void Harness::watch_can_reset() {
  static const char* const names[] = {"main", "checker", "third"};
  for (int side = 0; side < 3; side++) {
    const bool is_main = side == 0;
    const CanCtl& ctl = is_main ? out_.main_can_ctl : out_.chk_can_ctl;
    const uint32_t tx = side == 0 ? in_.main_can_tx : side == 1 ? in_.chk_can_tx : thd_can_tx;
    const uint32_t rx = is_main ? out_.main_can_rx : out_.chk_can_rx;
    for (int c = 0; c < CAN_CHANNELS; c++) {
      const bool reset = !rst_n_ || ((ctl.reset >> c) & 1);
      const bool dominant = !((tx >> c) & 1);
      // A port_hook that changes one half's CAN TX alone injects a fault, as an upset does.
      const uint32_t hooked = side < 2 ? can_hooked_[side] & ~can_hooked_[1 - side] : 0;
      const bool upset = ((can_upset[side] | hooked) >> c) & 1;
      if (dominant && !upset && (reset || can_integrating_[side][c]) && ++can_reset_violations <= 4)
        fail(std::string(names[side]) + " copy of channel " + std::to_string(c) + ": TX dominant in cycle " +
             std::to_string(cycle_) + " " +
             (reset ? "while held in reset"
                    : "after its reset or restart, before bus integration (" + std::to_string(can_quiet_[side][c]) +
                          " recessive RX clocks)"));
      // the shortest bit time since the reset, as the copy may have integrated at any of them
      uint64_t& shortest = can_integrate_bit_[side][c];
      if (reset || ((ctl.restart >> c) & 1)) {
        can_integrating_[side][c] = true;
        can_quiet_[side][c] = 0;
        // a reset clears the copy's configuration, a restart keeps it
        shortest = uint64_t(can_bit_clocks_[c]);
        if (reset) shortest = std::min<uint64_t>(shortest, CAN_RESET_BIT_CLOCKS);
      } else if (can_integrating_[side][c]) {
        shortest = std::min<uint64_t>(shortest, uint64_t(can_bit_clocks_[c]));
        can_quiet_[side][c] = ((rx >> c) & 1) ? can_quiet_[side][c] + 1 : 0;
        if (can_quiet_[side][c] >= 10 * shortest) can_integrating_[side][c] = false;
      }
    }
  }
}

bool Harness::main_halt_now() const {
  if (options_.loopback) return false;
  return unpack_core_ctrl(from_port(dut_->main_ctrl_o)).halt;
}

void Harness::read_outputs() {
  BlockOut& o = out_;
  if (options_.loopback) {
    o = loopback_.outputs(in_);
    return;
  }
  o.main_rst_n = dut_->main_rst_no;
  o.chk_rst_n = dut_->chk_rst_no;
  o.err = dut_->err_o;
  o.rst_req = dut_->rst_req_o;
  o.irq = dut_->irq_o;
  o.apb = unpack_apb_rsp(from_port(dut_->apb_rsp_o));
  o.main_ctrl = unpack_core_ctrl(from_port(dut_->main_ctrl_o));
  o.main_tcm = unpack_tcm_rsp(from_port(dut_->main_tcm_rsp_o));
  o.main_axi = unpack_axi_rsp(from_port(dut_->main_axi_rsp_o));
  o.chk_ctrl = unpack_core_ctrl(from_port(dut_->chk_ctrl_o));
  o.chk_tcm = unpack_tcm_rsp(from_port(dut_->chk_tcm_rsp_o));
  o.chk_axi = unpack_axi_rsp(from_port(dut_->chk_axi_rsp_o));
  o.tcm_mem = unpack_tcm_mem_req(from_port(dut_->tcm_mem_req_o));
  o.chk_tcm_mem = unpack_tcm_mem_req(from_port(dut_->chk_tcm_mem_req_o));
  o.axi = unpack_axi_req(from_port(dut_->axi_req_o));
  o.chk_axi_out = unpack_axi_req(from_port(dut_->chk_axi_req_o));
  o.main_can_ctl = unpack_can_ctl(from_port(uint32_t(dut_->main_can_ctl_o)));
  o.chk_can_ctl = unpack_can_ctl(from_port(uint32_t(dut_->chk_can_ctl_o)));
  o.main_can_rx = dut_->main_can_rx_o;
  o.chk_can_rx = dut_->chk_can_rx_o;
  o.can_txd = dut_->can_txd_o;
  o.main_irq = dut_->main_irq_o;
  o.chk_irq = dut_->chk_irq_o;
  o.main_can_reg = from_port(dut_->main_can_reg_o);
  o.chk_can_reg = from_port(dut_->chk_can_reg_o);
}

void Harness::step() {
  drive();
  dut_->clk_i = 0;
  dut_->eval();
  read_outputs();
  sample();
  if (options_.loopback) {
    loopback_.clock(in_);
    if (loopback_.committed) {
      CommitRecord record{cycle_, 0, uint32_t(commits.size() + 1), loopback_.slot[STATE_INDEX], true, true};
      commits.push_back(record);
    }
  }
  dut_->clk_i = 1;
  dut_->eval();
  if (context_->gotError() && !options_.loopback) {
    fail("an assertion of the block failed (message above)");
    context_->gotError(false);
  }
  context_->timeInc(1);
  cycle_++;
}

void Harness::sample() {
  // SAFETY OUTPUTS
  const BlockOut& o = out_;
  if (o.main_rst_n && !main_rst_n_) main_rst_rise = cycle_;
  if (o.chk_rst_n && !chk_rst_n_) chk_rst_rise = cycle_;
  main_rst_n_ = o.main_rst_n;
  chk_rst_n_ = o.chk_rst_n;
  const bool thd_pin = !options_.loopback && dut_->thd_rst_no;
  if (thd_pin && !thd_rst_n_) thd_rst_rise = cycle_;
  if (!thd_pin && thd_rst_n_) thd_rst_falls.push_back(cycle_);
  thd_rst_n_ = thd_pin;
  thd_run_cycles += thd_pin;
  err_ = o.err;
  rst_req_ = o.rst_req;
  irq_ = o.irq;
  if (cycle_ > 0 && err_ != last_err_) err_edges.push_back(cycle_);
  last_err_ = err_;
  if (irq_ && !last_irq_) irq_rises.push_back(cycle_);
  last_irq_ = irq_;
  if (rst_req_ && !rst_req_seen) {
    rst_req_seen = true;
    rst_req_rise = cycle_;
  }
  apb_rsp_ = o.apb;

  if (trace_until_ > cycle_) {
    const BlockOut& t = out_;
    std::printf("  trace %" PRIu64 " rst_ni=%d main_rst=%d chk_rst=%d pready=%d pslverr=%d prdata=%08" PRIx64
                " can_rx=%x/%x ctl=%" PRIx64 "/%" PRIx64 " txd=%x err=%d halt=%d snap=%d tcm_ready=%d\n",
                cycle_, rst_n_, t.main_rst_n, t.chk_rst_n, t.apb.pready, t.apb.pslverr, t.apb.prdata,
                t.main_can_rx, t.chk_can_rx, t.main_can_ctl.reset, t.main_can_ctl.restart, t.can_txd, t.err,
                t.main_ctrl.halt, t.main_ctrl.snap_req, t.main_tcm.ready);
    const HalfOutputs& m = main->outputs();
    const HalfOutputs& k = chk->outputs();
    std::printf("        main tcm %d%d %04" PRIx64 " ret %d %08" PRIx64 " stat %d%d%d axi %d%d%d%d%d | chk tcm %d%d %04" PRIx64
                " ret %d %08" PRIx64 " stat %d%d%d axi %d%d%d%d%d\n",
                m.tcm.valid, m.tcm.write, m.tcm.addr, m.retire.valid, m.retire.pc, m.stat.halt_ack,
                m.stat.snap_ack, m.stat.ckpt_valid, m.axi.aw_valid, m.axi.w_valid, m.axi.ar_valid,
                m.axi.b_ready, m.axi.r_ready, k.tcm.valid, k.tcm.write, k.tcm.addr, k.retire.valid,
                k.retire.pc, k.stat.halt_ack, k.stat.snap_ack, k.stat.ckpt_valid, k.axi.aw_valid,
                k.axi.w_valid, k.axi.ar_valid, k.axi.b_ready, k.axi.r_ready);
  }

  // RESET VALUES
  // Every output holds its reset value from the assertion of rst_ni until the
  // second rising edge with rst_ni at 1.
  if (!rst_n_) rst_low_cycle_ = cycle_;
  if (rst_n_ && rst_low_cycle_ + 1 == cycle_) release_cycle = cycle_;
  if (!rst_n_ || cycle_ <= rst_low_cycle_ + 2) {
    const BlockOut& r = out_;
    std::string off;
    auto need = [&](bool ok, const char* what) {
      if (!ok) off += std::string(off.empty() ? "" : ", ") + what;
    };
    need(!r.main_rst_n && !r.chk_rst_n && !thd_rst_n_, "half resets");
    need(!r.err && !r.irq && !r.rst_req, "err_o, irq_o, rst_req_o");
    need(!r.apb.pready && !r.apb.pslverr && r.apb.prdata == 0, "apb_rsp_o");
    need(!r.main_tcm.ready && !r.main_tcm.rvalid && !r.chk_tcm.ready && !r.chk_tcm.rvalid, "tcm_rsp");
    need(!r.main_axi.aw_ready && !r.main_axi.w_ready && !r.main_axi.ar_ready && !r.main_axi.b_valid &&
             !r.main_axi.r_valid && !r.chk_axi.aw_ready && !r.chk_axi.ar_ready && !r.chk_axi.w_ready,
         "axi_rsp");
    need(!r.axi.aw_valid && !r.axi.w_valid && !r.axi.ar_valid && !r.axi.b_ready && !r.axi.r_ready &&
             !r.chk_axi_out.aw_valid && !r.chk_axi_out.ar_valid,
         "axi_req_o");
    need(!r.tcm_mem.re && !r.tcm_mem.we && !r.chk_tcm_mem.re && !r.chk_tcm_mem.we, "tcm_mem_req");
    need(!r.main_ctrl.halt && !r.main_ctrl.snap_req && !r.main_ctrl.restore_valid && !r.chk_ctrl.halt,
         "ctrl");
    need(r.main_can_rx == 0xf && r.chk_can_rx == 0xf, "can_rx");
    need(r.can_txd == 0xf, "can_txd_o");
    need(r.main_can_ctl.reset == 0xf && r.main_can_ctl.restart == 0 && r.chk_can_ctl.reset == 0xf &&
             r.chk_can_ctl.restart == 0,
         "can_ctl");
    bool quiet = off.empty();
    if (!quiet && (check_reset_values || !left_power_up_) && reset_value_errors++ < 3)
      fail("off the reset value " + std::to_string(cycle_ - rst_low_cycle_) +
           " cycles after the last cycle with rst_ni low: " + off);
  }
  if (rst_n_ && cycle_ > rst_low_cycle_ + 2) left_power_up_ = true;

  // HALVES
  HalfInputs main_in, chk_in;
  main_in.rst_n = main_rst_n_;
  main_in.ctrl = o.main_ctrl;
  main_in.tcm = o.main_tcm;
  main_in.axi = o.main_axi;
  chk_in.rst_n = chk_rst_n_;
  chk_in.ctrl = o.chk_ctrl;
  chk_in.tcm = o.chk_tcm;
  chk_in.axi = o.chk_axi;

  if (!options_.loopback) watch_ports();
  const HalfOutputs& mo = main->outputs();
  // first request of each kind after a start, TCM, AXI4 write and AXI4 read
  if (main_rst_n_) {
    const bool presented[3] = {mo.tcm.valid, mo.axi.aw_valid, mo.axi.ar_valid};
    const bool ready[3] = {main_in.tcm.ready, main_in.axi.aw_ready, main_in.axi.ar_ready};
    for (int k = 0; k < 3; k++)
      if (first_req_pending_[k] && presented[k]) {
        first_requests.push_back({cycle_, "twr"[k], ready[k]});
        first_req_pending_[k] = false;
      }
  }
  if (mo.axi.ar_valid && main_in.axi.ar_ready) main_ar_count++;
  if (mo.axi.r_ready && main_in.axi.r_valid) main_r_count++;
  if (chk->outputs().axi.r_ready && chk_in.axi.r_valid) chk_r_count++;
  main->set_se_windows(rollback_like());
  chk->set_se_windows(rollback_like());
  if (thd_follows_checker) thd->follow_settings(*chk);
  HalfInputs thd_in;
  thd_in.rst_n = thd_rst_n_;
  thd_in.ctrl = o.chk_ctrl;
  thd_in.tcm = o.chk_tcm;
  thd_in.axi = o.chk_axi;

  if (main->outputs().tcm.valid && main->outputs().tcm.write) {
    main_tcm_stores++;
    if (!main_in.tcm.ready) main_tcm_stalls++;
  }
  HalfEvents main_ev = main->clock(main_in);
  HalfEvents chk_ev = chk->clock(chk_in);
  HalfEvents thd_ev = thd->clock(thd_in);
  if (!main_ev.protocol_error.empty() && !fault_window) fail(main_ev.protocol_error);
  if (!chk_ev.protocol_error.empty() && !fault_window) fail(chk_ev.protocol_error);
  if (!thd_ev.protocol_error.empty() && !fault_window) fail(thd_ev.protocol_error);

  // unanswered loads, allowed only for a handshake in a fault's S = D+2
  auto after_start = [this](uint64_t delay) {
    for (const FaultRecord& f : faults)
      if (f.diverge_cycle && cycle_ == f.diverge_cycle + 3 + delay) return true;
    return false;
  };
  if (main_ev.tcm_unanswered && !fault_window && !after_start(0)) fail("main: no rvalid the cycle after a load");
  if (chk_ev.tcm_unanswered && !fault_window && !after_start(STAGGER))
    fail("checker: no rvalid the cycle after a load");
  if (thd_ev.tcm_unanswered && !fault_window && !after_start(STAGGER))
    fail("third: no rvalid the cycle after a load");

  // THIRD HALF
  // It restores from the same slot as the main, so it must hold the same state.
  if (thd_ev.retired) thd_retired++;
  if (thd_ev.started) thd_restart_cycles.push_back(cycle_);
  if (thd_ev.restored) {
    thd_restore_cycles.push_back(cycle_);
    thd_restored.push_back(thd->state());
    if (!commits.empty()) {
      std::string e = model->check_restore(thd->state(), commits.back().index);
      if (!e.empty()) fail("third restore: " + e);
    } else {
      fail("third half restored with no committed checkpoint observed");
    }
  }

  if (main_ev.retired) {
    main_retired++;
    if (main_ev.index + 1 > main_max_index) main_max_index = main_ev.index + 1;
    // Side-effecting values are recorded in a fault window too, where only the
    // report is held back.
    if (check_retire) {
      std::string e = model->check_retire(main_ev.index, main_ev.value);
      if (!e.empty() && !fault_window) fail("main " + e);
    }
  }
  if (chk_ev.retired && chk_model && &chk->log() == &chk_log && check_retire) {
    std::string e = chk_model->check_retire(chk_ev.index, chk_ev.value);
    if (!e.empty() && !fault_window) fail("checker " + e);
  }
  if (chk_ev.switched) {
    chk_switch_cycle = cycle_;
    chk_writes_at_switch = chk_device->writes.size();
  }
  if (chk_ev.restored) {
    chk_restore_cycles.push_back(cycle_);
    chk_restored.push_back(chk->state());
  }
  if (main_ev.snapped) main_snapshots.push_back(main->shadow());
  if (main_ev.shadow_filled && !main_snapshots.empty()) main_snapshots.back() = main->shadow();
  if (main_ev.fifo_answer) {
    fifo_answer_cycles.push_back(cycle_);
    fifo_answer_index.push_back(main_ev.index);
  }
  if (main_ev.started) first_req_pending_.fill(true);
  if (main_ev.started) {
    main_restart_cycles.push_back(cycle_);
    if (tcm_check_pending_ && !commits.empty()) {
      std::string t = model->check_tcm(tcm.mem, commits.back().index);
      if (!t.empty()) fail("after rollback: " + t);
    }
    tcm_check_pending_ = false;
  }
  if (main_ev.restored) {
    restore_cycles.push_back(cycle_);
    ArchState restored = main->state();
    main_restored.push_back(restored);
    if (!commits.empty()) {
      std::string e = model->check_restore(restored, commits.back().index);
      if (!e.empty()) fail("restore: " + e);
      tcm_check_pending_ = true;
    } else if (!slots_attached()) {
      fail("restore seen, but the slot RAMs are not reachable, so the committed checkpoint is unknown");
    } else {
      fail("restore seen with no committed checkpoint observed");
    }
  }

  // SYSTEM BUS HANDSHAKES
  const AxiRsp& bus = device->outputs();
  if (o.axi.ar_valid && !bus_ar_waiting_) bus_reads.push_back({cycle_, o.axi.ar.addr, bus_b_cycles.size()});
  bus_ar_waiting_ = o.axi.ar_valid && !bus.ar_ready;
  if (o.axi.b_ready && bus.b_valid) bus_b_cycles.push_back(cycle_);
  if (o.axi.r_ready && bus.r_valid) bus_r_count++;

  // MEMORIES AND PERIPHERALS
  tcm.clock(o.tcm_mem);
  chk_tcm.clock(o.chk_tcm_mem);
  size_t writes_before = device->writes.size();
  device->clock(o.axi, rst_n_);
  chk_device->clock(o.chk_axi_out, rst_n_);
  if (!device->protocol_error.empty()) {
    fail(device->protocol_error);
    device->protocol_error.clear();
  }
  if (check_program_writes && device->writes.size() != writes_before && mode != MODE_SPLIT) {
    bool known = rollback_like() && slots_attached();
    std::string e = model->check_device_writes(device->writes, commits.empty() ? 0 : commits.back().index,
                                               known);
    if (!e.empty()) fail(e);
  }
  std::string f = model->check_fifo(device->pops, main_max_index);
  if (!f.empty() && mode != MODE_SPLIT) fail(f);

  watch_slots();
  watch_can();
  if (cycle_hook) cycle_hook(cycle_, in_, out_);
}

// CHECKPOINT SLOTS
void Harness::watch_slots() {
  if (!slots_attached()) return;
  for (int s = 0; s < 2; s++) {
    uint64_t low, high;
    slot_view_[s].read(97, low, high);
    if (low == slot_h1_[s]) continue;
    slot_h1_[s] = low;
    uint64_t h0, h0_high;
    slot_view_[s].read(96, h0, h0_high);
    uint32_t seq = uint32_t(low);
    uint32_t crc = uint32_t(low >> 32);
    uint32_t count = uint32_t(h0 & 0xffff);
    if (uint32_t(h0 >> 32) != seq || count != STATE_WORDS) continue;  // header not complete
    std::vector<uint64_t> words(count);
    ArchState state{};
    for (uint32_t i = 0; i < count; i++) {
      slot_view_[s].read(int(i), low, high);
      words[i] = low;
      state[i] = low;
    }
    CommitRecord record;
    record.cycle = cycle_;
    record.slot = s;
    record.seq = seq;
    record.index = state[STATE_INDEX];
    record.crc_ok = slot_crc(words, h0) == crc;
    record.matches_stream = false;
    for (auto it = main_snapshots.rbegin(); it != main_snapshots.rend(); ++it)
      if (*it == state) {
        record.matches_stream = true;
        break;
      }
    if (!record.crc_ok) fail("slot " + std::to_string(s) + " committed with a CRC that zlib does not reproduce");
    if (!record.matches_stream) fail("slot " + std::to_string(s) + " holds words the main never streamed");
    // every write of the interval before the last one has left by now
    if (rollback_like() && commits.size() >= 2 && check_release_lag) {
      size_t due = model->write_count_before(commits[commits.size() - 2].index);
      if (device->writes.size() < due)
        fail("commit " + std::to_string(seq) + ": only " + std::to_string(device->writes.size()) +
             " writes released, " + std::to_string(due) + " were committed two checkpoints earlier");
    }
    commits.push_back(record);
  }
}

void Harness::flip_slot_bit(int slot, int word, int bit) {
  if (!slot_view_[slot].flip(word, bit)) fail("slot RAM not reachable for a bit flip");
}

// CAN PINS AND GUARDIAN
void Harness::watch_can() {
  watch_can_reset();
  std::array<int, CAN_CHANNELS> txd{}, rxd{}, main_tx{}, chk_tx{};
  const CanCtl& main_ctl = out_.main_can_ctl;
  const CanCtl& chk_ctl = out_.chk_can_ctl;
  for (int c = 0; c < CAN_CHANNELS; c++) {
    txd[c] = (out_.can_txd >> c) & 1;
    rxd[c] = rxd_line_.front()[c];
    main_tx[c] = (in_.main_can_tx >> c) & 1;
    chk_tx[c] = (in_.chk_can_tx >> c) & 1;
  }
  vcd_.sample(cycle_, txd.data(), rxd.data());

  // GUARDIAN
  // While the copies transmit, the guardian's bit boundary is the main copy's bit
  // start delayed by STAGGER, so the expected flag start is exact. Otherwise it is
  // only known to fall within one bit time of the disagreement.
  const auto& main_dly = main_tx_hist_.front();
  for (int c = 0; c < CAN_CHANNELS; c++) {
    if (!rst_n_) {
      guard_[c] = GuardState{};
      continue;
    }
    std::string channel = "channel " + std::to_string(c);
    uint64_t bit = can_bit_clocks_[c];
    // In voting TXD is dominant only while all three copies are, and a third copy
    // that differs is a disagreement like the checker's.
    const int thd_tx = mode == MODE_VOTING ? int((thd_can_tx >> c) & 1) : chk_tx[c];
    int gated = main_dly[c] | chk_tx[c] | thd_tx;
    bool differ = main_dly[c] != chk_tx[c] || main_dly[c] != thd_tx;
    bool main_restart = (main_ctl.restart >> c) & 1;
    bool chk_restart = (chk_ctl.restart >> c) & 1;
    GuardState& g = guard_[c];
    if (g.chk_restart_due == cycle_ && !chk_restart)
      fail(channel + ": chk_can_ctl_o.restart missing STAGGER cycles after the main copy's");
    if (mode == MODE_SPLIT) {
      // a lockstep entry arms the channel from its release
      if (g.state == GuardState::HELD) g.state = GuardState::ARMED;
      if (txd[c] != main_dly[c] && ++txd_violations < 5)
        fail(channel + ": split-mode TXD is not the main TX delayed by 2");
      continue;
    }

    // HELD AFTER RESET
    // Armed at the first bus idle, the cycle after the eleventh recessive sample point on
    // the delayed RX. The bit timing starts in R0 at a phase the ports do not show, so
    // idle comes 10 to 11 bit times into the recessive run, and a bit time written
    // meanwhile widens that range. Inside it the channel is taken as Armed once TXD
    // follows a dominant bit of the copies, or once they disagree. A channel that is
    // still Held then reports no disagreement, so the test misses what it expects.
    if (g.state == GuardState::HELD) {
      constexpr uint64_t rx_delay = 2 + STAGGER, slack = 2;
      const uint64_t first = release_cycle + 2;  // R0
      if (!rxd[c]) g.rx_dominant = cycle_;
      if (!g.shortest_bit) g.shortest_bit = g.longest_bit = CAN_RESET_BIT_CLOCKS;
      g.shortest_bit = std::min<uint64_t>(g.shortest_bit, bit);
      g.longest_bit = std::max<uint64_t>(g.longest_bit, bit);
      const uint64_t run = std::max(first, g.rx_dominant ? g.rx_dominant + 1 + rx_delay : 0);
      const bool may_arm = cycle_ + slack >= run + 10 * g.shortest_bit + 1;
      const bool must_arm = cycle_ >= run + 11 * g.longest_bit + slack;
      if (main_restart) fail(channel + ": copies restarted while Held after reset");
      if (must_arm || (may_arm && ((!txd[c] && !gated) || differ))) {
        g.state = GuardState::ARMED;
      } else {
        if (!txd[c] && ++txd_violations < 5) fail(channel + ": TXD dominant while Held after reset");
        continue;
      }
    }

    if (g.state == GuardState::ARMED && differ) {
      g.state = GuardState::BLOCKED;
      disagree_cycles[c].push_back(cycle_);
      const CanCopy& copy = main_can[c];
      uint64_t first = copy.frame_start + STAGGER;
      bool framed = copy.frame_length && cycle_ >= first && cycle_ < first + copy.frame_length * bit;
      flag_boundaries[c].push_back(framed ? first + ((cycle_ - first) / bit + 1) * bit : 0);
    }
    switch (g.state) {
      case GuardState::ARMED:
        // After a fatal fault an Armed channel goes recessive at its next bit boundary.
        if (txd[c] != gated && !(rst_req_ && txd[c] == 1) && ++txd_violations < 5)
          fail(channel + ": armed TXD is not main TX delayed by 2 OR checker TX");
        break;
      case GuardState::BLOCKED:
        if (txd[c] == 0) {
          flag_starts[c].push_back(cycle_);
          g.state = GuardState::FLAG;
          g.until = cycle_ + 6 * bit;
        }
        break;
      case GuardState::FLAG:
        if (cycle_ >= g.until) {
          g.state = GuardState::AFTER;
        } else if (txd[c] != 0) {
          fail(channel + ": error flag recessive " + std::to_string(cycle_ - (g.until - 6 * bit)) +
               " cycles after its start, before six bit times");
          g.state = GuardState::AFTER;
        }
        break;
      case GuardState::AFTER:
        if (txd[c] == 0 && ++txd_violations < 5)
          fail(channel + ": TXD dominant after the error flag, before re-arm");
        if (main_restart) {
          if (mode == MODE_FAIL_SILENT) fail(channel + ": copies restarted in fail-silent mode");
          if (cycle_ < g.until + 8 * bit) fail(channel + ": copies restarted inside the error delimiter");
          g.chk_restart_due = cycle_ + STAGGER;
          g.armed_at = cycle_ + STAGGER + 2;
          g.state = GuardState::REARM;
        }
        break;
      // Armed STAGGER+2 cycles after the restart pulse, recessive until then
      case GuardState::REARM:
        if (txd[c] == 0 && ++txd_violations < 5) fail(channel + ": TXD dominant before the re-arm");
        if (cycle_ + 1 >= g.armed_at) g.state = GuardState::ARMED;
        break;
      case GuardState::HELD:
        break;
    }
  }

  // transceiver loop
  for (int c = 0; c < CAN_CHANNELS; c++) {
    bus_[c] = txd_line_.front()[c] & can_node[c].tx() & !bus_stuck[c];
  }
  txd_line_.pop_front();
  txd_line_.push_back(txd);
  rxd_line_.pop_front();
  rxd_line_.push_back(bus_);
  main_tx_hist_.pop_front();
  main_tx_hist_.push_back(main_tx);
  for (int c = 0; c < CAN_CHANNELS; c++) {
    can_node[c].clock(bus_[c]);
    int main_rx = (out_.main_can_rx >> c) & 1;
    int chk_rx = (out_.chk_can_rx >> c) & 1;
    main_can[c].clock(cycle_, main_rx, ((main_ctl.restart | main_ctl.reset) >> c) & 1);
    chk_can[c].clock(cycle_, chk_rx, ((chk_ctl.restart | chk_ctl.reset) >> c) & 1);
    thd_can[c].clock(cycle_, chk_rx, ((chk_ctl.restart | chk_ctl.reset) >> c) & 1);
  }
}

void Harness::set_can_bit_clocks(int channel, int clocks) {
  can_bit_clocks_[channel] = clocks;
  main_can[channel].set_bit_clocks(clocks);
  chk_can[channel].set_bit_clocks(clocks);
  thd_can[channel].set_bit_clocks(clocks);
  can_node[channel].set_bit_clocks(clocks);
}

// APB4
bool Harness::apb(bool write, uint32_t addr, uint32_t wdata, uint32_t& rdata, bool& slverr,
                  int max_cycles, uint32_t strb) {
  apb_req_ = ApbReq{};
  apb_req_.psel = true;
  apb_req_.pwrite = write;
  apb_req_.paddr = addr;
  apb_req_.pwdata = wdata;
  apb_req_.pstrb = write ? strb : 0;
  step();  // setup phase
  apb_req_.penable = true;
  for (int i = 0; i < max_cycles; i++) {
    step();
    const ApbRsp& rsp = apb_rsp_;
    bool done = rsp.pready;
    rdata = uint32_t(rsp.prdata);
    slverr = rsp.pslverr;
    apb_waits += done ? 0 : 1;
    if (done) {
      apb_req_ = ApbReq{};
      return true;
    }
  }
  apb_req_ = ApbReq{};
  fail("APB transfer to " + std::to_string(addr) + " got no PREADY");
  return false;
}

uint32_t Harness::read_reg(uint32_t addr, bool* slverr) {
  uint32_t rdata = 0;
  bool err = false;
  apb(false, addr, 0, rdata, err);
  if (slverr) *slverr = err;
  return rdata;
}

bool Harness::write_reg(uint32_t addr, uint32_t value) {
  uint32_t rdata = 0;
  bool err = false;
  apb(true, addr, value, rdata, err);
  return err;
}

bool Harness::run_until(uint64_t limit, const std::function<bool()>& done) {
  for (uint64_t i = 0; i < limit; i++) {
    if (done()) return true;
    step();
  }
  return done();
}

void Harness::configure_windows() {
  write_reg(reg::KEY, reg::KEY_OPEN_VALUE);
  write_reg(reg::SE_BASE0, uint32_t(FIFO_BASE));
  write_reg(reg::SE_MASK0, 0xfffff000u);
  write_reg(reg::SE_EN, 1);
}

bool Harness::set_mode(Mode target, uint64_t limit) {
  write_reg(reg::KEY, reg::KEY_OPEN_VALUE);
  write_reg(reg::MODE, target);
  uint64_t start = cycle_;
  while (cycle_ - start < limit) {
    uint32_t value = read_reg(reg::MODE);
    if ((value & 3) == uint32_t(target) && !(value & 0x10)) {
      mode = target;
      return true;
    }
    run(50);
  }
  fail("mode change to " + std::to_string(target) + " did not take effect");
  return false;
}

// PORT INVARIANTS
// Interrupt delays, the CAN register ports and the stability of the system
// master's requests, checked every cycle.
void Harness::watch_ports() {
  const BlockOut& o = out_;
  bool settled = rst_n_ && cycle_ > rst_low_cycle_ + 4;

  // main_irq_o is irq_i two cycles late or forced to 0, and the checker's is the main's two cycles late
  irq_hist_.push_back(irq_lines & 0xf);
  main_irq_hist_.push_back(o.main_irq);
  while (irq_hist_.size() > 3) irq_hist_.pop_front();
  while (main_irq_hist_.size() > 3) main_irq_hist_.pop_front();
  if (settled && irq_hist_.size() == 3) {
    uint32_t want = irq_hist_.front();
    if (o.main_irq != want && o.main_irq != 0)
      fail("main_irq_o is " + std::to_string(o.main_irq) + ", irq_i two cycles earlier was " + std::to_string(want));
    if (o.main_irq == 0 && want != 0) irq_masked_cycles.push_back(cycle_);
    if (o.chk_irq != main_irq_hist_.front())
      fail("chk_irq_o is not main_irq_o delayed by STAGGER");
  }

  // CAN register ports: main copies answer, checker copies get the same access two cycles later
  CanReg m = unpack_can_reg(o.main_can_reg);
  CanReg k = unpack_can_reg(o.chk_can_reg);
  if (m.valid) {
    uint64_t& word = can_regs[m.addr >> 3];
    if (m.write) {
      uint64_t mask = 0;
      for (int b = 0; b < 8; b++)
        if ((m.strb >> b) & 1) mask |= 0xffull << (8 * b);
      word = (word & ~mask) | (m.wdata & mask);
      can_reg_writes.push_back({m.addr, m.wdata, m.strb});
    } else {
      can_reg_reads++;
      can_reg_rdata_ = word;
    }
  }
  if (k.valid) {
    chk_can_reg_accesses++;
    if (k.write) {
      uint64_t mask = 0;
      for (int b = 0; b < 8; b++)
        if ((k.strb >> b) & 1) mask |= 0xffull << (8 * b);
      uint64_t& word = chk_can_regs[k.addr >> 3];
      word = (word & ~mask) | (k.wdata & mask);
    }
  }
  main_can_reg_hist_.push_back(o.main_can_reg);
  while (main_can_reg_hist_.size() > 3) main_can_reg_hist_.pop_front();
  if (settled && main_can_reg_hist_.size() == 3) {
    const BitVec& d = main_can_reg_hist_.front();
    bool same = true;
    for (int i = 0; i < 3; i++) same &= d.w[i] == o.chk_can_reg.w[i];
    if (!same) fail("chk_can_reg_o is not main_can_reg_o delayed by STAGGER");
  }
  if (can_window) {
    if (o.axi.aw_valid && (o.axi.aw.addr >> 16) == can_window) fail("a CAN window write reached axi_req_o");
    if (o.axi.ar_valid && (o.axi.ar.addr >> 16) == can_window) fail("a CAN window read reached axi_req_o");
  }

  // a presented AR, AW or W beat holds still until the bus takes it
  if (settled) {
    const AxiReq& p = last_axi_;
    const AxiRsp& pr = last_axi_rsp_;
    if (p.ar_valid && !pr.ar_ready && (!o.axi.ar_valid || !same_ax(p.ar, o.axi.ar)))
      fail("axi_req_o AR withdrawn or changed before the bus accepted it");
    if (p.aw_valid && !pr.aw_ready && (!o.axi.aw_valid || !same_ax(p.aw, o.axi.aw)))
      fail("axi_req_o AW withdrawn or changed before the bus accepted it");
    if (p.w_valid && !pr.w_ready &&
        (!o.axi.w_valid || p.w_data != o.axi.w_data || p.w_strb != o.axi.w_strb || p.w_last != o.axi.w_last))
      fail("axi_req_o W beat withdrawn or changed before the bus accepted it");
  }
  last_axi_ = o.axi;
  last_axi_rsp_ = device->outputs();

  // B and R toward the main hold still until the main takes them
  bool live = rst_n_ && main_rst_n_;
  if (check_response_hold && live && last_main_live_) {
    const AxiRsp& p = last_main_rsp_;
    const AxiRsp& n = o.main_axi;
    if (p.b_valid && !last_main_req_.b_ready && (!n.b_valid || p.b_id != n.b_id || p.b_resp != n.b_resp)) {
      response_hold_cycles.push_back(cycle_);
      fail("main B withdrawn or changed before its handshake");
    }
    if (p.r_valid && !last_main_req_.r_ready &&
        (!n.r_valid || p.r_id != n.r_id || p.r_data != n.r_data || p.r_resp != n.r_resp || p.r_last != n.r_last)) {
      response_hold_cycles.push_back(cycle_);
      fail("main R withdrawn or changed before its handshake");
    }
  }
  last_main_rsp_ = o.main_axi;
  last_main_req_ = in_.main_axi;
  last_main_live_ = live;
}
