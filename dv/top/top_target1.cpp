#include <cmath>
#include <cstdlib>

#include "kg_top_util.h"

namespace {

double truth_number(const std::string& json_path, const char* key) {
  std::vector<uint8_t> bytes = kgt::read_file(json_path);
  std::string text(bytes.begin(), bytes.end());
  size_t at = text.find(std::string("\"") + key + "\"");
  if (at == std::string::npos) return NAN;
  return std::strtod(text.c_str() + text.find(':', at) + 1, nullptr);
}

}  // namespace

// one trial of the worked case: 77 bins over 20 kHz, four non-coherent milliseconds, with the dwell
KG_TEST(target1) {
  std::string path = kgt::option("--snapshot");
  std::vector<uint8_t> snapshot = kgt::read_file(path);
  double delay = truth_number(path + ".json", "delay_samples");
  double prn = truth_number(path + ".json", "prn");
  bool noise_only = kgt::option("--noise-only") == "1";
  if (!bench.checks.expect(snapshot.size() >= 6 * 4096 && (noise_only || (!std::isnan(delay) && !std::isnan(prn))),
                           "snapshot '%s' with its truth", path.c_str()))
    return;

  bench.power_on();
  bench.mem.set_latency(2, 30);
  bench.mem.load(0x01000000, snapshot);
  kgt::setup_ring(bench, KG_RING_RESULT, 0x00400000, 3, true);
  kgt::write_descriptor(bench, 3, kgm::CodeDescriptor::ca(noise_only ? 3 : static_cast<unsigned>(prn)));
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_SCHED_CODE, 0x3, "SCHED_CODE");
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_SCHED_FWD, 0x3, "SCHED_FWD");
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_SCHED_INV, 0x3, "SCHED_INV");

  kgm::Job job = kgm::Job::make(0x51, 0, 0, KG_JOB_SRC_LOAD, 3, 4, 77, 260, 0);
  job.word[0] |= 1u << 22;
  job.word[4] = 0x01000000;
  job.word[5] = 6 * 4096 / 16;
  bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "job push");
  bench.run_until([&] { return bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX) >= 1; }, 1200000, "the result");
  kgm::Record record = kgt::read_record(bench, 0x00400000);
  bool detected = record[0] & (1u << 19);
  unsigned phase = record[2] & 0xFFFF;
  std::printf("target1: detected %d, code phase %u, truth %.1f, coarse Doppler %.1f Hz, %u cycles\n", detected ? 1 : 0,
              phase, delay, static_cast<int32_t>(record[3]) / 256.0, record[9]);
  bench.checks.expect(record[9] < 800000, "job done in %u cycles, target under 800,000", record[9]);
  if (noise_only) {
    bench.checks.expect(!detected, "no detection on noise");
    return;
  }
  double error = std::fabs(phase - delay);
  error = std::fmin(error, 4096.0 - error);
  bench.checks.expect(detected, "detected");
  bench.checks.expect(error <= 1.0, "code phase within one sample: %u against %.1f", phase, delay);
}
