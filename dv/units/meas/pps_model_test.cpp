// Directed checks of the time-transfer model, with expected values worked out by hand from
// the measurement section of the interface specification.
#include <cstdarg>
#include <cstdio>

#include "kg_model_pps.h"

namespace {

int g_passed = 0, g_failed = 0;

void expect(bool ok, const char* format, ...) {
  if (ok) {
    g_passed++;
    return;
  }
  g_failed++;
  va_list args;
  va_start(args, format);
  std::printf("FAIL: ");
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

typedef kgm::PpsModel Model;

// band 0 delivers one sample every 11 cycles from sample first on
struct Run {
  Model model;
  uint64_t cycle = 100;
  uint64_t index = 0;
  std::vector<Model::Record> records;
  std::vector<uint64_t> handed;

  Model::Outcome call(Model::Cycle c) {
    c.cycle = ++cycle;
    Model::Outcome o = model.step(c);
    for (const Model::Record& r : model.take_made()) records.push_back(r);
    if (o.handed) handed.push_back(o.hand_index);
    return o;
  }
  bool write(uint32_t offset, uint32_t data) {
    Model::Cycle c;
    c.write = true;
    c.offset = offset;
    c.data = data;
    return !call(c).write_error;
  }
  void samples(uint64_t count) {
    for (uint64_t n = 0; n < count; n++) {
      Model::Cycle c;
      c.sample = true;
      c.index = index++;
      call(c);
      cycle += 10;
    }
  }
  void until(uint64_t last) {
    if (last >= index) samples(last + 1 - index);
  }
  void report(bool late) {
    Model::Cycle c;
    c.report = true;
    c.late = late;
    call(c);
  }
  uint32_t reg(uint32_t offset) {
    call(Model::Cycle());
    uint32_t v = 0;
    model.read(offset, &v);
    return v;
  }
};

void check_record(const Model::Record& r, uint32_t w0, uint32_t seq, uint64_t index, uint32_t frac, uint32_t pint,
                  uint32_t pfrac, uint32_t width, const char* what) {
  bool ok = r.size() == 16 && r[0] == w0 && r[1] == seq && r[2] == static_cast<uint32_t>(index) &&
            r[3] == static_cast<uint32_t>(index >> 32) && r[4] == frac && r[5] == pfrac && r[6] == pint &&
            r[7] == width;
  for (unsigned w = 8; ok && w < 16; w++) ok = r[w] == 0;
  expect(ok, "%s: record %08x %08x %08x %08x %08x %08x %08x %08x", what, r[0], r[1], r[2], r[3], r[4], r[5], r[6],
         r[7]);
}

void case_freeze_and_fire() {
  Run run;
  expect(!run.write(0x098, 9000), "period 9000 refused with the reset width");
  expect(run.write(0x0A4, 100), "width 100 accepted");
  expect(run.write(0x098, 9000), "period 9000 accepted");
  expect(!run.write(0x098, 8191), "period 8191 refused");
  expect(!run.write(0x0A4, 9000), "width equal to the period refused");
  expect(run.write(0x094, 0x40000000u) && run.write(0x098, 9000), "period 9000.25");
  expect(run.write(0x088, 0x80000000u) && run.write(0x08C, 10000), "start 10000.5");
  expect(run.write(0x080, 1), "arm");
  expect(!run.write(0x080, 1), "arm while armed refused");
  expect(run.reg(0x0A8) == 10000, "NEXT is START at the arm");
  // freeze at sample 10000 - 2048
  run.until(7951);
  expect(run.handed.empty(), "no hand-over before sample 7952");
  run.until(7952);
  run.samples(1);
  expect(run.handed.size() == 1 && run.handed[0] == 10000, "pulse 10000 handed over at the freeze");
  expect(run.reg(0x0A8) == 19000, "NEXT 19000 after the freeze");
  run.report(false);
  expect(run.records.size() == 1, "one record after the report");
  if (run.records.size() == 1)
    check_record(run.records[0], 0x04, 0, 10000, 0x80000000u, 9000, 0x40000000u, 100, "fired pulse 0");
  expect(run.reg(0x0B8) == 1 && run.reg(0x0C8) == 1, "PULSES 1 and PULSE set");
  // 10000.5 + 9000.25 = 19000.75, frozen at 16952
  run.until(16952);
  run.samples(1);
  expect(run.handed.size() == 2 && run.handed[1] == 19000, "pulse 19000 handed over");
  run.report(true);
  if (run.records.size() == 2)
    check_record(run.records[1], 0x04 | 0x10 | 0x400, 1, 19000, 0xC0000000u, 9000, 0x40000000u, 100, "late pulse 1");
  expect(run.reg(0x0BC) == 1, "MISSES 1");
}

void case_passed_and_disarm() {
  Run run;
  run.write(0x0A4, 30);
  run.write(0x098, 9000);
  run.write(0x08C, 100);
  run.samples(5000);
  run.write(0x080, 1);
  // sample 5000: 100 has passed, missed with reason 2; 9100 - 5001 = 4099, not due
  run.samples(2);
  expect(run.records.size() == 1, "one passed record");
  if (!run.records.empty()) check_record(run.records[0], 0x04 | 0x10 | 0x200, 0, 100, 0, 9000, 0, 0, "passed pulse");
  expect(run.model.armed(), "still armed after one passed pulse");
  expect(run.reg(0x0A8) == 9100, "NEXT 9100");
  run.until(9100 - 2048);
  run.samples(1);
  expect(run.handed.size() == 1 && run.handed[0] == 9100, "pulse 9100 handed over, sequence 1");
  run.report(false);
  if (run.records.size() == 2) check_record(run.records[1], 0x04, 1, 9100, 0, 9000, 0, 30, "fired after a passed pulse");
  // start far in the past with a step that keeps the next one passed too
  Run two;
  two.write(0x0A4, 10);
  two.write(0x098, 9000);
  two.samples(40000);
  two.write(0x080, 1);  // START 0: passed, then 9000 passed as well
  two.samples(3);
  expect(two.records.size() == 1, "one record before the disarm");
  expect(!two.model.armed() && (two.reg(0x0C8) & 4), "disarmed with TIME_ERR");
  expect(two.reg(0x0BC) == 1, "MISSES 1");
}

void case_spacing_and_step() {
  Run run;
  run.write(0x0A4, 50);
  run.write(0x098, 10000);
  run.write(0x08C, 4000);
  run.write(0x080, 1);
  run.until(4000 - 2048);
  run.samples(1);
  expect(run.handed.size() == 1, "first pulse handed");
  run.report(false);
  // a step of -5000: 9000 beyond 4000 is 5000 < 8192, missed with reason 1, and the schedule
  // goes on from 9000
  run.write(0x09C, 0);
  run.write(0x0A0, 0x7FFFFFFu & static_cast<uint32_t>(-5000));
  expect(run.reg(0x084) & 4, "STEP_PENDING");
  run.until(9000 - 2048);
  run.samples(1);
  expect(run.records.size() == 2, "spacing record");
  if (run.records.size() == 2) check_record(run.records[1], 0x04 | 0x10 | 0x100, 1, 9000, 0, 10000, 0, 0, "spacing");
  expect(!(run.reg(0x084) & 4), "step consumed");
  run.until(19000 - 2048);
  run.samples(1);
  expect(run.handed.size() == 2 && run.handed[1] == 19000, "next pulse at 19000");
}

void case_queue_full() {
  Run run;
  run.write(0x0A4, 50);
  run.write(0x098, 9000);
  run.write(0x08C, 3000);
  run.write(0x080, 1);
  for (int k = 0; k < 4; k++) {
    run.until(3000 + 9000 * k - 2048);
    run.samples(1);
    run.report(false);
  }
  expect(run.records.size() == 4 && run.model.queue_used() == 4, "four records wait");
  run.until(3000 + 9000 * 4 - 2048);
  run.samples(1);
  expect(run.handed.size() == 4 && !run.model.armed() && (run.reg(0x0C8) & 4), "full queue disarms at the freeze");
  Model::Cycle mark;
  mark.mark = true;
  mark.mark_index = 12345;
  run.call(mark);
  expect(run.reg(0x0C0) == 1 && run.reg(0x0C4) == 1 && run.reg(0x0B0) == 12345, "a mark with no room is counted");
  Model::Cycle take;
  take.take = true;
  Model::Outcome o = run.call(take);
  expect(o.record_taken && o.taken[1] == 0, "the oldest record is taken first");
  run.call(mark);
  expect(run.records.size() == 5 && run.records[4][1] == 2 && run.records[4][0] == 0x24, "mark record with MARKS 2");
}

}  // namespace

int main() {
  case_freeze_and_fire();
  case_passed_and_disarm();
  case_spacing_and_step();
  case_queue_full();
  std::printf("pps_model_test: %d passed, %d failed\n", g_passed, g_failed);
  return g_failed ? 1 : 0;
}
