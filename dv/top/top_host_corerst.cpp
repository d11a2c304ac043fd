#include <cmath>

#include "kg_top_util.h"

namespace {

constexpr uint32_t kRingBase = 0x00500000;
constexpr uint32_t kGarbageBase = 0x02000000;
constexpr uint32_t kSnapshotBase = 0x03000000;

kgm::Job invalid_job(unsigned tag) { return kgm::Job::make(tag & 0xFF, 0, 0, 0, 0, 1, 0, 100, 0); }

kgm::Job load_job(unsigned tag, uint32_t addr, unsigned words) {
  kgm::Job job = kgm::Job::make(tag, 0, 0, KG_JOB_SRC_LOAD, 5, 2, 3, 500, 0);
  job.word[4] = addr;
  job.word[5] = words;
  return job;
}

// Releases the core reset with a read of ID and a write of IRQ_ENABLE waiting, and checks
// that both are answered as after any reset; with strict, also that both are taken by the
// fifth edge after the release of rst_n, when the host section's three-stage synchronizer has
// released the logic and the ready outputs have risen.
constexpr uint64_t kAcceptEdge = 5;

void release_with_access(kg::Bench& bench, const char* when, bool strict = false) {
  int read = bench.lite.push_read(KG_ID);
  int write = bench.lite.push_write(KG_IRQ_ENABLE, 0x00000041);
  bench.lite.max_outstanding = 2;
  uint64_t release = bench.cycle();
  bench.core_reset(false);
  bench.wait_idle(200);
  bench.lite.max_outstanding = 1;
  const kg::LiteOp& r = bench.lite.ops[read];
  const kg::LiteOp& w = bench.lite.ops[write];
  bench.checks.expect(r.done && r.resp == kg::RESP_OKAY && r.rdata == KG_ID_VALUE,
                      "%s: read in the first cycle after release: resp %u data 0x%08x", when, r.resp, r.rdata);
  bench.checks.expect(w.done && w.resp == kg::RESP_OKAY, "%s: write in the first cycle after release: resp %u", when,
                      w.resp);
  std::printf("%s: read and write taken %llu and %llu cycles after the release\n", when,
              static_cast<unsigned long long>(r.accept_cycle - release),
              static_cast<unsigned long long>(w.accept_cycle - release));
  if (strict)
    bench.checks.expect(r.accept_cycle <= release + kAcceptEdge && w.accept_cycle <= release + kAcceptEdge,
                        "%s: requests accepted %llu and %llu cycles after the release, expected by the fifth edge",
                        when, static_cast<unsigned long long>(r.accept_cycle - release),
                        static_cast<unsigned long long>(w.accept_cycle - release));
  kgt::expect_read(bench, KG_IRQ_ENABLE, 0x41, "IRQ_ENABLE written in the first cycle");
  for (unsigned ring = 0; ring < 3; ring++) {
    kgt::expect_read(bench, KG_RING_BASE(ring) + KG_RING_ADDR, 0, "ring BASE after the core reset");
    kgt::expect_read(bench, KG_RING_BASE(ring) + KG_RING_WR_INDEX, 0, "ring WR_INDEX after the core reset");
    kgt::expect_read(bench, KG_RING_BASE(ring) + KG_RING_CTRL, 0, "ring CTRL after the core reset");
  }
  kgt::expect_read(bench, KG_STATUS, 0, "STATUS after the core reset");
  kgt::write_ok(bench, KG_IRQ_ENABLE, 0, "IRQ_ENABLE");
}

}  // namespace

