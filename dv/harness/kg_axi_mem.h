#pragma once
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstring>
#include <deque>
#include <memory>
#include <unordered_map>
#include <vector>

#include "kg_axil.h"
#include "kg_check.h"

namespace kg {

// an address range answered with an error response, count < 0 for every access
struct MemFault {
  uint64_t lo = 0;
  uint64_t hi = 0;
  uint8_t resp = RESP_SLVERR;
  bool on_write = true;
  bool on_read = false;
  int count = 1;
};

struct WriteRecord {
  uint32_t id = 0;
  uint64_t addr = 0;
  std::vector<uint8_t> data;
  uint8_t resp = RESP_OKAY;
  uint64_t aw_cycle = 0;
  uint64_t b_cycle = 0;
};

struct ReadRecord {
  uint32_t id = 0;
  uint64_t addr = 0;
  unsigned beats = 0;
  uint8_t resp = RESP_OKAY;
  uint64_t ar_cycle = 0;
};

// AXI4 slave memory with random latency, backpressure and error responses
class AxiMem {
 public:
  static constexpr unsigned kBeatBytes = 16;

  double awready_chance = 1.0;
  double wready_chance = 1.0;
  double arready_chance = 1.0;
  double rbeat_chance = 1.0;
  int b_latency_min = 1;
  int b_latency_max = 1;
  int r_latency_min = 1;
  int r_latency_max = 1;
  double write_error_chance = 0.0;
  double read_error_chance = 0.0;
  bool reorder_ids = false;
  bool in_reset = false;
  int reset_edges_ = 0;
  std::vector<MemFault> faults;
  std::vector<WriteRecord> writes;
  std::vector<ReadRecord> reads;
  // beats taken since time zero, and limits at which WREADY or new read data stop (-1 for none)
  uint64_t w_beats = 0;
  uint64_t r_beats = 0;
  int64_t w_beat_stop = -1;
  int64_t r_beat_stop = -1;
  // handshake cycles of every write response and read beat
  std::vector<uint64_t> b_handshakes;
  std::vector<uint64_t> r_handshakes;
  std::vector<uint64_t> aw_handshakes;
  std::vector<uint64_t> ar_handshakes;

  AxiMem(Checks& checks, Random& random) : checks_(checks), random_(random) {}

  void set_latency(int lo, int hi) {
    b_latency_min = r_latency_min = lo;
    b_latency_max = r_latency_max = hi;
  }

  void set_backpressure(double ready_chance) { awready_chance = wready_chance = arready_chance = rbeat_chance = ready_chance; }

  uint8_t peek8(uint64_t addr) const {
    auto it = pages_.find(addr >> 12);
    return it == pages_.end() ? 0 : (*it->second)[addr & 0xFFF];
  }
  uint32_t peek32(uint64_t addr) const {
    uint32_t value = 0;
    for (int i = 0; i < 4; i++) value |= static_cast<uint32_t>(peek8(addr + i)) << (8 * i);
    return value;
  }
  void poke8(uint64_t addr, uint8_t value) { page(addr)[addr & 0xFFF] = value; }
  void poke32(uint64_t addr, uint32_t value) {
    for (int i = 0; i < 4; i++) poke8(addr + i, static_cast<uint8_t>(value >> (8 * i)));
  }
  void load(uint64_t addr, const std::vector<uint8_t>& bytes) {
    for (size_t i = 0; i < bytes.size(); i++) poke8(addr + i, bytes[i]);
  }
  void fill(uint64_t addr, size_t bytes, uint8_t value) {
    for (size_t i = 0; i < bytes; i++) poke8(addr + i, value);
  }

  // drop every burst in flight; memory contents stay
  void reset() {
    aw_.clear();
    early_w_.clear();
    w_open_ = false;
    b_.clear();
    ar_.clear();
    awready_ = wready_ = arready_ = false;
    bvalid_ = rvalid_ = false;
    bvalid_hold_ = rvalid_hold_ = false;
    b_sel_ = r_sel_ = -1;
    held_aw_.valid = held_w_.valid = held_ar_.valid = false;
  }

  bool idle() const { return aw_.empty() && b_.empty() && ar_.empty() && !w_open_; }
  size_t writes_open() const { return aw_.size() + b_.size(); }
  size_t reads_open() const { return ar_.size(); }

