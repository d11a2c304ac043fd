#include <cmath>
#include <cstdlib>

#include "kg_top_util.h"

namespace {

constexpr uint32_t kResultRing = 0x00480000;
constexpr unsigned kDescriptor = 6;
constexpr double kBandRate = 40.92e6;

double truth_number(const std::string& json_path, const char* key) {
  std::vector<uint8_t> bytes = kgt::read_file(json_path);
  std::string text(bytes.begin(), bytes.end());
  size_t at = text.find(std::string("\"") + key + "\"");
  if (at == std::string::npos) return NAN;
  return std::strtod(text.c_str() + text.find(':', at) + 1, nullptr);
}

}  // namespace

// One live trial of target 2: the worked case's satellite in live L1 samples, a capture job with
// the search of target 1, the dwell and the chirp stage. The DC removal is off and the
// requantizer frozen, so the resampler sees the port's own codes. The result must be detected
// with its peak within 1.5 snapshot samples of the truth and a fine Doppler within 25 Hz.
KG_TEST(acq_live) {
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  double prn = truth_number(path + ".json", "prn"), delay = truth_number(path + ".json", "delay_samples");
  double doppler = truth_number(path + ".json", "doppler_hz");
  if (!bench.checks.expect(samples.size() >= 900000 && !std::isnan(prn) && !std::isnan(delay) && !std::isnan(doppler),
                           "band file '%s' with its truth", path.c_str()))
    return;

  bench.power_on();
  bench.mem.set_latency(2, 20);
  bench.mem.set_backpressure(0.8);
  kgt::write_ok(bench, KG_FE_BASE(0) + KG_FE_DC_CTRL, 0, "DC_CTRL");
  kgt::write_ok(bench, KG_IC_BASE(0) + KG_IC_REQ_CTRL, KG_IC_REQ_CTRL_FREEZE | KG_IC_REQ_CTRL_SHIFT(8), "REQ_CTRL");
  kgt::write_ok(bench, KG_IC_BASE(0) + KG_IC_REQ_SCALE, 32, "REQ_SCALE");
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(static_cast<unsigned>(prn));
  kgt::write_descriptor(bench, kDescriptor, desc);
  kgt::setup_ring(bench, KG_RING_RESULT, kResultRing, 3, true);
  bench.fe_start(0, samples, false);
  bench.run(20000);

  const unsigned bins = 77, spacing = 263;
  kgm::Job job = kgm::Job::make(0x71, 0, 0, KG_JOB_SRC_CAPTURE, kDescriptor, 4, bins, spacing, 0);
  job.word[0] |= (1u << 22) | (1u << 23);
  job.word[1] = (job.word[1] & 0x00FFFFFFu) | (0x60u << 24);
  bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "capture job push");
  if (!bench.run_until([&] { return bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX) >= 1; }, 12000000,
                       "the capture job's result"))
    return;
  bench.run(2000);
  kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_WR_INDEX, 1, "exactly one result");
  kgm::Record result = kgt::read_record(bench, kResultRing);

  bool detected = result[0] & (1u << 19), fine_valid = result[0] & (1u << 21), flip = result[0] & (1u << 22);
  unsigned phase = result[2] & 0xFFFF;
  uint64_t origin_whole = result[10] | (static_cast<uint64_t>(result[11] & 0xFFFF) << 32);
  double origin = static_cast<double>(origin_whole) + (result[11] >> 16) / 65536.0;
  double band_per_snapshot = kBandRate / 4.096e6;
  double offset = std::fmod(origin + phase * band_per_snapshot - delay, 40920.0);
  if (offset < 0) offset += 40920.0;
  double error = std::fmin(offset, 40920.0 - offset) / band_per_snapshot;
  double fine = static_cast<int32_t>(result[4]) / 256.0;
  std::printf("acq_live: word 0 0x%08x, code phase %u (%.2f snapshot samples from the truth), coarse %.1f Hz, fine "
              "%.3f Hz, truth %.1f Hz, %u cycles\n",
              result[0], phase, error, static_cast<int32_t>(result[3]) / 256.0, fine, doppler, result[9]);
  bench.checks.expect(((result[0] >> 16) & 7) == KG_RES_DONE && detected, "capture job done and detected: 0x%08x",
                      result[0]);
  bench.checks.expect(error <= 1.5, "peak within 1.5 snapshot samples of the truth: %.2f", error);
  bench.checks.expect(fine_valid && !flip, "fine Doppler valid and no data-bit flip: word 0 0x%08x", result[0]);
  bench.checks.expect(std::fabs(fine - doppler) <= 25.0, "fine Doppler %.3f Hz within 25 Hz of %.1f Hz", fine, doppler);
}
