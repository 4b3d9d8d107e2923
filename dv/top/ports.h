#pragma once

#include <cstdint>
#include <cstring>
#include <verilated.h>

// BIT VECTORS
// Packed structs reach C++ as flat vectors with the first field in the
// most significant bits, so fields are packed from the top down.
struct BitVec {
  uint32_t w[8] = {0};

  void set(int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      uint32_t mask = 1u << (bit % 32);
      if ((value >> i) & 1) w[bit / 32] |= mask;
      else w[bit / 32] &= ~mask;
    }
  }
  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      value |= uint64_t((w[bit / 32] >> (bit % 32)) & 1) << i;
    }
    return value;
  }
  void flip(int bit) { w[bit / 32] ^= 1u << (bit % 32); }
};

class Packer {
 public:
  explicit Packer(int total) : pos_(total) {}
  Packer& put(int width, uint64_t value) {
    pos_ -= width;
    bits.set(pos_, width, value);
    return *this;
  }
  BitVec bits;

 private:
  int pos_;
};

class Unpacker {
 public:
  Unpacker(const BitVec& bits, int total) : bits_(bits), pos_(total) {}
  uint64_t take(int width) {
    pos_ -= width;
    return bits_.get(pos_, width);
  }

 private:
  const BitVec& bits_;
  int pos_;
};

// VERILATOR PORT TYPES
template <std::size_t N>
inline void to_port(VlWide<N>& port, const BitVec& bits) {
  for (std::size_t i = 0; i < N; i++) port[i] = bits.w[i];
}
inline void to_port(QData& port, const BitVec& bits) {
  port = uint64_t(bits.w[0]) | (uint64_t(bits.w[1]) << 32);
}
inline void to_port(IData& port, const BitVec& bits) { port = bits.w[0]; }
inline void to_port(SData& port, const BitVec& bits) { port = bits.w[0] & 0xffff; }
inline void to_port(CData& port, const BitVec& bits) { port = bits.w[0] & 0xff; }

template <std::size_t N>
inline BitVec from_port(const VlWide<N>& port) {
  BitVec bits;
  for (std::size_t i = 0; i < N; i++) bits.w[i] = port[i];
  return bits;
}
inline BitVec from_port(QData port) {
  BitVec bits;
  bits.w[0] = uint32_t(port);
  bits.w[1] = uint32_t(port >> 32);
  return bits;
}
inline BitVec from_port(IData port) {
  BitVec bits;
  bits.w[0] = port;
  return bits;
}

// AXI4
struct AxiAx {
  uint64_t id = 0, addr = 0, len = 0, size = 0, burst = 0, lock = 0, cache = 0, prot = 0, qos = 0;
};
struct AxiReq {
  AxiAx aw;
  bool aw_valid = false;
  uint64_t w_data = 0, w_strb = 0;
  bool w_last = false, w_valid = false, b_ready = false;
  AxiAx ar;
  bool ar_valid = false, r_ready = false;
};
struct AxiRsp {
  bool aw_ready = false, w_ready = false;
  uint64_t b_id = 0, b_resp = 0;
  bool b_valid = false, ar_ready = false;
  uint64_t r_id = 0, r_data = 0, r_resp = 0;
  bool r_last = false, r_valid = false;
};

constexpr int AXI_AX_BITS = 61;
constexpr int AXI_REQ_BITS = 200;
constexpr int AXI_RSP_BITS = 82;

