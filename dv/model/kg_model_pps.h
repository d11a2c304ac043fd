#pragma once
#include <cstdint>
#include <deque>
#include <vector>

namespace kgm {

// pulse times: 48 integer and 32 fraction bits of band 0's sample index, kept in the low 80
// bits of an unsigned 128-bit value
typedef unsigned __int128 PpsTime;

struct PpsTimes {
  static const int kFracBits = 32;
  static const int kIntBits = 48;
  static PpsTime mask() { return (static_cast<PpsTime>(1) << (kFracBits + kIntBits)) - 1; }
  static PpsTime make(uint64_t integer, uint32_t fraction) {
    return ((static_cast<PpsTime>(integer & 0xFFFFFFFFFFFFull) << kFracBits) | fraction) & mask();
  }
  static uint64_t integer(PpsTime t) { return static_cast<uint64_t>(t >> kFracBits) & 0xFFFFFFFFFFFFull; }
  static uint32_t fraction(PpsTime t) { return static_cast<uint32_t>(t); }
  // a - b modulo 2^48, read as two's complement
  static int64_t difference(uint64_t a, uint64_t b) {
    uint64_t d = (a - b) & 0xFFFFFFFFFFFFull;
    return (d & 0x800000000000ull) ? static_cast<int64_t>(d) - (static_cast<int64_t>(1) << 48) : static_cast<int64_t>(d);
  }
  // the period, zero-extended, and the step, sign-extended from 27 integer bits
  static PpsTime period(uint32_t integer, uint32_t fraction) {
    return (static_cast<PpsTime>(integer & 0x3FFFFFFu) << kFracBits) | fraction;
  }
  static PpsTime step(uint32_t integer, uint32_t fraction) {
    uint64_t value = (static_cast<uint64_t>(integer & 0x7FFFFFFu) << kFracBits) | fraction;
    PpsTime wide = value;
    if (integer & 0x4000000u) wide |= mask() & ~((static_cast<PpsTime>(1) << (kFracBits + 27)) - 1);
    return wide & mask();
  }
};

// the time transfer's core side, cycle by cycle at its events: the pulse schedule, the
// time queue, the registers and the records. The caller gives every core cycle that has an
// event, in increasing order, with all of that cycle's events in one call; cycles between
// calls have none. The FE side's own timing (edges and timestamps) is checked by the caller,
// which passes the reports and marks as they reach the core.
class PpsModel {
 public:
  typedef std::vector<uint32_t> Record;  // 16 words

  struct Cycle {
    uint64_t cycle = 0;
    bool write = false;  // a register write answered in this cycle
    uint32_t offset = 0;
    uint32_t data = 0;
    bool band_rst = false;  // band_rst[0]
    bool sample = false;    // band 0 delivers a sample (band_valid[0])
    uint64_t index = 0;     // band_count[0]
    bool report = false;    // the FE side's report reaches the core
    bool late = false;
    bool mark = false;  // a time mark reaches the core
    uint64_t mark_index = 0;
    bool fe_overrun = false;  // a mark dropped at the FE side
    bool take = false;        // the DMA engine takes the queue's head record
    bool meas_excludes = false;  // CTRL.PERIODIC or CTRL.TM_EPOCH is set
    // a register write answered in the next cycle, which the model needs because an ARM
    // answered in cycle d+8 discards an evaluation whose outcome falls in d+7
    bool next_write = false;
    uint32_t next_offset = 0;
    uint32_t next_data = 0;
    // a register read whose value is that of this cycle (a request of the cycle before)
    bool read = false;
    uint32_t read_offset = 0;
  };

  // what a cycle's call reports back
  struct Outcome {
    bool write_error = false;  // the write is answered with an error
    bool handed = false;       // a pulse was handed to the FE side at the end of this cycle
    uint64_t hand_index = 0;
    uint32_t hand_width = 0;
    bool record_taken = false;  // the record the take removed
    Record taken;
    bool take_error = false;  // a take with no record in the model's queue
    bool report_error = false;  // a report with no pulse in flight
    bool epoch = false;         // the sample of the armed pulse epoch was delivered
    // the registers as they stand in this cycle: every write answered up to this cycle and
    // every event before it
    bool irq_level = false;  // the OR of the enabled PPS_IRQ bits, which pps_irq shows a cycle later
    bool read_known = false;
    uint32_t read_data = 0;
  };

