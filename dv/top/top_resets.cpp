#include "kg_top_util.h"

namespace {

// sample codes from -7 to +6, so that no sample saturates
std::vector<uint8_t> quiet_samples(kg::Random& random, size_t count) {
  std::vector<uint8_t> samples(count);
  for (uint8_t& s : samples) {
    unsigned i = static_cast<unsigned>(random.range(-7, 6)) & 0xF;
    unsigned q = static_cast<unsigned>(random.range(-7, 6)) & 0xF;
    s = static_cast<uint8_t>(i | (q << 4));
  }
  return samples;
}

void start_traffic(kg::Bench& bench) {
  std::vector<uint8_t> samples = quiet_samples(bench.random, 50000);
  for (int b = 0; b < kg::kBands; b++) {
    if (b == 1) bench.set_fe_clock(b, 2 * kg::kSampleRate, 16);
    bench.fe_start(b, samples);
  }
}

// invalid jobs finish at once and keep the result ring busy
void push_invalid_jobs(kg::Bench& bench, unsigned first_tag, unsigned count) {
  for (unsigned i = 0; i < count; i++) {
    kgm::Job job = kgm::Job::make(first_tag + i, 0, 0, 0, 0, 1, 0, 100, 0);
    bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "job push answered OKAY");
  }
}

uint64_t fe_count(kg::Bench& bench, int band) {
  uint32_t lo = bench.read(KG_FE_BASE(band) + KG_FE_COUNT_LO);
  uint32_t hi = bench.read(KG_FE_BASE(band) + KG_FE_COUNT_HI);
  return (static_cast<uint64_t>(hi & 0xFFFF) << 32) | lo;
}

void front_end_reset(kg::Bench& bench, int band) {
  uint32_t timeline = bench.read(KG_FE_BASE(band) + KG_FE_TIMELINE);
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);
  unsigned gain = bench.fe[band].gain;
  size_t gain_changes = bench.fe[band].gain_log.size();

  bench.fe[band].valid_in_reset = true;
  bench.run(bench.random.range(100, 3000));
  bench.fe_reset(band, true);
  bench.run(50);
  uint32_t during = bench.read(KG_FE_BASE(band) + KG_FE_TIMELINE);
  bench.checks.expect(during == ((((timeline & 0xFF) + 1) & 0xFF) | 0x100),
                      "band %d TIMELINE in reset: expected generation +1 and band_rst, before 0x%03x, seen 0x%03x", band,
                      timeline, during);
  kgt::expect_read(bench, KG_ID, KG_ID_VALUE, "ID during a front-end reset");
  bench.run(bench.random.range(10, 400));

  // A read of the sample count is driven after one core edge and fe_rst_n rises before the
  // next, so the read is valid in the first core cycle that sees the release. The count is
  // held at zero while band_rst is asserted, and the port takes no sample before its third
  // fe_clk edge after the release, so the read must return zero.
  int probe = bench.lite.push_read(KG_FE_BASE(band) + KG_FE_COUNT_LO);
  bench.run(1);
  bench.checks.expect(bench.top->s_axil_arvalid, "band %d: the count read is not valid at the release", band);
  bench.fe_reset(band, false);
  uint64_t release = bench.cycle();
  if (bench.wait_op(probe, 64)) {
    kg::LiteOp op = bench.lite.ops[probe];
    uint64_t taken = bench.fe[band].delivered;
    bench.checks.expect(op.resp == kg::RESP_OKAY && op.rdata == 0,
                        "band %d COUNT_LO read in the first cycle after its reset: resp %u, 0x%08x, expected 0", band,
                        op.resp, op.rdata);
    bench.checks.expect(taken == 0, "band %d: the port took %llu samples before the read was answered", band,
                        static_cast<unsigned long long>(taken));
    std::printf("band %d: count read taken %llu and answered %llu cycles after the release\n", band,
                static_cast<unsigned long long>(op.accept_cycle - release),
                static_cast<unsigned long long>(op.done_cycle - release));
  }

  // samples are offered from the first front-end edge after the release
  bench.run(30000);
  bench.fe[band].enabled = false;
  bench.run(400);
  uint64_t seen = fe_count(bench, band);
  bench.checks.expect(seen == bench.fe[band].delivered,
                      "band %d sample count after its reset: expected %llu, seen %llu", band,
                      static_cast<unsigned long long>(bench.fe[band].delivered), static_cast<unsigned long long>(seen));
  kgt::expect_read(bench, KG_FE_BASE(band) + KG_FE_TIMELINE, ((timeline & 0xFF) + 1) & 0xFF, "TIMELINE after release");
  kgt::expect_read(bench, KG_FE_BASE(band) + KG_FE_DROPS, 0, "FE DROPS");
  uint32_t irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect(irq & KG_IRQ_FE(band, KG_FE_EVT_BREAK), "band %d BREAK event not in IRQ_STATUS 0x%08x", band, irq);
  for (int other = 0; other < kg::kBands; other++)
    if (other != band)
      bench.checks.expect(!(irq & KG_IRQ_FE(other, KG_FE_EVT_BREAK)), "band %d BREAK set by band %d's reset", other,
                          band);
  bench.checks.expect(bench.fe[band].gain_log.size() == gain_changes && bench.fe[band].gain == gain,
                      "band %d gain word changed across its reset (%u to %u)", band, gain, bench.fe[band].gain);
  bench.fe[band].enabled = true;
}

