#include "kg_top_util.h"

namespace {

// all resets asserted together, then the front-end resets released lead core cycles before
// the core reset (negative lead: after it)
void reset_in_order(kg::Bench& bench, int lead) {
  bench.core_reset(true);
  for (int b = 0; b < kg::kBands; b++) bench.fe_reset(b, true);
  bench.run(40);
  for (int b = 0; b < kg::kBands; b++) bench.run_fe(b, 8);
  if (lead > 0) {
    for (int b = 0; b < kg::kBands; b++) bench.fe_reset(b, false);
    bench.run(static_cast<uint64_t>(lead));
  }
  if (lead == 0)
    for (int b = 0; b < kg::kBands; b++) bench.fe_reset(b, false);
  bench.core_reset(false);
  if (lead < 0) {
    bench.run(static_cast<uint64_t>(-lead));
    for (int b = 0; b < kg::kBands; b++) bench.fe_reset(b, false);
  }
  bench.run(200);
}

}  // namespace

// The front-end resets released before, with and after the core reset. A front-end reset
// that is asserted when the core reset is released is no timeline break, so every band's
// TIMELINE reads 0, and with the front ends out of reset first no interrupt status is set.
KG_TEST(power_order) {
  const int leads[] = {0, 300, -300};
  for (int lead : leads) {
    reset_in_order(bench, lead);
    for (int b = 0; b < kg::kBands; b++) {
      uint32_t timeline = bench.read(KG_FE_BASE(b) + KG_FE_TIMELINE);
      bench.checks.expect(timeline == 0, "front ends released %d cycles before the core: band %d TIMELINE 0x%03x", lead,
                          b, timeline);
    }
    uint32_t irq = bench.read(KG_IRQ_STATUS);
    std::printf("power_order: front ends released %d cycles before the core, IRQ_STATUS 0x%08x\n", lead, irq);
    if (lead >= 0)
      bench.checks.expect(irq == 0, "front ends released %d cycles before the core: IRQ_STATUS 0x%08x", lead, irq);
  }
}