  template <class Top>
  void pre_edge(Top* top) {
    bool awvalid = top->m_axi_awvalid;
    bool wvalid = top->m_axi_wvalid;
    bool arvalid = top->m_axi_arvalid;
    if (in_reset) {
      // flops behind a reset synchronizer that powered up asserted keep their power-up
      // value until the first edge, so the rule holds from the second edge in reset
      if (reset_edges_ > 0 && (awvalid || wvalid || arvalid))
        checks_.fail("axi4 master drives valid in reset");
      ++reset_edges_;
      aw_fire_ = w_fire_ = ar_fire_ = b_fire_ = r_fire_ = false;
      return;
    }
    reset_edges_ = 0;
    check_stable(top, awvalid, wvalid, arvalid);

    aw_fire_ = awvalid && awready_;
    w_fire_ = wvalid && wready_;
    ar_fire_ = arvalid && arready_;
    b_fire_ = bvalid_ && top->m_axi_bready;
    r_fire_ = rvalid_ && top->m_axi_rready;

    if (aw_fire_) aw_handshakes.push_back(checks_.cycle + 1);
    if (ar_fire_) ar_handshakes.push_back(checks_.cycle + 1);
    if (w_fire_) w_beats++;
    if (b_fire_) b_handshakes.push_back(checks_.cycle + 1);
    if (r_fire_) {
      r_beats++;
      r_handshakes.push_back(checks_.cycle + 1);
    }

    if (aw_fire_) {
      Burst burst;
      burst.id = top->m_axi_awid;
      burst.addr = top->m_axi_awaddr;
      burst.beats = static_cast<unsigned>(top->m_axi_awlen) + 1;
      burst.cycle = checks_.cycle + 1;
      check_burst("AW", burst, top->m_axi_awsize, top->m_axi_awburst, top->m_axi_awlock, top->m_axi_awcache,
                  top->m_axi_awprot);
      aw_.push_back(burst);
    }
    // data may arrive ahead of its address, so beats wait here for their burst
    if (w_fire_) early_w_.push_back(capture_beat(top));
    if (ar_fire_) {
      Burst burst;
      burst.id = top->m_axi_arid;
      burst.addr = top->m_axi_araddr;
      burst.beats = static_cast<unsigned>(top->m_axi_arlen) + 1;
      burst.cycle = checks_.cycle + 1;
      check_burst("AR", burst, top->m_axi_arsize, top->m_axi_arburst, top->m_axi_arlock, top->m_axi_arcache,
                  top->m_axi_arprot);
      burst.ready_cycle = checks_.cycle + random_.range(r_latency_min, r_latency_max);
      burst.resp = fault_for(burst.addr, burst.beats, false);
      ReadRecord rec;
      rec.id = burst.id;
      rec.addr = burst.addr;
      rec.beats = burst.beats;
      rec.resp = burst.resp;
      rec.ar_cycle = burst.cycle;
      reads.push_back(rec);
      ar_.push_back(burst);
    }
  }

