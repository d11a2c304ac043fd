#include "kg_top_util.h"

namespace {

constexpr uint32_t kRingBase = 0x00400000;
constexpr uint32_t kSnapshotBase = 0x01000000;

uint32_t results(kg::Bench& bench) { return bench.read(KG_RING_BASE(KG_RING_RESULT) + KG_RING_WR_INDEX); }

// waits for result index, then checks that no further result follows
kgm::Record next_result(kg::Bench& bench, uint32_t index, const char* what) {
  bench.run_until([&] { return results(bench) > index; }, 200000, what);
  bench.run(2000);
  bench.checks.expect(results(bench) == index + 1, "%s: exactly one result, WR_INDEX %u", what, results(bench));
  return kgt::read_record(bench, kRingBase + 64u * (index & 7));
}

kgm::Job load_job(unsigned tag, unsigned words) {
  kgm::Job job = kgm::Job::make(tag, 0, 0, KG_JOB_SRC_LOAD, 3, 1, 1, 500, 0);
  job.word[4] = kSnapshotBase;
  job.word[5] = words;
  return job;
}

kgm::Job reuse_job(unsigned tag, unsigned expected_tag) {
  kgm::Job job = kgm::Job::make(tag, 0, 0, KG_JOB_SRC_REUSE, 3, 1, 1, 500, 0);
  job.word[1] |= (expected_tag & 0xFF) << 16;
  return job;
}

}  // namespace

// Corner cases of the acquisition path that need no live capture: a capture started while its
// band is held in reset, and reuse jobs against the tag of the snapshot's last fill.
KG_TEST(corners) {
  std::string path = kgt::option("--snapshot");
  std::vector<uint8_t> snapshot = kgt::read_file(path);
  if (!bench.checks.expect(snapshot.size() >= 2 * 4096, "snapshot file '%s'", path.c_str())) return;

  bench.power_on();
  bench.mem.set_latency(2, 30);
  bench.mem.load(kSnapshotBase, snapshot);
  kgt::setup_ring(bench, KG_RING_RESULT, kRingBase, 3, true);
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(3);
  kgt::write_descriptor(bench, 3, desc);
  uint32_t index = 0;

  // a capture on a band held in reset aborts with one result, status 2
  bench.fe_reset(0, true);
  bench.run(200);
  kgm::Job capture = kgm::Job::make(0x41, 0, 0, KG_JOB_SRC_CAPTURE, 3, 1, 1, 500, 0);
  bench.checks.expect(kgt::push_job(bench, capture) == kg::RESP_OKAY, "capture job push");
  kgm::Record record = next_result(bench, index++, "capture in band reset");
  kgt::expect_record(bench, record, kgm::early_result(capture, KG_RES_ABORT_BAND), kgm::early_result_mask(),
                     "capture in band reset");
  uint32_t rs = bench.read(KG_RS_BASE + KG_RS_STATUS);
  bench.checks.expect(KG_RS_STATUS_ABORT_CAUSE(rs) == 1 && !(rs & KG_RS_STATUS_SNAP_VALID),
                      "RS STATUS 0x%08x, expected ABORT_CAUSE 1 (band reset) and no valid snapshot", rs);
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_CAP_ABORT_COUNT, 1, "CAP_ABORT_COUNT");
  bench.fe_reset(0, false);
  bench.run(200);

  // a reuse job searches the snapshot of the fill it names
  kgm::AcqSettings settings;
  settings.sched_code = 0x7F;
  settings.sched_inv = 0x1;
  kgm::Job first = load_job(0x10, 256);
  bench.checks.expect(kgt::push_job(bench, first) == kg::RESP_OKAY, "load job push");
  record = next_result(bench, index++, "load job");
  kgt::expect_record(bench, record, kgm::search_result(first, desc, {}, snapshot, settings),
                     kgm::search_result_mask(), "load job against the model");
  kgm::Job reuse = reuse_job(0x11, 0x10);
  bench.checks.expect(kgt::push_job(bench, reuse) == kg::RESP_OKAY, "reuse job push");
  record = next_result(bench, index++, "reuse of the last fill");
  kgt::expect_record(bench, record, kgm::search_result(reuse, desc, {}, snapshot, settings),
                     kgm::search_result_mask(), "reuse of the last fill against the model");

  // after another fill, a reuse job naming the first one is rejected
  kgm::Job second = load_job(0x20, 256);
  bench.checks.expect(kgt::push_job(bench, second) == kg::RESP_OKAY, "second load job push");
  next_result(bench, index++, "second load job");
  kgm::Job stale = reuse_job(0x12, 0x10);
  bench.checks.expect(kgt::push_job(bench, stale) == kg::RESP_OKAY, "stale reuse job push");
  record = next_result(bench, index++, "reuse of an overwritten fill");
  kgt::expect_record(bench, record, kgm::early_result(stale, KG_RES_REJECT_REUSE), kgm::early_result_mask(),
                     "reuse of an overwritten fill");

  // a reuse job at the other rate is rejected too
  kgm::Job other_rate = reuse_job(0x13, 0x20);
  other_rate.word[0] |= 1u << 10;
  bench.checks.expect(kgt::push_job(bench, other_rate) == kg::RESP_OKAY, "reuse job push at rate 1");
  record = next_result(bench, index++, "reuse at the other rate");
  unsigned status = kg::kBands == 2 ? KG_RES_REJECT_REUSE : KG_RES_BAD_JOB;
  kgt::expect_record(bench, record, kgm::early_result(other_rate, status), kgm::early_result_mask(),
                     "reuse at the other rate");

  // a load whose first beat is answered SLVERR ends with one result, status 4
  kg::MemFault fault;
  fault.lo = kSnapshotBase;
  fault.hi = kSnapshotBase + 63;
  fault.on_write = false;
  fault.on_read = true;
  bench.mem.faults.push_back(fault);
  kgm::Job failed_load = load_job(0x30, 256);
  bench.checks.expect(kgt::push_job(bench, failed_load) == kg::RESP_OKAY, "failing load job push");
  record = next_result(bench, index++, "load with a read error");
  kgt::expect_record(bench, record, kgm::early_result(failed_load, KG_RES_LOAD_ERROR), kgm::early_result_mask(),
                     "load with a read error");
  bench.mem.faults.clear();

  // a capture on a band out of reset but silent past the time-out ends with status 6
  kgt::write_ok(bench, KG_RS_BASE + KG_RS_TIMEOUT, 20000, "RS TIMEOUT");
  kgm::Job silent = kgm::Job::make(0x42, 0, 0, KG_JOB_SRC_CAPTURE, 3, 1, 1, 500, 0);
  bench.checks.expect(kgt::push_job(bench, silent) == kg::RESP_OKAY, "capture job push on a silent band");
  record = next_result(bench, index++, "capture on a silent band");
  kgt::expect_record(bench, record, kgm::early_result(silent, KG_RES_ABORT_NO_SAMPLES), kgm::early_result_mask(),
                     "capture on a silent band");
  rs = bench.read(KG_RS_BASE + KG_RS_STATUS);
  bench.checks.expect(KG_RS_STATUS_ABORT_CAUSE(rs) == 3, "RS STATUS 0x%08x, expected ABORT_CAUSE 3 (time-out)", rs);
  kgt::expect_read(bench, KG_ACQ_BASE + KG_ACQ_JOBS_DONE, index, "JOBS_DONE");
}
