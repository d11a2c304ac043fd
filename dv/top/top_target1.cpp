#include <cmath>
#include <cstdlib>

#include "kg_top_util.h"

namespace {

constexpr uint32_t kRingBase = 0x00400000;
constexpr uint32_t kSnapshotBase = 0x01000000;

double truth_number(const std::string& json_path, const char* key) {
  std::vector<uint8_t> bytes = kgt::read_file(json_path);
  std::string text(bytes.begin(), bytes.end());
  size_t at = text.find(std::string("\"") + key + "\"");
  if (at == std::string::npos) return NAN;
  return std::strtod(text.c_str() + text.find(':', at) + 1, nullptr);
}

// One trial of the worked case: 77 bins of 263 Hz (20 kHz), four non-coherent milliseconds,
// CFAR factor 6.0, the dwell at its reset factor and the chirp stage, on a 16 ms snapshot
// loaded by DMA. A noise-only trial searches for satellite 1 in noise alone. The result is
// checked against the model word by word, the chirp stage's word 4 and flags included, and
// against the truth; the summaries of make target1 and make target2 count the trials.
void run_trial(kg::Bench& bench, const char* name) {
  std::string path = kgt::option("--snapshot");
  std::vector<uint8_t> snapshot = kgt::read_file(path);
  bool noise_only = kgt::option("--noise-only") == "1";
  double delay = truth_number(path + ".json", "delay_samples");
  double doppler = noise_only ? 0.0 : truth_number(path + ".json", "doppler_hz");
  double prn = noise_only ? 1.0 : truth_number(path + ".json", "prn");
  if (!bench.checks.expect(snapshot.size() >= 16 * 4096 &&
                               (noise_only || (!std::isnan(delay) && !std::isnan(prn) && !std::isnan(doppler))),
                           "16 ms snapshot '%s' with its truth", path.c_str()))
    return;

  bench.power_on();
  bench.mem.set_latency(2, 30);
  bench.mem.set_backpressure(0.8);
  bench.mem.load(kSnapshotBase, snapshot);
  kgt::setup_ring(bench, KG_RING_RESULT, kRingBase, 3, true);
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(static_cast<unsigned>(prn));
  kgt::write_descriptor(bench, 3, desc);

  const unsigned bins = 77, spacing = 263, ms = 4;
  kgm::Job job = kgm::Job::make(0x51, 0, 0, KG_JOB_SRC_LOAD, 3, ms, bins, spacing, 0);
  job.word[0] |= (1u << 22) | (1u << 23);
  job.word[1] = (job.word[1] & 0x00FFFFFFu) | (0x60u << 24);
  job.word[4] = kSnapshotBase;
  job.word[5] = 16 * 4096 / 16;
  bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "job push");
  bench.run_until([&] { return bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX) >= 1; }, 1200000, "the result");
  bench.run(5000);
  kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_WR_INDEX, 1, "exactly one result");
  kgm::Record record = kgt::read_record(bench, kRingBase);

  // the schedules and the dwell factor stay at their reset values
  kgm::AcqSettings settings;
  settings.sched_code = 0x7F;
  settings.sched_fwd = 0;
  settings.sched_inv = 0x1;
  kgm::Record expected = kgm::search_result(job, desc, {}, snapshot, settings);
  kgt::expect_record(bench, record, expected, kgm::search_result_mask(), "result against the model");

  bool detected = record[0] & (1u << 19);
  bool fine_valid = record[0] & (1u << 21);
  bool flip = record[0] & (1u << 22);
  double fine = static_cast<int32_t>(record[4]) / 256.0;
  unsigned phase = record[2] & 0xFFFF;
  double error = noise_only ? 0.0 : std::fabs(phase - delay);
  error = std::fmin(error, 4096.0 - error);
  std::printf("%s: %s, detected %d, code phase %u, truth %.1f, error %.1f, coarse Doppler %.1f Hz, "
              "CFAR %d, dwell %d, %u cycles, other failures %d, fine Doppler valid %d, flip %d, "
              "fine Doppler %.3f Hz, truth Doppler %.1f Hz, model fine Doppler %.3f Hz\n",
              name, noise_only ? "noise" : "signal", detected ? 1 : 0, phase, noise_only ? -1.0 : delay, error,
              static_cast<int32_t>(record[3]) / 256.0, (record[14] >> 16) & 1, (record[0] >> 20) & 1, record[9],
              bench.checks.failed, fine_valid ? 1 : 0, flip ? 1 : 0, fine, doppler,
              static_cast<int32_t>(expected[4]) / 256.0);
  bench.checks.expect(record[9] > 0 && record[9] < 800000, "job done in %u cycles, target under 800,000", record[9]);

  // whether the chirp stage ran is judged by the target 2 summary, so that target 1 stands alone
  bench.checks.expect(fine_valid || (record[4] == 0 && !flip), "word 4 0x%08x and flip %d without fine Doppler",
                      record[4], flip);
  if (noise_only) {
    bench.checks.expect(!detected, "no detection on noise");
    return;
  }
  bench.checks.expect(detected, "detected");
  bench.checks.expect(error <= 1.0, "code phase within one sample: %u against %.1f", phase, delay);
}

}  // namespace

KG_TEST(target1) { run_trial(bench, "target1"); }

// the same job on a snapshot of a stronger satellite, whose own energy raises its bin's sum
KG_TEST(target1_strong) { run_trial(bench, "target1_strong"); }