// monitor settings away from their reset values, so that a read of the reset value shows a reset
void set_monitor_registers(kg::Bench& bench) {
  kgt::write_ok(bench, KG_TRK_BASE + kgm::mon::kCtrl, kgm::mon::ctrl(false, 6, 3, 4, 9), "MON_CTRL");
  kgt::write_ok(bench, KG_TRK_BASE + kgm::mon::kNoise0, 0x01234567, "MON_NOISE0");
  kgt::write_ok(bench, KG_TRK_BASE + kgm::mon::kTol1, 0x00110022, "MON_TOL1");
  kgt::write_ok(bench, KG_TRK_BASE + kgm::mon::kSel, 5, "MON_SEL");
  kgt::write_ok(bench, KG_TRK_BASE + kgm::mon::kDistortEnLo, 0xFFFFFFFF, "MON_DISTORT_EN_LO");
  kgt::write_ok(bench, KG_HOST_BASE + kgm::mon::kIrqLevelEn, 1, "IRQ_LEVEL_EN");
}

// every monitor register and IRQ_LEVEL at its reset value
void expect_monitor_reset(kg::Bench& bench, const char* when) {
  const kgm::Build build = kgt::build();
  for (const kgm::RegisterRule& rule : kgm::monitor_writable(build)) {
    if (rule.addr == KG_HOST_BASE + kgm::mon::kIrqLevelEn) continue;
    kgt::expect_read(bench, rule.addr, rule.reset, when);
  }
  for (const kgm::RegisterReset& reg : kgm::monitor_read_only(build)) kgt::expect_read(bench, reg.addr, reg.value, when);
}

}  // namespace