  template <class Top>
  void post_edge(Top* top) {
    uint64_t now = checks_.cycle;
    if (!in_reset) {
      if (b_fire_) b_.erase(b_.begin() + b_sel_);
      if (r_fire_) {
        Burst& burst = ar_[r_sel_];
        burst.beat++;
        if (burst.beat == burst.beats) ar_.erase(ar_.begin() + r_sel_);
      }
      absorb_write_data(now);
    }
    bvalid_hold_ = !in_reset && bvalid_ && !b_fire_;
    rvalid_hold_ = !in_reset && rvalid_ && !r_fire_;
    aw_fire_ = w_fire_ = ar_fire_ = b_fire_ = r_fire_ = false;

    awready_ = !in_reset && random_.chance(awready_chance);
    wready_ = !in_reset && random_.chance(wready_chance) &&
              (w_beat_stop < 0 || w_beats < static_cast<uint64_t>(w_beat_stop));
    arready_ = !in_reset && random_.chance(arready_chance);

    // write response: the one offered stays until taken, one ID answers in order
    if (!in_reset && !bvalid_hold_) {
      b_sel_ = -1;
      size_t candidates = reorder_ids ? b_.size() : std::min<size_t>(1, b_.size());
      for (size_t i = 0; i < candidates; i++) {
        if (b_[i].ready_cycle > now || same_id_before(b_, i)) continue;
        if (b_sel_ < 0 || random_.chance(0.5)) b_sel_ = static_cast<int>(i);
      }
    }
    bvalid_ = !in_reset && b_sel_ >= 0;
    top->m_axi_bvalid = bvalid_;
    top->m_axi_bid = bvalid_ ? b_[b_sel_].id : 0;
    top->m_axi_bresp = bvalid_ ? b_[b_sel_].resp : 0;

    // read data: one ID answers in order, and a burst ends before the next starts
    if (!in_reset && !rvalid_hold_) {
      int pick = -1;
      for (size_t i = 0; i < ar_.size(); i++)
        if (ar_[i].beat > 0) pick = static_cast<int>(i);
      if (pick < 0) {
        size_t candidates = reorder_ids ? ar_.size() : std::min<size_t>(1, ar_.size());
        for (size_t i = 0; i < candidates; i++) {
          if (ar_[i].ready_cycle > now || same_id_before(ar_, i)) continue;
          if (pick < 0 || random_.chance(0.5)) pick = static_cast<int>(i);
        }
      }
      bool r_open = r_beat_stop < 0 || r_beats < static_cast<uint64_t>(r_beat_stop);
      r_sel_ = pick >= 0 && r_open && random_.chance(rbeat_chance) ? pick : -1;
    }
    rvalid_ = !in_reset && r_sel_ >= 0;
    if (rvalid_) {
      Burst& burst = ar_[r_sel_];
      uint64_t addr = burst.addr + static_cast<uint64_t>(burst.beat) * kBeatBytes;
      for (int word = 0; word < 4; word++) top->m_axi_rdata[word] = burst.resp == RESP_OKAY ? peek32(addr + 4 * word) : 0;
      top->m_axi_rid = burst.id;
      top->m_axi_rresp = burst.resp;
      top->m_axi_rlast = burst.beat + 1 == burst.beats;
    } else {
      for (int word = 0; word < 4; word++) top->m_axi_rdata[word] = 0;
      top->m_axi_rid = 0;
      top->m_axi_rresp = 0;
      top->m_axi_rlast = 0;
    }
    top->m_axi_rvalid = rvalid_;

    top->m_axi_awready = awready_;
    top->m_axi_wready = wready_;
    top->m_axi_arready = arready_;
  }

 private:
  struct Burst {
    uint32_t id = 0;
    uint64_t addr = 0;
    unsigned beats = 0;
    unsigned beat = 0;
    uint64_t cycle = 0;
    uint64_t ready_cycle = 0;
    uint8_t resp = RESP_OKAY;
    std::vector<uint8_t> data;
  };
  struct Beat {
    uint8_t data[kBeatBytes];
    uint16_t strb;
    bool last;
  };

  Checks& checks_;
  Random& random_;
  std::unordered_map<uint64_t, std::unique_ptr<std::array<uint8_t, 4096>>> pages_;
  std::deque<Burst> aw_;
  std::deque<Beat> early_w_;
  bool w_open_ = false;
  std::vector<Burst> b_;
  std::vector<Burst> ar_;
  bool awready_ = false, wready_ = false, arready_ = false, bvalid_ = false, rvalid_ = false;
  bool aw_fire_ = false, w_fire_ = false, ar_fire_ = false, b_fire_ = false, r_fire_ = false;
  bool bvalid_hold_ = false, rvalid_hold_ = false;
  int b_sel_ = -1, r_sel_ = -1;

  struct Held {
    bool valid = false;
    uint64_t addr = 0;
    uint32_t id = 0;
    uint32_t len = 0;
    uint32_t data[4] = {0, 0, 0, 0};
    uint32_t strb = 0;
    bool last = false;
  } held_aw_, held_w_, held_ar_;

  std::array<uint8_t, 4096>& page(uint64_t addr) {
    auto& slot = pages_[addr >> 12];
    if (!slot) {
      slot.reset(new std::array<uint8_t, 4096>());
      slot->fill(0);
    }
    return *slot;
  }

  template <class Vec>
  static bool same_id_before(const Vec& queue, size_t index) {
    for (size_t i = 0; i < index; i++)
      if (queue[i].id == queue[index].id) return true;
    return false;
  }

  template <class Top>
  Beat capture_beat(Top* top) {
    Beat beat;
    for (int word = 0; word < 4; word++) {
      uint32_t value = top->m_axi_wdata[word];
      for (int i = 0; i < 4; i++) beat.data[4 * word + i] = static_cast<uint8_t>(value >> (8 * i));
    }
    beat.strb = top->m_axi_wstrb;
    beat.last = top->m_axi_wlast;
    return beat;
  }