  PpsModel() = default;
  void reset() { *this = PpsModel(); }  // core reset

  // processes every cycle up to and including c.cycle; c.cycle must exceed the last call's
  Outcome step(const Cycle& c);
  // the integer time of the pulse that an evaluation would form now
  uint64_t due() const;

  // a register as the state after the last call stands; returns false for an undefined
  // offset (Cycle.read gives the value of a cycle exactly)
  bool read(uint32_t offset, uint32_t* data);
  bool claims(uint32_t offset) const { return offset >= 0x080 && offset <= 0x0CC && (offset & 3) == 0; }

  bool armed() const { return armed_; }
  bool in_flight() const { return !flight_.empty(); }
  bool evaluating() const { return eval_.active; }
  unsigned queue_used() const { return static_cast<unsigned>(queue_.size() + flight_.size()); }
  bool irq() const { return (irq_ & irq_en_) != 0; }
  uint32_t irq_bits() const { return irq_; }
  bool pulse_epoch() const { return pulse_epoch_; }
  // the armed pulse epoch, if any
  bool epoch_armed(uint64_t* index) const {
    if (index) *index = epoch_index_;
    return epoch_armed_;
  }
  const std::deque<Record>& queue() const { return queue_; }
  uint32_t pulses() const { return pulses_; }
  uint32_t misses() const { return misses_; }
  uint32_t marks() const { return marks_; }
  uint32_t overruns() const { return overruns_; }
  uint64_t last_cycle() const { return last_cycle_; }
  // records made since the last call, in the order they were made
  std::vector<Record> take_made();

  static Record pulse_record(unsigned kind, unsigned reason, uint32_t seq, PpsTime t, uint32_t period_int,
                             uint32_t period_frac, uint32_t width);
  static Record mark_record(uint32_t marks, uint64_t index);

 private:
  struct Flight {
    uint32_t seq;
    PpsTime t;
    uint32_t period_int, period_frac, width;
  };
  struct Evaluation {
    bool active = false;
    uint64_t start = 0;  // cycle d
    uint64_t sample = 0;
    PpsTime t = 0;
    bool added_step = false;
    bool step_written = false;  // a STEP_INT write answered after cycle d
    bool discard = false;
    uint32_t period_int = 0, period_frac = 0, width = 0;
  };

  void make(const Record& record);
  void outcome();
  void band_reset_cycle(uint64_t cycle);
  bool write(uint64_t cycle, uint32_t offset, uint32_t data, bool meas_excludes);

  // registers
  uint64_t start_int_ = 0;
  uint32_t start_frac_ = 0;
  uint32_t period_int_ = 40920000, period_frac_ = 0, period_frac_held_ = 0;
  uint32_t step_int_ = 0, step_frac_ = 0, step_frac_held_ = 0;
  uint32_t width_ = 4092000;
  bool pulse_epoch_ = false;
  uint32_t irq_ = 0, irq_en_ = 0;
  uint32_t pulses_ = 0, misses_ = 0, marks_ = 0, overruns_ = 0;
  uint64_t next_ = 0, mark_index_ = 0;
  uint32_t high_latch_ = 0;

  // schedule
  bool armed_ = false;
  bool first_ = true;  // no pulse frozen or missed since the arm
  PpsTime base_ = 0;
  bool step_pending_ = false;
  bool passed_ = false;  // the last evaluation found a passed pulse
  bool last_known_ = false;
  uint64_t last_index_ = 0;
  uint32_t last_width_ = 0;
  uint32_t seq_ = 0;
  Evaluation eval_;
  std::deque<Flight> flight_;
  bool epoch_armed_ = false;
  uint64_t epoch_index_ = 0;

  // time queue and records
  std::deque<Record> queue_;
  std::vector<Record> made_;
  bool band_rst_prev_ = false;
  uint64_t last_cycle_ = 0;
  bool started_ = false;
  Outcome out_;
};

}  // namespace kgm
