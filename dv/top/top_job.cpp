#include <cmath>
#include <cstdlib>

#include "kg_top_util.h"

namespace {

constexpr uint32_t kRingBase = 0x00400000;
constexpr uint32_t kSnapshotBase = 0x01000000;

// truth values written by the generator beside the snapshot, read without a JSON library
double truth_value(const std::string& json_path, const char* key) {
  std::vector<uint8_t> bytes = kgt::read_file(json_path);
  std::string text(bytes.begin(), bytes.end());
  size_t at = text.find(std::string("\"") + key + "\"");
  if (at == std::string::npos) return NAN;
  at = text.find(':', at);
  return std::strtod(text.c_str() + at + 1, nullptr);
}

}  // namespace

KG_TEST(job) {
  std::string path = kgt::option("--snapshot");
  std::vector<uint8_t> snapshot = kgt::read_file(path);
  if (!bench.checks.expect(snapshot.size() >= 2 * 4096, "snapshot file '%s' holds %zu bytes", path.c_str(),
                           snapshot.size()))
    return;
  double delay = truth_value(path + ".json", "delay_samples");
  double doppler = truth_value(path + ".json", "doppler_hz");
  double prn = truth_value(path + ".json", "prn");
  if (!bench.checks.expect(!std::isnan(delay) && !std::isnan(doppler) && !std::isnan(prn), "truth file readable"))
    return;

  bench.power_on();
  bench.mem.set_latency(2, 30);
  bench.mem.set_backpressure(0.7);
  bench.mem.load(kSnapshotBase, snapshot);
  kgt::setup_ring(bench, KG_RING_RESULT, kRingBase, 3, true);
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(static_cast<unsigned>(prn));
  kgt::write_descriptor(bench, 5, desc);
  kgm::AcqSettings settings;
  settings.sched_code = settings.sched_fwd = settings.sched_inv = 0x3;
  std::string schedules = kgt::option("--schedules");
  if (!schedules.empty())
    std::sscanf(schedules.c_str(), "%x,%x,%x", &settings.sched_code, &settings.sched_fwd, &settings.sched_inv);
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_SCHED_CODE, settings.sched_code, "SCHED_CODE");
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_SCHED_FWD, settings.sched_fwd, "SCHED_FWD");
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_SCHED_INV, settings.sched_inv, "SCHED_INV");

  // three bins 500 Hz apart about zero, two non-coherent milliseconds, from a load
  const unsigned bins = 3, spacing = 500, ms = 2;
  kgm::Job job = kgm::Job::make(0x21, 0, 0, KG_JOB_SRC_LOAD, 5, ms, bins, spacing, 0);
  job.word[4] = kSnapshotBase;
  job.word[5] = ms * 4096 / 16;
  uint8_t resp = kgt::push_job(bench, job);
  bench.checks.expect(resp == kg::RESP_OKAY, "job push answered %u", resp);

  if (!bench.run_until([&] { return bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX) >= 1; }, 400000, "the job's result")) {
    unsigned beats = 0;
    for (const kg::ReadRecord& read : bench.mem.reads) beats += read.beats;
    std::printf("job: no result; host STATUS 0x%08x, RS STATUS 0x%08x, loads done %u, load errors %u, ACQ STATUS 0x%08x, "
                "%zu read bursts with %u beats\n",
                bench.read(KG_STATUS), bench.read(KG_RS_BASE + KG_RS_STATUS),
                bench.read(KG_RS_BASE + KG_RS_LOAD_DONE_COUNT), bench.read(KG_RS_BASE + KG_RS_LOAD_ERR_COUNT),
                bench.read(KG_ACQ_BASE + KG_ACQ_STATUS), bench.mem.reads.size(), beats);
  }
  bench.run(20000);
  kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_WR_INDEX, 1, "exactly one result");
  kgt::expect_read(bench, KG_ACQ_BASE + KG_ACQ_JOBS_DONE, 1, "JOBS_DONE");
  kgt::expect_read(bench, KG_ACQ_BASE + KG_ACQ_STATUS, 0, "queue idle");
  uint32_t host_status = bench.read(KG_STATUS);
  bench.checks.expect(!(host_status & (KG_STATUS_LOAD_BUSY | KG_STATUS_LOAD_ERROR)), "load ended cleanly, STATUS 0x%08x",
                      host_status);
  unsigned reads = 0;
  for (const kg::ReadRecord& read : bench.mem.reads) {
    reads += read.beats;
    bench.checks.expect(read.beats <= 16 && read.id == 0, "load burst of %u beats with ID %u", read.beats, read.id);
  }
  bench.checks.expect(reads == job.word[5], "load read %u beats, expected %u", reads, job.word[5]);

  // every word but the cycle count against the model, bit for bit
  kgm::Record record = kgt::read_record(bench, kRingBase);
  kgm::Record expected = kgm::search_result(job, desc, {}, snapshot, settings);
  kgt::expect_record(bench, record, expected, kgm::search_result_mask(), "result against the model");

  // the peak against the generator's truth
  unsigned bin = record[1] >> 24;
  unsigned phase = record[2] & 0xFFFF;
  double phase_error = std::fabs(static_cast<double>(phase) - delay);
  phase_error = std::fmin(phase_error, 4096.0 - phase_error);
  bench.checks.expect(record[0] & (1u << 19), "detected bit, word 0 0x%08x", record[0]);
  bench.checks.expect(record[14] & (1u << 16), "CFAR passed bit, word 14 0x%08x", record[14]);
  bench.checks.expect(phase_error <= 1.0, "code phase %u, truth %.2f", phase, delay);
  unsigned bin_expected = static_cast<unsigned>(std::lround((doppler / spacing) + (bins - 1) / 2.0));
  bench.checks.expect(bin == bin_expected, "coarse bin %u, truth %u", bin, bin_expected);
  int32_t coarse = static_cast<int32_t>(record[3]);
  int32_t coarse_expected = (static_cast<int32_t>(2 * bin) - static_cast<int32_t>(bins) + 1) *
                            static_cast<int32_t>(spacing) * 128;
  bench.checks.expect(coarse == coarse_expected, "coarse Doppler word 3: %d, expected %d for bin %u", coarse,
                      coarse_expected, bin);
  bench.checks.expect(record[5] > record[6] && record[6] >= record[7] / 2, "peak %u, second %u, floor %u", record[5],
                      record[6], record[7]);
  bench.checks.expect(record[9] > 0 && record[9] < 800000, "job cycles %u", record[9]);
  std::printf("job: result words 0-3 %08x %08x %08x %08x, peak %u second %u floor %u exp %u cycles %u\n", record[0],
              record[1], record[2], record[3], record[5], record[6], record[7], record[8], record[9]);
}