  void absorb_write_data(uint64_t now) {
    while (!early_w_.empty() && !aw_.empty()) {
      Burst& burst = aw_.front();
      Beat beat = early_w_.front();
      early_w_.pop_front();
      w_open_ = true;
      if (beat.strb != 0xFFFF) checks_.fail("axi4 write beat with partial strobe 0x%04x", beat.strb);
      burst.data.insert(burst.data.end(), beat.data, beat.data + kBeatBytes);
      burst.beat++;
      bool last_expected = burst.beat == burst.beats;
      if (beat.last != last_expected)
        checks_.fail("axi4 WLAST %d on beat %u of %u", beat.last ? 1 : 0, burst.beat, burst.beats);
      if (last_expected) {
        burst.resp = fault_for(burst.addr, burst.beats, true);
        if (burst.resp == RESP_OKAY) load(burst.addr, burst.data);
        burst.ready_cycle = now + random_.range(b_latency_min, b_latency_max);
        WriteRecord rec;
        rec.id = burst.id;
        rec.addr = burst.addr;
        rec.data = burst.data;
        rec.resp = burst.resp;
        rec.aw_cycle = burst.cycle;
        rec.b_cycle = burst.ready_cycle;
        writes.push_back(rec);
        b_.push_back(burst);
        aw_.pop_front();
        w_open_ = false;
      }
    }
  }

  uint8_t fault_for(uint64_t addr, unsigned beats, bool write) {
    uint64_t end = addr + static_cast<uint64_t>(beats) * kBeatBytes;
    for (MemFault& fault : faults) {
      if (fault.count == 0) continue;
      if (write ? !fault.on_write : !fault.on_read) continue;
      if (addr < fault.hi && end > fault.lo) {
        if (fault.count > 0) fault.count--;
        return fault.resp;
      }
    }
    double chance = write ? write_error_chance : read_error_chance;
    if (random_.chance(chance)) return random_.chance(0.5) ? RESP_SLVERR : RESP_DECERR;
    return RESP_OKAY;
  }

  void check_burst(const char* channel, const Burst& burst, unsigned size, unsigned type, unsigned lock,
                   unsigned cache, unsigned prot) {
    if (size != 4) checks_.fail("axi4 %s size %u, expected 4", channel, size);
    if (type != 1) checks_.fail("axi4 %s burst type %u, expected INCR", channel, type);
    if (lock != 0) checks_.fail("axi4 %s locked access", channel);
    if (cache != 3) checks_.fail("axi4 %s cache 0x%x, expected 0011", channel, cache);
    if (prot != 0) checks_.fail("axi4 %s prot %u, expected 000", channel, prot);
    if (burst.addr & (kBeatBytes - 1)) checks_.fail("axi4 %s address 0x%llx not beat aligned", channel,
                                                     static_cast<unsigned long long>(burst.addr));
    uint64_t last = burst.addr + static_cast<uint64_t>(burst.beats) * kBeatBytes - 1;
    if ((last >> 12) != (burst.addr >> 12))
      checks_.fail("axi4 %s burst at 0x%llx crosses a 4 KB boundary", channel,
                   static_cast<unsigned long long>(burst.addr));
  }

  // a valid once raised holds, with its payload, until taken
  template <class Top>
  void check_stable(Top* top, bool awvalid, bool wvalid, bool arvalid) {
    if (held_aw_.valid && (!awvalid || held_aw_.addr != top->m_axi_awaddr || held_aw_.id != top->m_axi_awid ||
                           held_aw_.len != top->m_axi_awlen))
      checks_.fail("axi4 AW dropped or changed before awready");
    bool wsame = true;
    for (int word = 0; word < 4; word++) wsame = wsame && held_w_.data[word] == top->m_axi_wdata[word];
    if (held_w_.valid && (!wvalid || !wsame || held_w_.last != static_cast<bool>(top->m_axi_wlast)))
      checks_.fail("axi4 W dropped or changed before wready");
    if (held_ar_.valid && (!arvalid || held_ar_.addr != top->m_axi_araddr || held_ar_.id != top->m_axi_arid ||
                           held_ar_.len != top->m_axi_arlen))
      checks_.fail("axi4 AR dropped or changed before arready");
    held_aw_.valid = awvalid && !awready_;
    held_aw_.addr = top->m_axi_awaddr;
    held_aw_.id = top->m_axi_awid;
    held_aw_.len = top->m_axi_awlen;
    held_w_.valid = wvalid && !wready_;
    for (int word = 0; word < 4; word++) held_w_.data[word] = top->m_axi_wdata[word];
    held_w_.last = top->m_axi_wlast;
    held_ar_.valid = arvalid && !arready_;
    held_ar_.addr = top->m_axi_araddr;
    held_ar_.id = top->m_axi_arid;
    held_ar_.len = top->m_axi_arlen;
  }

};

}  // namespace kg
