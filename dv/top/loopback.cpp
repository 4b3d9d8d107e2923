#include "loopback.h"

CoreCtrl Loopback::main_ctrl() const {
  CoreCtrl c;
  c.snap_req = phase_ == Phase::SNAP;
  c.ckpt_ready = true;
  c.halt = phase_ == Phase::RESET || phase_ == Phase::RESTORE;
  if (phase_ == Phase::RESTORE && count_ >= 0 && count_ < int(slot.size())) {
    c.restore_valid = true;
    c.restore_data = slot[count_];
    c.restore_last = count_ == int(slot.size()) - 1;
  }
  return c;
}

BlockOut Loopback::outputs(const BlockIn& in) const {
  BlockOut o;
  o.main_can_ctl.reset = o.chk_can_ctl.reset = 0xf;
  if (!in.rst_n || reset_count_ < 2) return o;
  o.main_can_ctl.reset = o.chk_can_ctl.reset = 0;
  o.main_rst_n = reset_count_ >= 3 && !(phase_ == Phase::RESET && count_ < 10);
  o.chk_rst_n = reset_count_ >= 5 && !(phase_ == Phase::RESET && count_ < 12);
  o.main_ctrl = main_ctrl();
  o.chk_ctrl = ctrl_line_.front();
  o.apb.pready = true;
  o.apb.pslverr = true;

  // each half on its own TCM macro, ready always
  o.main_tcm.ready = o.main_rst_n;
  o.main_tcm.rvalid = main_load_;
  o.main_tcm.rdata = in.tcm_rdata;
  o.chk_tcm.ready = o.chk_rst_n;
  o.chk_tcm.rvalid = chk_load_;
  o.chk_tcm.rdata = in.chk_tcm_rdata;
  auto macro = [](const TcmReq& r, bool ready) {
    TcmMemReq m;
    bool go = r.valid && ready;
    m.re = go && !r.write;
    m.raddr = r.addr;
    m.we = go && r.write;
    m.waddr = r.addr;
    m.wdata = r.wdata;
    m.wstrb = r.strb;
    return m;
  };
  o.tcm_mem = macro(in.main_tcm, o.main_tcm.ready);
  o.chk_tcm_mem = macro(in.chk_tcm, o.chk_tcm.ready);

  // each half on its own AXI4 master
  o.axi = o.main_rst_n ? in.main_axi : AxiReq{};
  o.main_axi = o.main_rst_n ? in.axi_rsp : AxiRsp{};
  o.chk_axi_out = o.chk_rst_n ? in.chk_axi : AxiReq{};
  o.chk_axi = o.chk_rst_n ? in.chk_axi_rsp : AxiRsp{};

  // guardians in split mode
  o.can_txd = tx_line_.front();
  o.main_can_rx = sync2_;
  o.chk_can_rx = rx_line_.front();
  return o;
}

void Loopback::clock(const BlockIn& in) {
  BlockOut o = outputs(in);
  if (!in.rst_n) {
    reset_count_ = 0;
    main_load_ = chk_load_ = false;
    return;
  }
  if (reset_count_ < 10) reset_count_++;
  if (reset_count_ <= 2) return;
  ctrl_line_.pop_front();
  ctrl_line_.push_back(o.main_ctrl);
  committed = false;
  cycle_++;

  // CHECKPOINT AND ROLLBACK SCRIPT
  switch (phase_) {
    case Phase::RUN:
      if (cycle_ >= snapshot_cycle_) phase_ = Phase::SNAP;
      break;
    case Phase::SNAP:
      if (in.main_stat.snap_ack) {
        phase_ = Phase::STREAM;
        slot.clear();
        if (tcm_) tcm_copy_ = *tcm_;
      }
      break;
    case Phase::STREAM:
      if (in.main_stat.ckpt_valid) {
        slot.push_back(in.main_stat.ckpt_data);
        if (in.main_stat.ckpt_last) {
          phase_ = Phase::WAIT;
          committed = true;
        }
      }
      break;
    case Phase::WAIT:
      if (cycle_ >= rollback_cycle_) {
        phase_ = Phase::RESET;
        count_ = 0;
      }
      break;
    case Phase::RESET:
      if (++count_ == 16) {
        phase_ = Phase::RESTORE;
        count_ = 0;
        if (tcm_) *tcm_ = tcm_copy_;
      }
      break;
    case Phase::RESTORE:
      if (in.main_stat.restore_ready && count_ < int(slot.size())) count_++;
      else if (count_ >= int(slot.size())) phase_ = Phase::DONE;
      break;
    case Phase::DONE: break;
  }
  main_load_ = in.main_tcm.valid && !in.main_tcm.write && o.main_tcm.ready;
  chk_load_ = in.chk_tcm.valid && !in.chk_tcm.write && o.chk_tcm.ready;
  tx_line_.pop_front();
  tx_line_.push_back(in.main_can_tx);
  rx_line_.pop_front();
  rx_line_.push_back(sync2_);
  sync2_ = sync1_;
  sync1_ = in.can_rxd;
}
