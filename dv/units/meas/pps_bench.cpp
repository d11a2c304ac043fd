// DPI access to the time-transfer model for the time-transfer testbench
#include <cstdint>

#include "../../model/kg_model_pps.h"

namespace {

kgm::PpsModel g_model;
kgm::PpsModel::Outcome g_last;

}  // namespace

extern "C" {

void pps_model_reset() {
  g_model.reset();
  g_last = kgm::PpsModel::Outcome();
}

// flags: [0] write, [1] band_rst, [2] sample, [3] report, [4] late, [5] mark, [6] FE overrun,
// [7] take, [8] CTRL.PERIODIC or CTRL.TM_EPOCH set, [9] a write answered in the next cycle
// (next_offset, next_data), [10] a read of read_offset whose value is this cycle's. Result:
// [0] write error, [1] handed over, [2] record taken, [3] take with no record, [4] report with
// nothing in flight, [5] pulse epoch, [6] the enabled PPS_IRQ bits of this cycle
int pps_model_step(long long cycle, int flags, int offset, int data, long long index, long long mark_index,
                   int next_offset, int next_data, int read_offset) {
  kgm::PpsModel::Cycle c;
  c.cycle = static_cast<uint64_t>(cycle);
  c.write = flags & 1;
  c.offset = static_cast<uint32_t>(offset);
  c.data = static_cast<uint32_t>(data);
  c.band_rst = (flags >> 1) & 1;
  c.sample = (flags >> 2) & 1;
  c.index = static_cast<uint64_t>(index);
  c.report = (flags >> 3) & 1;
  c.late = (flags >> 4) & 1;
  c.mark = (flags >> 5) & 1;
  c.mark_index = static_cast<uint64_t>(mark_index);
  c.fe_overrun = (flags >> 6) & 1;
  c.take = (flags >> 7) & 1;
  c.meas_excludes = (flags >> 8) & 1;
  c.next_write = (flags >> 9) & 1;
  c.next_offset = static_cast<uint32_t>(next_offset);
  c.next_data = static_cast<uint32_t>(next_data);
  c.read = (flags >> 10) & 1;
  c.read_offset = static_cast<uint32_t>(read_offset);
  g_last = g_model.step(c);
  g_model.take_made();
  return (g_last.write_error ? 1 : 0) | (g_last.handed ? 2 : 0) | (g_last.record_taken ? 4 : 0) |
         (g_last.take_error ? 8 : 0) | (g_last.report_error ? 16 : 0) | (g_last.epoch ? 32 : 0) |
         (g_last.irq_level ? 64 : 0);
}

int pps_model_read_data() { return g_last.read_known ? static_cast<int>(g_last.read_data) : static_cast<int>(0xDEADBEEFu); }

long long pps_model_hand_index() { return static_cast<long long>(g_last.hand_index); }
int pps_model_hand_width() { return static_cast<int>(g_last.hand_width); }
int pps_model_taken(int word) { return g_last.record_taken ? static_cast<int>(g_last.taken[word & 15]) : 0; }

// 0 armed, 1 queue entries in use, 2 PULSES, 3 MISSES, 4 MARKS, 5 OVERRUNS, 6 in flight,
// 7 PPS_IRQ, 8 evaluation in progress, 9 pulse_irq output
int pps_model_state(int which) {
  switch (which) {
    case 0: return g_model.armed();
    case 1: return static_cast<int>(g_model.queue_used());
    case 2: return static_cast<int>(g_model.pulses());
    case 3: return static_cast<int>(g_model.misses());
    case 4: return static_cast<int>(g_model.marks());
    case 5: return static_cast<int>(g_model.overruns());
    case 6: return g_model.in_flight();
    case 7: return static_cast<int>(g_model.irq_bits());
    case 8: return g_model.evaluating();
    case 9: return g_model.irq();
    default: return -1;
  }
}

// the integer time of the pulse that the next evaluation would form
long long pps_model_due() { return static_cast<long long>(g_model.due()); }

}
