#pragma once
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

namespace kgm {

// correlation-shape monitor of the tracking unit, cycle by cycle at its events; every call
// names the core cycle of its event and calls come in nondecreasing cycle order
class MonModel {
 public:
  static const int kMetrics = 4;  // WA, ELA, RATIO, WRATIO

  struct Outcome {
    uint64_t cycle = 0;  // the cycle in which the outcome takes effect
    int chan = 0;
    bool stale = false;
    bool weak = false;
    bool deviation = false;
    bool distort = false;  // DISTORT after the outcome
    int32_t metric[kMetrics] = {0, 0, 0, 0};
    int32_t c[5] = {0, 0, 0, 0, 0};  // c_VE, c_E, c_P, c_L, c_VL
    uint32_t deviations = 0;
  };

  struct Channel {
    bool tracking = false;
    uint32_t gen = 0;
    unsigned early = 0, very_early = 0;
    unsigned config = 0;  // 2-bit configuration count
    uint64_t sum[5] = {0, 0, 0, 0, 0};
    uint32_t n = 0;
    unsigned skip = 0;
    bool valid = false;
    bool base_valid = false;
    int32_t metric[kMetrics] = {0, 0, 0, 0};
    int32_t base[kMetrics] = {0, 0, 0, 0};
    uint32_t nb = 0;
    uint32_t deviations = 0;
    uint32_t windows = 0;
    bool distort = false;
    bool entry_waiting = false;  // from the window end to the take
    uint64_t entry_take = 0;     // once written
    // dumps of this channel since the last start that were counted, skipped by the skip
    // count, and discarded by a deadline miss
    uint64_t counted = 0, skipped = 0, deadline_discards = 0;
  };

  explicit MonModel(int channels = 64, int bands = 2);
  void reset();

  // a dump taken in cycle (dump_valid and dump_ready), with its 16 record words
  void dump(uint64_t cycle, const uint32_t record[16]);
  // channel notices: start with its configuration record (four words, bits [31:0] first),
  // or with the spacings alone
  void start(uint64_t cycle, int chan, uint32_t gen, const uint32_t cfg[4]);
  void start_spacings(uint64_t cycle, int chan, uint32_t gen, unsigned early, unsigned very_early);
  void stop(uint64_t cycle, int chan);
  void reconfigure(uint64_t cycle, int chan, unsigned spacing);  // [4:0] e, [9:5] v
  // a loss of lock of the write-back in cycle (upd_stop): the channel no longer tracks
  void lost(uint64_t cycle, int chan);

  // register requests of the tracking window, cycle being the rb_req cycle; a write takes
  // effect at the end of the next cycle; offsets outside the monitor's are not answered
  // (claims returns false); the result is false for an error answer
  static bool claims(uint32_t offset);
  bool write(uint64_t cycle, uint32_t offset, uint32_t data, unsigned strobe = 0xF);
  bool read(uint64_t cycle, uint32_t offset, uint32_t* data);

  // stat_mon in cycle + 1 for stat_rd_chan = chan in cycle, words 12 to 14
  void stat(uint64_t cycle, int chan, uint32_t word[3]);
  // mon_irq in cycle
  bool irq(uint64_t cycle);
  // the channel's state as a read in cycle sees it
  const Channel& channel(uint64_t cycle, int chan);
  uint32_t stale_count(uint64_t cycle);
  uint32_t overrun_count(uint64_t cycle);
  uint32_t window_count(uint64_t cycle);
  // the cycle in which the outcome of the channel's entry (written or taken) takes effect,
  // 0 when it has none
  uint64_t pending_outcome(uint64_t cycle, int chan);

  // outcomes since the last call, in cycle order, up to the cycle before this one
  std::vector<Outcome> take_outcomes(uint64_t cycle);

  // bit-exact helpers
  static int32_t div(int64_t x, int64_t d, int frac);
  static uint64_t tap_power(int32_t i, int32_t q, unsigned shift);

 private:
  struct Regs {
    uint32_t ctrl = 0x00046280;
    uint32_t shift = 0x00000404;
    uint32_t noise[2] = {0, 0};
    uint32_t tol[2] = {0x03330333, 0x03330333};
    uint32_t lim[2][2] = {{0x7FFF7FFF, 0x7FFF7FFF}, {0x7FFF7FFF, 0x7FFF7FFF}};
    uint32_t sel = 0;
    uint64_t distort_en = 0;
  };
  struct Writeback {
    uint64_t take = 0;
    int chan = 0;
    uint32_t gen = 0;
    uint32_t record[16];
    unsigned shift = 0;
    bool suppressed = false;
  };
  struct Entry {
    int chan = 0;
    uint32_t gen = 0;
    unsigned config = 0;
    unsigned band = 0;
    int32_t c[5] = {0, 0, 0, 0, 0};
    uint64_t written = 0;
    uint64_t take = 0;
    bool stale = false;
  };
  struct Notice {
    enum Kind { kStart, kStop, kRecfg, kLost, kWrite, kDump } kind;
    int chan;
    uint32_t gen;
    unsigned early, very_early;
    uint32_t offset, data;
    uint32_t record[16];
  };

  void advance(uint64_t cycle);  // processes every cycle before cycle
  void process(uint64_t cycle);
  void queue_notice(uint64_t cycle, const Notice& notice);
  void writeback(uint64_t cycle, Writeback& wb);
  void window_end(uint64_t cycle, int chan, unsigned band);
  void take_entry(uint64_t cycle, Entry& entry);
  void outcome(uint64_t cycle, Entry& entry);
  void clear_window(Channel& ch);
  void clear_metrics(Channel& ch);
  void apply_write(uint32_t offset, uint32_t data);
  bool write_valid(uint32_t offset, uint32_t data, unsigned strobe) const;
  uint32_t state_word(const Channel& ch) const;
  uint64_t channel_mask() const;
  void note_irq(uint64_t cycle);

  int channels_;
  int bands_;
  Regs regs_;
  std::vector<Channel> chan_;
  uint64_t processed_ = 0;  // every cycle below this one is done
  std::map<uint64_t, std::vector<Notice>> notices_;
  std::deque<Writeback> writebacks_;  // in take order, write-back 97 cycles after
  std::deque<Entry> in_flight_;       // window ended, written 15 cycles later
  std::deque<Entry> queue_;           // written, in take order
  std::deque<Entry> outcomes_;        // taken, outcome 95 cycles later
  bool any_taken_ = false;
  uint64_t last_take_ = 0;
  uint32_t stale_ = 0, overrun_ = 0, windows_ = 0;
  uint32_t distort_hi_latch_ = 0;
  std::map<uint64_t, bool> irq_changes_;
  bool irq_level_ = false;
  std::vector<Outcome> log_;
};

}  // namespace kgm