KG_TEST(resets) {
  bench.power_on();
  start_traffic(bench);
  bench.mem.set_latency(2, 40);
  bench.mem.set_backpressure(0.6);
  kgt::setup_ring(bench, KG_RING_RESULT, 0x00100000, 4, true);

  // each front-end reset alone, with register and record traffic running
  for (int band = 0; band < kg::kBands; band++) {
    push_invalid_jobs(bench, 0x10 + 4 * band, 4);
    front_end_reset(bench, band);
  }

  // core reset with the memory reset alongside, in the middle of record writes
  kgt::write_ok(bench, KG_FE_BASE(0) + KG_FE_AGC_MANUAL, 40, "AGC_MANUAL");
  bench.run(2000);
  bench.checks.expect(bench.fe[0].gain == 40, "fe_gain of band 0 follows AGC_MANUAL 40, seen %u", bench.fe[0].gain);
  push_invalid_jobs(bench, 0x40, 6);
  bench.run_until([&] { return !bench.mem.writes.empty() && !bench.mem.idle(); }, 20000, "a record in flight");
  size_t gain_changes = bench.fe[0].gain_log.size();
  bench.core_reset(true);
  bench.run(bench.random.range(5, 60));
  bench.checks.expect(bench.fe[0].gain_log.size() == gain_changes && bench.fe[0].gain == 40,
                      "gain word held through the core reset: seen %u", bench.fe[0].gain);
  int first = bench.lite.push_read(KG_ID);
  bench.core_reset(false);
  if (bench.wait_op(first, 64))
    bench.checks.expect(bench.lite.ops[first].resp == kg::RESP_OKAY && bench.lite.ops[first].rdata == KG_ID_VALUE,
                        "read in the first cycle after the core reset: resp %u data 0x%08x",
                        bench.lite.ops[first].resp, bench.lite.ops[first].rdata);
  kgt::check_reset_values(bench, "after core reset", true);
  bench.run(2000);
  bench.checks.expect(bench.fe[0].gain == 32, "gain word returns to 32 after the core reset, seen %u", bench.fe[0].gain);
  bench.checks.expect(bench.mem.idle(), "memory idle after the core reset");

  // a tracking-window read waiting at the core reset's release reads the reset value of
  // MON_CTRL, and every monitor register and IRQ_LEVEL_EN are back at reset
  set_monitor_registers(bench);
  bench.core_reset(true);
  bench.run(bench.random.range(5, 60));
  int monitor_first = bench.lite.push_read(KG_TRK_BASE + kgm::mon::kCtrl);
  bench.core_reset(false);
  bench.run(1);
  bench.checks.expect(bench.top->s_axil_arvalid, "the MON_CTRL read waiting at the release is not valid in the first cycle");
  if (bench.wait_op(monitor_first, 64))
    bench.checks.expect(bench.lite.ops[monitor_first].resp == kg::RESP_OKAY &&
                            bench.lite.ops[monitor_first].rdata == kgm::mon::kCtrlReset,
                        "MON_CTRL read in the first cycle after the core reset: resp %u data 0x%08x, expected 0x%08x",
                        bench.lite.ops[monitor_first].resp, bench.lite.ops[monitor_first].rdata, kgm::mon::kCtrlReset);
  expect_monitor_reset(bench, "monitor register after the core reset");
  kgt::expect_read(bench, KG_HOST_BASE + kgm::mon::kIrqLevelEn, 0, "IRQ_LEVEL_EN after the core reset");

  // soft reset while records are written
  kgt::setup_ring(bench, KG_RING_RESULT, 0x00200000, 4, true);
  kgt::write_ok(bench, KG_IRQ_ENABLE, KG_IRQ_SOFT_RESET_DONE, "IRQ_ENABLE");
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_HO_LEAD, 7, "HO_LEAD");
  bench.mem.set_latency(30, 80);
  push_invalid_jobs(bench, 0x80, 8);
  bench.run_until([&] { return !bench.mem.idle(); }, 20000, "a record in flight");
  size_t writes_before = bench.mem.writes.size();
  kgt::write_ok(bench, KG_CTRL, KG_CTRL_SOFT_RST, "CTRL.SOFT_RST");
  uint32_t status = bench.read(KG_STATUS);
  bench.checks.expect(status & KG_STATUS_SOFT_RST_BUSY, "SOFT_RST_BUSY right after the write, STATUS 0x%08x", status);
  kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_ADDR, 0x00200000, "ring BASE during soft reset");
  int polls = 0;
  while ((bench.read(KG_STATUS) & KG_STATUS_SOFT_RST_BUSY) && polls++ < 2000) {
  }
  bench.checks.expect(polls < 2000, "soft reset finished");
  int after = bench.lite.push_read(KG_ACQ_BASE + KG_ACQ_HO_LEAD);
  bench.wait_op(after);
  bench.checks.expect(bench.lite.ops[after].resp == kg::RESP_OKAY && bench.lite.ops[after].rdata == 2,
                      "unit register right after the soft reset: resp %u data %u (reset value 2)",
                      bench.lite.ops[after].resp, bench.lite.ops[after].rdata);
  uint32_t irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect(irq & KG_IRQ_SOFT_RESET_DONE, "SOFT_RESET_DONE set, IRQ_STATUS 0x%08x", irq);
  bench.checks.expect(bench.top->irq, "irq output with SOFT_RESET_DONE enabled");
  kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_SIZE, 4, "ring SIZE kept by the soft reset");
  kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_CTRL, KG_RING_CTRL_ENABLE, "ring CTRL kept by the soft reset");
  kgt::expect_read(bench, KG_IRQ_ENABLE, KG_IRQ_SOFT_RESET_DONE, "IRQ_ENABLE kept by the soft reset");

  // records written around the soft reset are whole results of pushed jobs, in order, each once
  bench.run(20000);
  uint32_t wr_index = bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX);
  std::vector<const kg::WriteRecord*> writes = kgt::ring_writes(bench, 0x00200000, 4);
  bench.checks.expect(writes.size() == wr_index, "records written %zu, WR_INDEX %u", writes.size(), wr_index);
  unsigned last_tag = 0x7F;
  for (size_t i = 0; i < writes.size(); i++) {
    const kg::WriteRecord* write = writes[i];
    bench.checks.expect(write->addr == 0x00200000 + 64 * i && write->data.size() == 64 && write->resp == kg::RESP_OKAY,
                        "record %zu at 0x%llx", i, static_cast<unsigned long long>(write->addr));
    kgm::Record record = kgt::read_record(bench, 0x00200000 + 64 * i);
    unsigned tag = (record[0] >> 8) & 0xFF;
    bench.checks.expect(tag > last_tag && tag < 0x88, "record %zu tag 0x%02x after 0x%02x", i, tag, last_tag);
    last_tag = tag;
    kgm::Job job = kgm::Job::make(tag, 0, 0, 0, 0, 1, 0, 100, 0);
    kgt::expect_record(bench, record, kgm::early_result(job, KG_RES_BAD_JOB), kgm::early_result_mask(),
                       "result around soft reset");
  }
  bench.checks.expect(bench.mem.writes.size() >= writes_before, "record writes kept");

  // MON_CTRL read back to back through a soft reset: the old value until the tracking unit is
  // held, SLVERR while it is held, and the reset value from the first answer after it
  set_monitor_registers(bench);
  const uint32_t monitor_set = kgm::mon::ctrl(false, 6, 3, 4, 9);
  kgt::write_ok(bench, KG_CTRL, KG_CTRL_SOFT_RST, "CTRL.SOFT_RST");
  unsigned held = 0, before = 0, reads = 0;
  bool released = false;
  while (!released && reads++ < 4000) {
    uint8_t resp = 0;
    uint32_t value = bench.read(KG_TRK_BASE + kgm::mon::kCtrl, &resp);
    if (resp == kg::RESP_SLVERR) {
      held++;
      continue;
    }
    if (held == 0 && resp == kg::RESP_OKAY && value == monitor_set) {
      before++;
      continue;
    }
    released = true;
    bench.checks.expect(held > 0 && resp == kg::RESP_OKAY && value == kgm::mon::kCtrlReset,
                        "first MON_CTRL answer after the soft reset (%u old answers, %u SLVERR): resp %u 0x%08x, expected 0x%08x",
                        before, held, resp, value, kgm::mon::kCtrlReset);
  }
  bench.checks.expect(released, "MON_CTRL answered %u times through the soft reset without its reset value", reads);
  std::printf("soft reset: MON_CTRL read %u times before the hold, %u times with SLVERR\n", before, held);
  int polls_after = 0;
  while ((bench.read(KG_STATUS) & KG_STATUS_SOFT_RST_BUSY) && polls_after++ < 2000) {
  }
  expect_monitor_reset(bench, "monitor register after the soft reset");
  kgt::expect_read(bench, KG_HOST_BASE + kgm::mon::kIrqLevelEn, 1, "IRQ_LEVEL_EN kept by the soft reset");
}