inline void put_ax(Packer& p, const AxiAx& a) {
  p.put(4, a.id).put(32, a.addr).put(8, a.len).put(3, a.size).put(2, a.burst);
  p.put(1, a.lock).put(4, a.cache).put(3, a.prot).put(4, a.qos);
}
inline AxiAx take_ax(Unpacker& u) {
  AxiAx a;
  a.id = u.take(4);
  a.addr = u.take(32);
  a.len = u.take(8);
  a.size = u.take(3);
  a.burst = u.take(2);
  a.lock = u.take(1);
  a.cache = u.take(4);
  a.prot = u.take(3);
  a.qos = u.take(4);
  return a;
}
inline BitVec pack(const AxiReq& r) {
  Packer p(AXI_REQ_BITS);
  put_ax(p, r.aw);
  p.put(1, r.aw_valid).put(64, r.w_data).put(8, r.w_strb).put(1, r.w_last).put(1, r.w_valid);
  p.put(1, r.b_ready);
  put_ax(p, r.ar);
  p.put(1, r.ar_valid).put(1, r.r_ready);
  return p.bits;
}
inline AxiReq unpack_axi_req(const BitVec& b) {
  Unpacker u(b, AXI_REQ_BITS);
  AxiReq r;
  r.aw = take_ax(u);
  r.aw_valid = u.take(1);
  r.w_data = u.take(64);
  r.w_strb = u.take(8);
  r.w_last = u.take(1);
  r.w_valid = u.take(1);
  r.b_ready = u.take(1);
  r.ar = take_ax(u);
  r.ar_valid = u.take(1);
  r.r_ready = u.take(1);
  return r;
}
inline BitVec pack(const AxiRsp& r) {
  Packer p(AXI_RSP_BITS);
  p.put(1, r.aw_ready).put(1, r.w_ready).put(4, r.b_id).put(2, r.b_resp).put(1, r.b_valid);
  p.put(1, r.ar_ready).put(4, r.r_id).put(64, r.r_data).put(2, r.r_resp).put(1, r.r_last);
  p.put(1, r.r_valid);
  return p.bits;
}
inline AxiRsp unpack_axi_rsp(const BitVec& b) {
  Unpacker u(b, AXI_RSP_BITS);
  AxiRsp r;
  r.aw_ready = u.take(1);
  r.w_ready = u.take(1);
  r.b_id = u.take(4);
  r.b_resp = u.take(2);
  r.b_valid = u.take(1);
  r.ar_ready = u.take(1);
  r.r_id = u.take(4);
  r.r_data = u.take(64);
  r.r_resp = u.take(2);
  r.r_last = u.take(1);
  r.r_valid = u.take(1);
  return r;
}

// CORE PORT
struct TcmReq {
  bool valid = false, write = false;
  uint64_t addr = 0, wdata = 0, strb = 0;
};
struct TcmRsp {
  bool ready = false, rvalid = false;
  uint64_t rdata = 0;
};
struct Retire {
  bool valid = false;
  uint64_t pc = 0, rd = 0;
  bool rd_we = false;
  uint64_t rd_wdata = 0;
};
struct CoreStat {
  bool halt_ack = false, snap_ack = false, ckpt_valid = false, ckpt_last = false;
  uint64_t ckpt_data = 0;
  bool restore_ready = false;
};
struct CoreCtrl {
  bool halt = false, snap_req = false, ckpt_ready = false, restore_valid = false;
  bool restore_last = false;
  uint64_t restore_data = 0;
};
struct TcmMemReq {
  bool re = false;
  uint64_t raddr = 0;
  bool we = false;
  uint64_t waddr = 0, wdata = 0, wstrb = 0;
};

constexpr int TCM_REQ_BITS = 89;
constexpr int TCM_RSP_BITS = 66;
constexpr int RETIRE_BITS = 135;
constexpr int CORE_STAT_BITS = 69;
constexpr int CORE_CTRL_BITS = 69;
constexpr int TCM_MEM_REQ_BITS = 104;