// The core reset, with the memory model reset alongside, after two of the four W beats of a
// record and while a snapshot load has read bursts accepted and partly answered. After each
// release an access waits at the port, and the next records and the next load must be whole:
// a beat or response left over from before the reset would break a burst's WLAST, a record's
// contents or the searched snapshot.
KG_TEST(host_corerst) {
  std::string path = kgt::option("--snapshot");
  std::vector<uint8_t> snapshot = kgt::read_file(path);
  if (!bench.checks.expect(snapshot.size() >= 2 * 4096, "snapshot file '%s' holds %zu bytes", path.c_str(),
                           snapshot.size()))
    return;
  double prn = 3;

  // mid-burst: two of the four beats taken, the rest held back by WREADY
  bench.power_on();
  bench.mem.set_latency(1, 20);
  bench.mem.set_backpressure(0.8);
  kgt::setup_ring(bench, KG_RING_RESULT, kRingBase, 3, true);
  bench.mem.w_beat_stop = static_cast<int64_t>(bench.mem.w_beats + 2);
  for (unsigned i = 0; i < 3; i++) kgt::push_job(bench, invalid_job(0x10 + i));
  bench.run_until([&] { return bench.mem.w_beats == 2; }, 20000, "two W beats");
  bench.run(bench.random.range(2, 30));
  bench.checks.expect(bench.mem.w_beats == 2 && !bench.mem.idle(), "held after two beats: %llu beats, memory idle %d",
                      static_cast<unsigned long long>(bench.mem.w_beats), bench.mem.idle());
  bench.core_reset(true);
  bench.mem.w_beat_stop = -1;
  bench.run(bench.random.range(4, 40));
  release_with_access(bench, "after a reset in mid-burst");
  bench.checks.expect(bench.mem.idle(), "no burst after the release");

  // the next records are whole, from index 0 at the new base
  size_t writes_before = bench.mem.writes.size();
  kgt::setup_ring(bench, KG_RING_RESULT, kRingBase + 0x1000, 3, true);
  for (unsigned i = 0; i < 3; i++) kgt::push_job(bench, invalid_job(0x30 + i));
  bench.run_until([&] { return bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX) == 3; }, 40000, "three records");
  for (unsigned i = 0; i < 3; i++) {
    kgm::Record seen = kgt::read_record(bench, kRingBase + 0x1000 + 64 * i);
    kgt::expect_record(bench, seen, kgm::early_result(invalid_job(0x30 + i), KG_RES_BAD_JOB), kgm::early_result_mask(),
                       "record after the core reset");
  }
  bench.checks.expect(bench.mem.writes.size() == writes_before + 3, "%zu bursts written after the reset, expected 3",
                      bench.mem.writes.size() - writes_before);

  // mid-read: a load of other data has bursts accepted and partly answered
  for (uint32_t i = 0; i < 2 * 4096; i++) bench.mem.poke8(kGarbageBase + i, static_cast<uint8_t>(bench.random.u32()));
  bench.mem.load(kSnapshotBase, snapshot);
  kgt::write_descriptor(bench, 5, kgm::CodeDescriptor::ca(static_cast<unsigned>(prn)));
  bench.mem.set_latency(20, 60);
  bench.mem.r_beat_stop = static_cast<int64_t>(bench.mem.r_beats + 21);
  kgt::push_job(bench, load_job(0x40, kGarbageBase, 2 * 4096 / 16));
  bench.run_until([&] { return bench.mem.r_beats == static_cast<uint64_t>(bench.mem.r_beat_stop); }, 40000, "21 read beats");
  bench.run(bench.random.range(2, 30));
  bench.checks.expect(bench.mem.reads_open() >= 2, "load bursts outstanding at the reset: %zu", bench.mem.reads_open());
  bench.core_reset(true);
  bench.mem.r_beat_stop = -1;
  bench.run(bench.random.range(4, 40));
  release_with_access(bench, "after a reset in mid-read");
  bench.checks.expect(bench.mem.idle(), "no burst after the release");

  // the next load is searched as the model predicts, so no stale beat reached the buffer
  bench.mem.set_latency(1, 30);
  kgt::setup_ring(bench, KG_RING_RESULT, kRingBase + 0x2000, 3, true);
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(static_cast<unsigned>(prn));
  kgt::write_descriptor(bench, 5, desc);
  kgm::Job job = load_job(0x41, kSnapshotBase, 2 * 4096 / 16);
  size_t reads_before = bench.mem.reads.size();
  bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "load job push");
  bench.run_until([&] { return bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX) >= 1; }, 600000, "the load job's result");
  bench.run(2000);
  kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_WR_INDEX, 1, "exactly one result");
  kgm::AcqSettings settings;
  settings.sched_code = KG_ACQ_SCHED_CODE_RESET;
  settings.sched_fwd = KG_ACQ_SCHED_FWD_RESET;
  settings.sched_inv = KG_ACQ_SCHED_INV_RESET;
  kgm::Record expected = kgm::search_result(job, desc, {}, snapshot, settings);
  kgt::expect_record(bench, kgt::read_record(bench, kRingBase + 0x2000), expected, kgm::search_result_mask(),
                     "load after the core reset against the model");
  unsigned beats = 0;
  for (size_t i = reads_before; i < bench.mem.reads.size(); i++) {
    beats += bench.mem.reads[i].beats;
    bench.checks.expect(bench.mem.reads[i].addr >= kSnapshotBase, "read burst at 0x%llx after the reset",
                        static_cast<unsigned long long>(bench.mem.reads[i].addr));
  }
  bench.checks.expect(beats == job.word[5], "load read %u beats, expected %u", beats, job.word[5]);
  uint32_t status = bench.read(KG_STATUS);
  bench.checks.expect(!(status & (KG_STATUS_LOAD_BUSY | KG_STATUS_LOAD_ERROR)), "host STATUS after the load 0x%08x",
                      status);
}

// The slave accepts requests once its logic leaves the core reset: a read and a write waiting
// at the port are taken by the fifth edge after the release of rst_n, after power-on and
// after a core reset taken in the middle of register and record traffic.
KG_TEST(host_reset_accept) {
  bench.core_reset(true);
  for (int b = 0; b < kg::kBands; b++) bench.fe_reset(b, true);
  bench.run(20);
  for (int b = 0; b < kg::kBands; b++) bench.fe_reset(b, false);
  release_with_access(bench, "after power-on", true);

  kgt::setup_ring(bench, KG_RING_RESULT, kRingBase, 3, true);
  for (unsigned i = 0; i < 4; i++) kgt::push_job(bench, invalid_job(0x20 + i));
  bench.lite.push_read(KG_CYCLES_LO);
  bench.run(bench.random.range(5, 40));
  bench.core_reset(true);
  bench.run(bench.random.range(4, 40));
  release_with_access(bench, "after a core reset in traffic", true);
}
