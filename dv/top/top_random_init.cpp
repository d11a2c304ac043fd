#include "kg_top_util.h"

// the bench starts every run from the random state its seed gives; this test checks what reset must set
KG_TEST(random_init) {
  bench.power_on();
  kgt::check_reset_values(bench, "random start");
  kgt::expect_read(bench, KG_ACQ_BASE + KG_ACQ_JOBS_IN, 0, "JOBS_IN");
  bench.checks.expect(!bench.top->irq && !bench.top->epoch_pulse, "irq and epoch_pulse low after reset");
  for (int b = 0; b < kg::kBands; b++)
    bench.checks.expect(bench.fe[b].gain == 32 || bench.fe[b].gain_log.empty(), "band %d gain word %u after power-on", b,
                        bench.fe[b].gain);

  // one record through the result ring
  kgt::setup_ring(bench, KG_RING_RESULT, 0x00500000, 1, true);
  kgm::Job job = kgm::Job::make(0x33, 0, 0, 0, 0, 1, 0, 100, 0);
  bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "job push");
  bench.run_until([&] { return bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX) == 1; }, 20000, "one result");
  kgt::expect_record(bench, kgt::read_record(bench, 0x00500000), kgm::early_result(job, KG_RES_BAD_JOB),
                     kgm::early_result_mask(), "result after random start");
}