inline BitVec pack(const TcmReq& r) {
  Packer p(TCM_REQ_BITS);
  p.put(1, r.valid).put(1, r.write).put(15, r.addr).put(64, r.wdata).put(8, r.strb);
  return p.bits;
}
inline TcmReq unpack_tcm_req(const BitVec& b) {
  Unpacker u(b, TCM_REQ_BITS);
  TcmReq r;
  r.valid = u.take(1);
  r.write = u.take(1);
  r.addr = u.take(15);
  r.wdata = u.take(64);
  r.strb = u.take(8);
  return r;
}
inline TcmRsp unpack_tcm_rsp(const BitVec& b) {
  Unpacker u(b, TCM_RSP_BITS);
  TcmRsp r;
  r.ready = u.take(1);
  r.rvalid = u.take(1);
  r.rdata = u.take(64);
  return r;
}
inline BitVec pack(const Retire& r) {
  Packer p(RETIRE_BITS);
  p.put(1, r.valid).put(64, r.pc).put(5, r.rd).put(1, r.rd_we).put(64, r.rd_wdata);
  return p.bits;
}
inline Retire unpack_retire(const BitVec& b) {
  Unpacker u(b, RETIRE_BITS);
  Retire r;
  r.valid = u.take(1);
  r.pc = u.take(64);
  r.rd = u.take(5);
  r.rd_we = u.take(1);
  r.rd_wdata = u.take(64);
  return r;
}
inline BitVec pack(const CoreStat& s) {
  Packer p(CORE_STAT_BITS);
  p.put(1, s.halt_ack).put(1, s.snap_ack).put(1, s.ckpt_valid).put(1, s.ckpt_last);
  p.put(64, s.ckpt_data).put(1, s.restore_ready);
  return p.bits;
}
inline CoreStat unpack_core_stat(const BitVec& b) {
  Unpacker u(b, CORE_STAT_BITS);
  CoreStat s;
  s.halt_ack = u.take(1);
  s.snap_ack = u.take(1);
  s.ckpt_valid = u.take(1);
  s.ckpt_last = u.take(1);
  s.ckpt_data = u.take(64);
  s.restore_ready = u.take(1);
  return s;
}
inline CoreCtrl unpack_core_ctrl(const BitVec& b) {
  Unpacker u(b, CORE_CTRL_BITS);
  CoreCtrl c;
  c.halt = u.take(1);
  c.snap_req = u.take(1);
  c.ckpt_ready = u.take(1);
  c.restore_valid = u.take(1);
  c.restore_last = u.take(1);
  c.restore_data = u.take(64);
  return c;
}
inline TcmMemReq unpack_tcm_mem_req(const BitVec& b) {
  Unpacker u(b, TCM_MEM_REQ_BITS);
  TcmMemReq r;
  r.re = u.take(1);
  r.raddr = u.take(15);
  r.we = u.take(1);
  r.waddr = u.take(15);
  r.wdata = u.take(64);
  r.wstrb = u.take(8);
  return r;
}

// APB4
struct ApbReq {
  uint64_t paddr = 0;
  bool psel = false, penable = false, pwrite = false;
  uint64_t pwdata = 0, pstrb = 0, pprot = 0;
};
struct ApbRsp {
  bool pready = false;
  uint64_t prdata = 0;
  bool pslverr = false;
};
constexpr int APB_REQ_BITS = 54;
constexpr int APB_RSP_BITS = 34;

inline BitVec pack(const ApbReq& r) {
  Packer p(APB_REQ_BITS);
  p.put(12, r.paddr).put(1, r.psel).put(1, r.penable).put(1, r.pwrite).put(32, r.pwdata);
  p.put(4, r.pstrb).put(3, r.pprot);
  return p.bits;
}
inline ApbRsp unpack_apb_rsp(const BitVec& b) {
  Unpacker u(b, APB_RSP_BITS);
  ApbRsp r;
  r.pready = u.take(1);
  r.prdata = u.take(32);
  r.pslverr = u.take(1);
  return r;
}

// CAN CONTROLLER PORTS
struct CanCtl {
  uint64_t reset = 0, restart = 0;
};
struct CanReg {
  bool valid = false, write = false;
  uint64_t addr = 0, wdata = 0, strb = 0;
};
constexpr int CAN_REG_REQ_BITS = 86;
inline CanReg unpack_can_reg(const BitVec& b) {
  Unpacker u(b, CAN_REG_REQ_BITS);
  CanReg r;
  r.valid = u.take(1);
  r.write = u.take(1);
  r.addr = u.take(12);
  r.wdata = u.take(64);
  r.strb = u.take(8);
  return r;
}

inline CanCtl unpack_can_ctl(const BitVec& b) {
  Unpacker u(b, 8);
  CanCtl c;
  c.reset = u.take(4);
  c.restart = u.take(4);
  return c;
}
