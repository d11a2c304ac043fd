#include "kg_top_util.h"

namespace {

constexpr uint32_t kRingBase = 0x00600000;

struct IrqTrace {
  std::vector<std::pair<uint64_t, bool>> edges;
  bool level = false;
};

kgm::Job invalid_job(unsigned tag) { return kgm::Job::make(tag & 0xFF, 0, 0, 0, 0, 1, 0, 100, 0); }

// pushes an invalid job and returns the write-response handshake of its record
uint64_t result_event(kg::Bench& bench, unsigned tag) {
  size_t before = bench.mem.b_handshakes.size();
  kgt::push_job(bench, invalid_job(tag));
  bench.run_until([&] { return bench.mem.b_handshakes.size() > before; }, 5000, "the record's write response");
  return bench.mem.b_handshakes.size() > before ? bench.mem.b_handshakes[before] : 0;
}

// the first edge of the interrupt output to the given level at or after a cycle, or 0
uint64_t edge_after(const IrqTrace& trace, uint64_t from, bool level) {
  for (const auto& edge : trace.edges)
    if (edge.first >= from && edge.second == level) return edge.first;
  return 0;
}

}  // namespace

// IRQ_STATUS set by events, masked by IRQ_ENABLE and cleared by writes of one, with the
// interrupt output one register behind. The RESULT bit is set one fixed delay after each
// record's write response, and a write of one clears it one fixed delay after its own
// response, so a sweep of the write's cycle across the event's finds the cycle in which they
// meet, where the bit must stay set.
KG_TEST(host_irq) {
  bench.power_on();
  bench.mem.set_latency(1, 1);
  bench.mem.set_backpressure(1.0);
  kgt::setup_ring(bench, KG_RING_RESULT, kRingBase, 8, true);
  IrqTrace trace;
  bench.core_monitors.push_back([&] {
    bool level = bench.top->irq;
    if (level != trace.level) trace.edges.push_back({bench.cycle(), level});
    trace.level = level;
  });
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);
  unsigned tag = 1;

  // masked: the status is set and the output stays low
  result_event(bench, tag++);
  bench.run(50);
  uint32_t irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect(irq & KG_IRQ_RESULT, "RESULT set by a visible record: IRQ_STATUS 0x%08x", irq);
  bench.checks.expect(!bench.top->irq && trace.edges.empty(), "irq output with IRQ_ENABLE 0");

  // enabled, then masked again: the output follows one register behind
  int enable = bench.lite.push_write(KG_IRQ_ENABLE, KG_IRQ_RESULT);
  bench.wait_op(enable);
  bench.run(20);
  uint64_t rise = edge_after(trace, 0, true);
  bench.checks.expect(rise != 0 && bench.top->irq, "irq output rises after IRQ_ENABLE.RESULT is written");
  int mask = bench.lite.push_write(KG_IRQ_ENABLE, 0);
  bench.wait_op(mask);
  bench.run(20);
  uint64_t fall = edge_after(trace, rise, false);
  bench.checks.expect(fall != 0 && !bench.top->irq, "irq output falls when RESULT is masked, IRQ_STATUS 0x%08x",
                      bench.read(KG_IRQ_STATUS));
  if (rise && fall) {
    uint64_t on = rise - bench.lite.ops[enable].response_cycle, off = fall - bench.lite.ops[mask].response_cycle;
    bench.checks.expect(on == off, "IRQ_ENABLE acts on the output %llu cycles after one write's response and %llu after "
                        "the other's", static_cast<unsigned long long>(on), static_cast<unsigned long long>(off));
  }
  kgt::write_ok(bench, KG_IRQ_ENABLE, KG_IRQ_RESULT, "IRQ_ENABLE");

  // writes of zero, or of one to other bits, leave it set
  kgt::write_ok(bench, KG_IRQ_STATUS, 0, "IRQ_STATUS zero");
  kgt::write_ok(bench, KG_IRQ_STATUS, ~KG_IRQ_RESULT, "IRQ_STATUS other bits");
  irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect(irq == KG_IRQ_RESULT && bench.top->irq, "IRQ_STATUS 0x%08x after writes to other bits", irq);

  // calibration: the clear's delay from its write response and the event's from its B handshake
  bench.run(50);
  int clear = bench.lite.push_write(KG_IRQ_STATUS, KG_IRQ_RESULT);
  bench.wait_op(clear);
  bench.run(50);
  fall = edge_after(trace, bench.lite.ops[clear].push_cycle, false);
  bench.checks.expect(fall != 0 && !bench.top->irq, "irq output falls after RESULT is cleared");
  int64_t clear_delay = static_cast<int64_t>(fall) - static_cast<int64_t>(bench.lite.ops[clear].response_cycle);
  uint64_t handshake = result_event(bench, tag++);
  bench.run(50);
  rise = edge_after(trace, handshake, true);
  bench.checks.expect(rise != 0 && bench.top->irq, "irq output rises after a record");
  int64_t event_delay = static_cast<int64_t>(rise) - static_cast<int64_t>(handshake);
  bench.checks.expect(event_delay >= 2, "RESULT reaches the output %lld cycles after the write response handshake, "
                      "expected at least 2 (the response is registered before use and irq is a register)",
                      static_cast<long long>(event_delay));

  // sweep: the bit is set, a record's event and a clear land at every offset
  unsigned met = 0, before = 0, after = 0;
  for (int delay = 0; delay < 90; delay++) {
    if (!bench.top->irq) {
      result_event(bench, tag++);
      bench.run(30);
    }
    size_t b_before = bench.mem.b_handshakes.size();
    uint64_t start = bench.cycle();
    for (unsigned w = 0; w < 8; w++)
      kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_JOB(w), invalid_job(tag).word[w], "job staging");
    int push = bench.lite.push_write(KG_ACQ_BASE + KG_ACQ_JOB_PUSH, 1);
    tag++;
    bench.run(delay);
    int write = bench.lite.push_write(KG_IRQ_STATUS, KG_IRQ_RESULT);
    bench.wait_op(push);
    bench.wait_op(write);
    bench.run_until([&] { return bench.mem.b_handshakes.size() > b_before; }, 5000, "the record's write response");
    bench.run(60);
    if (bench.mem.b_handshakes.size() <= b_before) break;

    int64_t event = static_cast<int64_t>(bench.mem.b_handshakes[b_before]) + event_delay;
    int64_t cleared = static_cast<int64_t>(bench.lite.ops[write].response_cycle) + clear_delay;
    uint64_t seen_fall = edge_after(trace, start, false);
    uint64_t seen_rise = seen_fall ? edge_after(trace, seen_fall, true) : 0;
    bool level = bench.top->irq;
    if (cleared == event) {
      met++;
      bench.checks.expect(!seen_fall && level,
                          "a clear meeting a RESULT event (delay %d): the bit must stay set, irq fell @%llu and ends %d",
                          delay, static_cast<unsigned long long>(seen_fall), level);
    } else if (cleared < event) {
      before++;
      bench.checks.expect(static_cast<int64_t>(seen_fall) == cleared && static_cast<int64_t>(seen_rise) == event && level,
                          "clear @%lld before the event @%lld: irq fell @%llu, rose @%llu, ends %d", static_cast<long long>(cleared),
                          static_cast<long long>(event), static_cast<unsigned long long>(seen_fall),
                          static_cast<unsigned long long>(seen_rise), level);
    } else {
      after++;
      bench.checks.expect(static_cast<int64_t>(seen_fall) == cleared && !seen_rise && !level,
                          "clear @%lld after the event @%lld: irq fell @%llu, rose @%llu, ends %d", static_cast<long long>(cleared),
                          static_cast<long long>(event), static_cast<unsigned long long>(seen_fall),
                          static_cast<unsigned long long>(seen_rise), level);
    }
  }
  bench.checks.expect(met > 0 && before > 0 && after > 0,
                      "the sweep put the clear before the event %u times, in its cycle %u times, after it %u times",
                      before, met, after);
  bench.core_monitors.pop_back();
  std::printf("host_irq: clear acts %lld cycles after its response, RESULT %lld cycles after the B handshake; "
              "%u before, %u met, %u after\n",
              static_cast<long long>(clear_delay), static_cast<long long>(event_delay), before, met, after);
}
