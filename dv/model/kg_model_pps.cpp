#include "kg_model_pps.h"

#include <cstdio>
#include <cstdlib>

namespace kgm {

namespace {

const int64_t kLead = 2048;
const int64_t kSpacing = 8192;
const uint32_t kPeriodMin = 8192;
const unsigned kQueueEntries = 4;
// an evaluation of a sample delivered in cycle d makes its outcome in cycle d+7; an ARM
// answered in d+8 still discards it, so the caller tells the model of a write answered in
// the cycle after the outcome's
const uint64_t kEvaluationCycles = 7;

const uint32_t kIrqPulse = 1u << 0;
const uint32_t kIrqMark = 1u << 1;
const uint32_t kIrqTimeErr = 1u << 2;

const unsigned kKindFired = 0;
const unsigned kKindMissed = 1;
const unsigned kKindMark = 2;
const unsigned kReasonSpacing = 1;
const unsigned kReasonPassed = 2;
const unsigned kReasonTimeline = 3;
const unsigned kReasonLate = 4;

const uint64_t kMask48 = 0xFFFFFFFFFFFFull;

}  // namespace

PpsModel::Record PpsModel::pulse_record(unsigned kind, unsigned reason, uint32_t seq, PpsTime t, uint32_t period_int,
                                        uint32_t period_frac, uint32_t width) {
  Record r(16, 0);
  uint64_t index = PpsTimes::integer(t);
  r[0] = 4u | (kind << 4) | (reason << 8);
  r[1] = seq;
  r[2] = static_cast<uint32_t>(index);
  r[3] = static_cast<uint32_t>(index >> 32) & 0xFFFFu;
  r[4] = PpsTimes::fraction(t);
  r[5] = period_frac;
  r[6] = period_int & 0x3FFFFFFu;
  r[7] = width & 0x3FFFFFFu;
  return r;
}

PpsModel::Record PpsModel::mark_record(uint32_t marks, uint64_t index) {
  Record r(16, 0);
  r[0] = 4u | (kKindMark << 4);
  r[1] = marks;
  r[2] = static_cast<uint32_t>(index);
  r[3] = static_cast<uint32_t>(index >> 32) & 0xFFFFu;
  return r;
}

void PpsModel::make(const Record& record) {
  queue_.push_back(record);
  made_.push_back(record);
}

std::vector<PpsModel::Record> PpsModel::take_made() {
  std::vector<Record> out;
  out.swap(made_);
  return out;
}

// register writes answered in a cycle; false for an error answer
bool PpsModel::write(uint64_t cycle, uint32_t offset, uint32_t data, bool meas_excludes) {
  bool in_progress = eval_.active && cycle > eval_.start;
  bool arm_discards = eval_.active && cycle > eval_.start && cycle <= eval_.start + kEvaluationCycles;
  switch (offset) {
    case 0x080: {
      bool arm = data & 1u, disarm = (data >> 1) & 1u, epoch = (data >> 2) & 1u;
      if (arm && disarm) return false;
      if (arm && armed_) return false;
      if (epoch && meas_excludes) return false;
      if (pulse_epoch_ && !epoch) epoch_armed_ = false;
      pulse_epoch_ = epoch;
      if (arm) {
        armed_ = true;
        first_ = true;
        base_ = PpsTimes::make(start_int_, start_frac_);
        step_pending_ = false;
        passed_ = false;
        next_ = start_int_;
        if (arm_discards) eval_.discard = true;
      }
      if (disarm) armed_ = false;
      return true;
    }
    case 0x088:
      start_frac_ = data;
      return true;
    case 0x08C:
      start_int_ = (start_int_ & 0xFFFF00000000ull) | data;
      return true;
    case 0x090:
      start_int_ = (start_int_ & 0xFFFFFFFFull) | (static_cast<uint64_t>(data & 0xFFFFu) << 32);
      return true;
    case 0x094:
      period_frac_held_ = data;
      return true;
    case 0x098: {
      uint32_t value = data & 0x3FFFFFFu;
      if (value < kPeriodMin || value <= width_) return false;
      period_int_ = value;
      period_frac_ = period_frac_held_;
      return true;
    }
    case 0x09C:
      step_frac_held_ = data;
      return true;
    case 0x0A0:
      step_int_ = data & 0x7FFFFFFu;
      step_frac_ = step_frac_held_;
      step_pending_ = true;
      if (in_progress) eval_.step_written = true;
      return true;
    case 0x0A4: {
      uint32_t value = data & 0x3FFFFFFu;
      if (value == 0 || value >= period_int_) return false;
      width_ = value;
      return true;
    }
    case 0x0C8:
      irq_ &= ~(data & 7u);
      return true;
    case 0x0CC:
      irq_en_ = data & 7u;
      return true;
    default:
      return false;  // read-only or undefined
  }
}

bool PpsModel::read(uint32_t offset, uint32_t* data) {
  uint32_t v = 0;
  switch (offset) {
    case 0x080: v = pulse_epoch_ ? 4u : 0u; break;
    case 0x084:
      v = (armed_ ? 1u : 0u) | (flight_.empty() ? 0u : 2u) | (step_pending_ ? 4u : 0u) | (queue_used() << 4);
      break;
    case 0x088: v = start_frac_; break;
    case 0x08C: v = static_cast<uint32_t>(start_int_); break;
    case 0x090: v = static_cast<uint32_t>(start_int_ >> 32) & 0xFFFFu; break;
    case 0x094: v = period_frac_; break;
    case 0x098: v = period_int_; break;
    case 0x09C: v = step_frac_; break;
    case 0x0A0: v = step_int_; break;
    case 0x0A4: v = width_; break;
    case 0x0A8:
      v = static_cast<uint32_t>(next_);
      high_latch_ = static_cast<uint32_t>(next_ >> 32) & 0xFFFFu;
      break;
    case 0x0AC: v = high_latch_; break;
    case 0x0B0:
      v = static_cast<uint32_t>(mark_index_);
      high_latch_ = static_cast<uint32_t>(mark_index_ >> 32) & 0xFFFFu;
      break;
    case 0x0B4: v = high_latch_; break;
    case 0x0B8: v = pulses_; break;
    case 0x0BC: v = misses_; break;
    case 0x0C0: v = marks_; break;
    case 0x0C4: v = overruns_; break;
    case 0x0C8: v = irq_; break;
    case 0x0CC: v = irq_en_; break;
    default: return false;
  }
  if (data) *data = v;
  return true;
}

// the first cycle of a band_rst[0] assertion disarms; every cycle of it ends a pulse in
// flight, discards an evaluation, forgets the last handed pulse and cancels a pulse epoch
void PpsModel::band_reset_cycle(uint64_t cycle) {
  bool first = !(band_rst_prev_ && started_ && last_cycle_ + 1 == cycle);
  if (first && armed_) {
    armed_ = false;
    irq_ |= kIrqTimeErr;
  }
  while (!flight_.empty()) {
    const Flight& f = flight_.front();
    make(pulse_record(kKindMissed, kReasonTimeline, f.seq, f.t, f.period_int, f.period_frac, f.width));
    misses_++;
    flight_.pop_front();
  }
  if (eval_.active && cycle <= eval_.start + kEvaluationCycles) eval_.discard = true;
  last_known_ = false;
  epoch_armed_ = false;
}

// the evaluation's outcome, at the end of cycle d+7
void PpsModel::outcome() {
  Evaluation e = eval_;
  eval_ = Evaluation();
  if (e.discard) return;
  uint64_t t_int = PpsTimes::integer(e.t);
  next_ = t_int;
  int64_t d = PpsTimes::difference(t_int, e.sample);
  if (d > kLead) {
    passed_ = false;
    return;
  }
  bool frozen = d == kLead;
  if (!frozen && passed_) {
    armed_ = false;
    irq_ |= kIrqTimeErr;
    return;
  }
  if (queue_used() >= kQueueEntries) {
    armed_ = false;
    irq_ |= kIrqTimeErr;
    return;
  }
  if (frozen) {
    bool spacing = false;
    if (last_known_) {
      int64_t beyond = PpsTimes::difference(t_int, last_index_);
      spacing = beyond < kSpacing || beyond <= static_cast<int64_t>(last_width_);
    }
    if (spacing) {
      make(pulse_record(kKindMissed, kReasonSpacing, seq_, e.t, e.period_int, e.period_frac, 0));
      misses_++;
    } else {
      flight_.push_back({seq_, e.t, e.period_int, e.period_frac, e.width});
      last_known_ = true;
      last_index_ = t_int;
      last_width_ = e.width;
      out_.handed = true;
      out_.hand_index = t_int;
      out_.hand_width = e.width;
      if (pulse_epoch_) {
        epoch_armed_ = true;
        epoch_index_ = t_int;
      }
    }
    passed_ = false;
  } else {
    make(pulse_record(kKindMissed, kReasonPassed, seq_, e.t, e.period_int, e.period_frac, 0));
    misses_++;
    passed_ = true;
  }
  base_ = e.t;
  first_ = false;
  if (e.added_step && !e.step_written) step_pending_ = false;
  seq_++;
}

uint64_t PpsModel::due() const {
  PpsTime t = base_;
  if (!first_) t = (t + PpsTimes::period(period_int_, period_frac_)) & PpsTimes::mask();
  if (step_pending_) t = (t + PpsTimes::step(step_int_, step_frac_)) & PpsTimes::mask();
  return PpsTimes::integer(t);
}

PpsModel::Outcome PpsModel::step(const Cycle& c) {
  if (started_ && c.cycle <= last_cycle_) {
    std::fprintf(stderr, "ERROR: pps model: cycle %llu after cycle %llu\n", static_cast<unsigned long long>(c.cycle),
                 static_cast<unsigned long long>(last_cycle_));
    std::abort();
  }
  out_ = Outcome();

  // an outcome due in a cycle without a call
  if (eval_.active && eval_.start + kEvaluationCycles < c.cycle) outcome();

  if (c.write) out_.write_error = !write(c.cycle, c.offset, c.data, c.meas_excludes);
  out_.irq_level = irq();
  if (c.read) out_.read_known = read(c.read_offset, &out_.read_data);

  bool commit = eval_.active && eval_.start + kEvaluationCycles == c.cycle;
  if (commit && c.next_write && c.next_offset == 0x080 && (c.next_data & 3u) == 1u && !armed_) eval_.discard = true;
  if (c.band_rst) band_reset_cycle(c.cycle);

  if (c.report) {
    if (!flight_.empty()) {
      const Flight& f = flight_.front();
      if (c.late) {
        make(pulse_record(kKindMissed, kReasonLate, f.seq, f.t, f.period_int, f.period_frac, f.width));
        misses_++;
      } else {
        make(pulse_record(kKindFired, 0, f.seq, f.t, f.period_int, f.period_frac, f.width));
        pulses_++;
        irq_ |= kIrqPulse;
      }
      flight_.pop_front();
    } else if (!c.band_rst) {
      out_.report_error = true;
    }
  }

  if (commit) outcome();

  // a sample starts an evaluation when the schedule is armed and none is in progress
  bool start = c.sample && !c.band_rst && armed_ && !eval_.active;
  if (c.sample && !c.band_rst && epoch_armed_ && (c.index & kMask48) == epoch_index_) {
    epoch_armed_ = false;
    out_.epoch = true;
  }

  if (start) {
    Evaluation e;
    e.active = true;
    e.start = c.cycle;
    e.sample = c.index & kMask48;
    PpsTime t = base_;
    if (!first_) t = (t + PpsTimes::period(period_int_, period_frac_)) & PpsTimes::mask();
    if (step_pending_) {
      t = (t + PpsTimes::step(step_int_, step_frac_)) & PpsTimes::mask();
      e.added_step = true;
    }
    e.t = t;
    e.period_int = period_int_;
    e.period_frac = period_frac_;
    e.width = width_;
    eval_ = e;
  }

  if (c.mark) {
    marks_++;
    mark_index_ = c.mark_index & kMask48;
    irq_ |= kIrqMark;
    if (queue_used() < kQueueEntries) make(mark_record(marks_, mark_index_));
    else overruns_++;
  }
  if (c.fe_overrun) overruns_++;

  if (c.take) {
    if (queue_.empty()) {
      out_.take_error = true;
    } else {
      out_.record_taken = true;
      out_.taken = queue_.front();
      queue_.pop_front();
    }
  }

  band_rst_prev_ = c.band_rst;
  last_cycle_ = c.cycle;
  started_ = true;
  return out_;
}

}  // namespace kgm
