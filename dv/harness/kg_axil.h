#pragma once
#include <cstdint>
#include <deque>
#include <vector>

#include "kg_check.h"

namespace kg {

enum : uint8_t { RESP_OKAY = 0, RESP_EXOKAY = 1, RESP_SLVERR = 2, RESP_DECERR = 3 };

struct LiteOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  int aw_delay = 0;
  int w_delay = 0;

  bool done = false;
  uint8_t resp = 0;
  uint32_t rdata = 0;
  uint64_t push_cycle = 0;
  uint64_t aw_cycle = 0;
  uint64_t w_cycle = 0;
  uint64_t accept_cycle = 0;
  // the cycle its response was first offered, which gives the order the slave served it in
  uint64_t response_cycle = 0;
  uint64_t done_cycle = 0;
};

// AXI4-Lite master; ops are issued in push order on each channel
class LiteDriver {
 public:
  std::vector<LiteOp> ops;
  int max_outstanding = 1;
  double bready_chance = 1.0;
  double rready_chance = 1.0;
  int max_channel_delay = 0;
  bool in_reset = false;
  int reset_edges_ = 0;

  LiteDriver(Checks& checks, Random& random) : checks_(checks), random_(random) {}

  int push_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF) {
    LiteOp op;
    op.write = true;
    op.addr = addr;
    op.data = data;
    op.strb = strb;
    return push(op);
  }

  int push_read(uint32_t addr) {
    LiteOp op;
    op.addr = addr;
    return push(op);
  }

  int push(LiteOp op) {
    op.push_cycle = checks_.cycle;
    if (max_channel_delay > 0 && op.aw_delay == 0 && op.w_delay == 0) {
      op.aw_delay = random_.range(0, max_channel_delay);
      op.w_delay = random_.range(0, max_channel_delay);
    }
    int id = static_cast<int>(ops.size());
    ops.push_back(op);
    if (op.write) {
      aw_queue_.push_back(id);
      w_queue_.push_back(id);
    } else {
      ar_queue_.push_back(id);
    }
    return id;
  }

  bool idle() const {
    return aw_queue_.empty() && w_queue_.empty() && ar_queue_.empty() && b_wait_.empty() && r_wait_.empty();
  }

  // drop every request in flight, as the master is reset with the core
  void reset() {
    for (int id : aw_queue_) ops[id].done = true, ops[id].resp = 0xFF;
    for (int id : w_queue_) ops[id].done = true, ops[id].resp = 0xFF;
    for (int id : ar_queue_) ops[id].done = true, ops[id].resp = 0xFF;
    for (int id : b_wait_) ops[id].done = true, ops[id].resp = 0xFF;
    for (int id : r_wait_) ops[id].done = true, ops[id].resp = 0xFF;
    aw_queue_.clear();
    w_queue_.clear();
    ar_queue_.clear();
    b_wait_.clear();
    r_wait_.clear();
    awvalid_ = wvalid_ = arvalid_ = false;
    bready_ = rready_ = false;
    prev_bvalid_ = prev_rvalid_ = false;
  }

  // sample handshakes just before the rising edge
  template <class Top>
  void pre_edge(Top* top) {
    bool awready = top->s_axil_awready;
    bool wready = top->s_axil_wready;
    bool arready = top->s_axil_arready;
    bool bvalid = top->s_axil_bvalid;
    bool rvalid = top->s_axil_rvalid;

    if (in_reset) {
      // as for the master: the rule holds from the second edge in reset
      if (reset_edges_ > 0 && (awready || wready || arready || bvalid || rvalid))
        checks_.fail("axi4-lite slave drives ready or valid in reset");
      ++reset_edges_;
      return;
    }
    reset_edges_ = 0;

    // held responses must stay stable
    if (prev_bvalid_ && !prev_bready_) {
      if (!bvalid || top->s_axil_bresp != prev_bresp_) checks_.fail("axi4-lite B changed before bready");
    }
    if (prev_rvalid_ && !prev_rready_) {
      if (!rvalid || top->s_axil_rresp != prev_rresp_ || top->s_axil_rdata != prev_rdata_)
        checks_.fail("axi4-lite R changed before rready");
    }
    if (bvalid && !b_wait_.empty() && ops[b_wait_.front()].response_cycle == 0)
      ops[b_wait_.front()].response_cycle = checks_.cycle + 1;
    if (rvalid && !r_wait_.empty() && ops[r_wait_.front()].response_cycle == 0)
      ops[r_wait_.front()].response_cycle = checks_.cycle + 1;
    prev_bvalid_ = bvalid;
    prev_bready_ = bready_;
    prev_bresp_ = top->s_axil_bresp;
    prev_rvalid_ = rvalid;
    prev_rready_ = rready_;
    prev_rresp_ = top->s_axil_rresp;
    prev_rdata_ = top->s_axil_rdata;

    aw_fire_ = awvalid_ && awready;
    w_fire_ = wvalid_ && wready;
    ar_fire_ = arvalid_ && arready;
    b_fire_ = bvalid && bready_;
    r_fire_ = rvalid && rready_;
    bresp_ = top->s_axil_bresp;
    rresp_ = top->s_axil_rresp;
    rdata_ = top->s_axil_rdata;
  }

  // advance state after the edge and drive the next values
  template <class Top>
  void post_edge(Top* top) {
    uint64_t now = checks_.cycle;
    if (!in_reset) {
      if (aw_fire_) {
        int id = aw_queue_.front();
        aw_queue_.pop_front();
        ops[id].aw_cycle = now;
        note_write_half(id, now);
      }
      if (w_fire_) {
        int id = w_queue_.front();
        w_queue_.pop_front();
        ops[id].w_cycle = now;
        note_write_half(id, now);
      }
      if (ar_fire_) {
        int id = ar_queue_.front();
        ar_queue_.pop_front();
        ops[id].accept_cycle = now;
        r_wait_.push_back(id);
      }
      if (b_fire_) {
        if (b_wait_.empty()) {
          checks_.fail("axi4-lite B response with no write outstanding");
        } else {
          int id = b_wait_.front();
          b_wait_.pop_front();
          ops[id].done = true;
          ops[id].resp = bresp_;
          ops[id].done_cycle = now;
        }
      }
      if (r_fire_) {
        if (r_wait_.empty()) {
          checks_.fail("axi4-lite R response with no read outstanding");
        } else {
          int id = r_wait_.front();
          r_wait_.pop_front();
          ops[id].done = true;
          ops[id].resp = rresp_;
          ops[id].rdata = rdata_;
          ops[id].done_cycle = now;
        }
      }
    }
    aw_fire_ = w_fire_ = ar_fire_ = b_fire_ = r_fire_ = false;
    drive(top);
  }

  template <class Top>
  void drive(Top* top) {
    uint64_t now = checks_.cycle;
    awvalid_ = wvalid_ = arvalid_ = false;
    if (!in_reset) {
      int writes_open = static_cast<int>(b_wait_.size() + partial_writes());
      if (!aw_queue_.empty()) {
        const LiteOp& op = ops[aw_queue_.front()];
        awvalid_ = now >= op.push_cycle + op.aw_delay && outstanding_ok(aw_queue_.front(), writes_open);
        top->s_axil_awaddr = op.addr;
      }
      if (!w_queue_.empty()) {
        const LiteOp& op = ops[w_queue_.front()];
        wvalid_ = now >= op.push_cycle + op.w_delay && outstanding_ok(w_queue_.front(), writes_open);
        top->s_axil_wdata = op.data;
        top->s_axil_wstrb = op.strb;
      }
      if (!ar_queue_.empty()) {
        const LiteOp& op = ops[ar_queue_.front()];
        arvalid_ = now >= op.push_cycle && static_cast<int>(r_wait_.size()) < max_outstanding;
        top->s_axil_araddr = op.addr;
      }
      bready_ = random_.chance(bready_chance);
      rready_ = random_.chance(rready_chance);
    } else {
      bready_ = rready_ = false;
    }
    top->s_axil_awvalid = awvalid_;
    top->s_axil_wvalid = wvalid_;
    top->s_axil_arvalid = arvalid_;
    top->s_axil_bready = bready_;
    top->s_axil_rready = rready_;
    top->s_axil_awprot = 0;
    top->s_axil_arprot = 0;
  }

 private:
  Checks& checks_;
  Random& random_;
  std::deque<int> aw_queue_, w_queue_, ar_queue_, b_wait_, r_wait_;
  bool awvalid_ = false, wvalid_ = false, arvalid_ = false, bready_ = false, rready_ = false;
  bool aw_fire_ = false, w_fire_ = false, ar_fire_ = false, b_fire_ = false, r_fire_ = false;
  uint8_t bresp_ = 0, rresp_ = 0;
  uint32_t rdata_ = 0;
  bool prev_bvalid_ = false, prev_bready_ = false, prev_rvalid_ = false, prev_rready_ = false;
  uint8_t prev_bresp_ = 0, prev_rresp_ = 0;
  uint32_t prev_rdata_ = 0;

  size_t partial_writes() const {
    size_t count = 0;
    for (int id : aw_queue_)
      if (ops[id].aw_cycle == 0 && ops[id].w_cycle != 0) count++;
    for (int id : w_queue_)
      if (ops[id].w_cycle == 0 && ops[id].aw_cycle != 0) count++;
    return count;
  }

  // the head write may start only when fewer than max_outstanding writes are open
  bool outstanding_ok(int id, int writes_open) const {
    if (ops[id].aw_cycle != 0 || ops[id].w_cycle != 0) return true;
    return writes_open < max_outstanding;
  }

  void note_write_half(int id, uint64_t now) {
    LiteOp& op = ops[id];
    if (op.aw_cycle != 0 && op.w_cycle != 0) {
      op.accept_cycle = now;
      b_wait_.push_back(id);
    }
  }
};

}  // namespace kg
