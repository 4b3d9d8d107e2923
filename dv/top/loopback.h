#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "ports.h"

// Values at the block's ports in one cycle
struct BlockIn {
  bool rst_n = false;
  AxiReq main_axi, chk_axi;
  TcmReq main_tcm, chk_tcm;
  CoreStat main_stat, chk_stat;
  uint32_t main_can_tx = 0xf, chk_can_tx = 0xf, can_rxd = 0xf;
  AxiRsp axi_rsp, chk_axi_rsp;
  uint64_t tcm_rdata = 0, chk_tcm_rdata = 0;
  ApbReq apb;
};

struct BlockOut {
  bool main_rst_n = false, chk_rst_n = false, err = false, rst_req = false, irq = false;
  ApbRsp apb;
  CoreCtrl main_ctrl, chk_ctrl;
  TcmRsp main_tcm, chk_tcm;
  AxiRsp main_axi, chk_axi;
  TcmMemReq tcm_mem, chk_tcm_mem;
  AxiReq axi, chk_axi_out;
  CanCtl main_can_ctl, chk_can_ctl;
  uint32_t main_can_rx = 0xf, chk_can_rx = 0xf, can_txd = 0xf;
  uint32_t main_irq = 0, chk_irq = 0;
  BitVec main_can_reg, chk_can_reg;
};

// Stand-in for the block in split mode, with wires and flops only. It checks the
// harness models (core replay, TCM, peripheral, CAN) before the block is wired.
class Loopback {
 public:
  BlockOut outputs(const BlockIn& in) const;
  void clock(const BlockIn& in);

  // A checkpoint at a given cycle and a rollback to it later, with the TCM
  // restored by copy as the replay would leave it.
  void plan(uint64_t snapshot_cycle, uint64_t rollback_cycle, std::vector<uint64_t>* tcm) {
    snapshot_cycle_ = snapshot_cycle;
    rollback_cycle_ = rollback_cycle;
    tcm_ = tcm;
  }
  bool committed = false;  // pulse
  std::vector<uint64_t> slot;

 private:
  enum class Phase { RUN, SNAP, STREAM, WAIT, RESET, RESTORE, DONE };
  CoreCtrl main_ctrl() const;
  Phase phase_ = Phase::RUN;
  uint64_t cycle_ = 0, snapshot_cycle_ = ~0ull, rollback_cycle_ = ~0ull;
  std::vector<uint64_t>* tcm_ = nullptr;
  std::vector<uint64_t> tcm_copy_;
  int count_ = 0;
  std::deque<CoreCtrl> ctrl_line_ = {CoreCtrl{}, CoreCtrl{}};

  int reset_count_ = 0;
  bool main_load_ = false, chk_load_ = false;
  std::deque<uint32_t> tx_line_ = {0xf, 0xf};
  uint32_t sync1_ = 0xf, sync2_ = 0xf;
  std::deque<uint32_t> rx_line_ = {0xf, 0xf};
  bool apb_done_ = false;
};
