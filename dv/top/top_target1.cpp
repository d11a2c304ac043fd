#include <cmath>
#include <cstdlib>

#include "top_sample_util.h"

namespace {

constexpr uint32_t kRingBase = 0x00400000;
constexpr uint32_t kSnapshotBase = 0x01000000;

using kgs::truth_number;

// sample path trials: the capture's first band sample and the port's gain word delay, as in
// target 4
constexpr uint64_t kPathPush = 102300;
constexpr uint64_t kPathFirst = kPathPush + 16;
constexpr uint64_t kPathGainDelay = 5;
constexpr double kPathStep = 10230.0 / 1024.0;
const uint32_t kPathNotchCtrl = KG_IC_NOTCH_CTRL_ENABLE | KG_IC_NOTCH_CTRL_POLE(6) | KG_IC_NOTCH_CTRL_STEP(4);

kgm::FeSettings path_fe() {
  kgm::FeSettings settings;
  settings.agc_enable = true;
  return settings;
}

// the worked case's job, loaded or captured at the centre frequency
kgm::Job path_job(unsigned tag, unsigned source) {
  kgm::Job job = kgm::Job::make(tag, 0, 0, source, 3, 4, 77, 263, 0);
  job.word[0] |= (1u << 22) | (1u << 23);
  job.word[1] = (job.word[1] & 0x00FFFFFFu) | (0x60u << 24);
  return job;
}

kgm::AcqSettings path_settings() {
  kgm::AcqSettings settings;
  settings.sched_code = 0x7F;
  settings.sched_fwd = 0;
  settings.sched_inv = 0x1;
  return settings;
}

// front end with its AGC loop, both notches enabled and nothing for them to remove
struct PathModel {
  kgm::FrontEndModel fe{path_fe()};
  kgm::NotchModel notch0{kPathNotchCtrl, kgm::NotchShared()};
  kgm::NotchModel notch1{kPathNotchCtrl, kgm::NotchShared()};
  uint32_t floor = 0;
  std::vector<kgm::BandSample> stream;

  void take(uint8_t codes) { stream.push_back(kgm::notch_cascade(notch0, notch1, floor, fe.sample(codes))); }
};

// code phase in snapshot samples of a band delay, and the distance of a result from it
double path_truth(double origin, double delay) { return std::fmod(delay - origin + 40920.0 * 4, 40920.0) / kPathStep; }

double path_error(unsigned phase, double truth) {
  double error = std::fabs(phase - truth);
  return std::fmin(error, 4096.0 - error);
}

}  // namespace

// One trial of the worked case: 77 bins of 263 Hz (20 kHz), four non-coherent milliseconds,
// CFAR factor 6.0, the dwell at its reset factor and the chirp stage, on a 16 ms snapshot
// loaded by DMA. A noise-only trial searches for satellite 1 in noise alone. The result is
// checked against the model word by word, the chirp stage's word 4 and flags included, and
// against the truth; the summaries of make target1 and make target2 count the trials.
//
// With --analog the snapshot is formed from the trial's band samples by the models of the front
// end (AGC loop enabled), the canceller (both notches enabled) and the resampler (SCALE0 at its
// reset value) for a capture from band sample 102,316, so the truth becomes a snapshot code
// phase. The converter quantizes at the model's gain word of five samples earlier.
static void run_trial(kg::Bench& bench, const char* name) {
  std::string analog_path = kgt::option("--analog");
  std::string path = analog_path.empty() ? kgt::option("--snapshot") : analog_path;
  std::vector<uint8_t> snapshot;
  double origin = 0;
  if (analog_path.empty()) {
    snapshot = kgt::read_file(path);
  } else {
    std::vector<float> analog = kgs::read_analog(path);
    const size_t samples = kPathFirst + kgm::capture_span(0);
    if (!bench.checks.expect(analog.size() >= 2 * samples, "analog file '%s' of %zu samples or more", path.c_str(),
                             samples))
      return;
    PathModel model;
    std::vector<unsigned> gains(1, model.fe.gain_word());
    for (size_t n = 0; n < samples; n++) {
      unsigned gain = gains[n >= kPathGainDelay ? n - kPathGainDelay : 0];
      model.take(kg::FeDriver::quantize(analog[2 * n], analog[2 * n + 1], gain));
      gains.push_back(model.fe.gain_word());
    }
    kgm::Capture capture = kgm::capture(model.stream, kPathFirst, 0, kgm::centre_rate_word(0), 0x220);
    snapshot = capture.snapshot;
    origin = capture.origin / 65536.0;
  }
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
  if (!analog_path.empty() && !noise_only) delay = path_truth(origin, delay);
  double error = noise_only ? 0.0 : path_error(phase, delay);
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

KG_TEST(target1) { run_trial(bench, "target1"); }

// the same job on a snapshot of a stronger satellite, whose own energy raises its bin's sum
KG_TEST(target1_strong) { run_trial(bench, "target1_strong"); }

// One trial of the sample path through the whole top: the analog file at the L1 port with the
// AGC loop closed through fe_gain, both notches enabled and the worked case's job as a capture
// pushed at band sample 102,300. The samples the port took go through the models, which must
// give the RTL's result word for word, its clip count and its gain word. Detection is printed,
// because make target1-path judges the model trials.
KG_TEST(target1_path_top) {
  std::string path = kgt::option("--analog");
  std::vector<float> analog = kgs::read_analog(path);
  double delay = truth_number(path + ".json", "delay_samples");
  const uint64_t end = kPathFirst + kgm::capture_span(0) + 4096;
  if (!bench.checks.expect(analog.size() >= 2 * end && !std::isnan(delay), "analog file '%s' of %llu samples or more",
                           path.c_str(), static_cast<unsigned long long>(end)))
    return;

  const int band = 0;
  bench.power_on();
  for (unsigned n = 0; n < 2; n++)
    kgt::write_ok(bench, KG_IC_BASE(band) + KG_IC_NOTCH_BASE(n) + KG_IC_NOTCH_CTRL, kPathNotchCtrl, "NOTCH_CTRL");
  bench.mem.set_latency(2, 30);
  bench.mem.set_backpressure(0.8);
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_AGC_CTRL, 0x1000u | KG_FE_AGC_CTRL_ENABLE, "AGC_CTRL");
  kgt::setup_ring(bench, KG_RING_RESULT, kRingBase, 3, true);
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(1);
  kgt::write_descriptor(bench, 3, desc);
  bench.fe[band].analog = analog;
  bench.fe[band].loop = false;
  bench.fe[band].end = end;
  bench.fe[band].record = true;
  bench.fe[band].enabled = true;

  while (bench.fe[band].delivered < kPathPush && !bench.simulation_error()) {
    uint64_t before = bench.cycle();
    bench.run(2000);
    if (bench.cycle() == before) break;
  }
  kgm::Job job = path_job(0x52, KG_JOB_SRC_CAPTURE);
  uint64_t before_push = bench.fe[band].delivered;
  bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "job push");
  bench.run_until([&] { return bench.read(KG_RING_BASE(KG_RING_RESULT) + KG_RING_WR_INDEX) >= 1; }, 10000000,
                  "the result");
  bench.run_until([&] { return bench.fe[band].position >= bench.fe[band].end; }, 60 * 4096, "the rest of the samples");
  bench.run(4000);
  kgt::expect_read(bench, KG_RING_BASE(KG_RING_RESULT) + KG_RING_WR_INDEX, 1, "exactly one result");
  kgm::Record record = kgt::read_record(bench, kRingBase);

  // the models on the samples the port took
  PathModel model;
  for (uint8_t codes : bench.fe[band].taken) model.take(codes);
  uint64_t origin = (static_cast<uint64_t>(record[11] & 0xFFFF) << 48) | (static_cast<uint64_t>(record[10]) << 16) |
                    (record[11] >> 16);
  uint64_t first = origin >= 0x98000 ? (origin - 0x98000) >> 16 : 0;
  bench.checks.expect((origin & 0xFFFF) == 0x8000 && first >= before_push && first <= before_push + 2048,
                      "capture origin 0x%llx after the push at sample %llu", static_cast<unsigned long long>(origin),
                      static_cast<unsigned long long>(before_push));
  bench.checks.expect(model.stream.size() >= first + kgm::capture_span(0), "the port took %zu samples, %zu needed",
                      model.stream.size(), static_cast<size_t>(first + kgm::capture_span(0)));
  kgm::Capture capture = kgm::capture(model.stream, first, 0, kgm::centre_rate_word(0), 0x220);
  kgm::Record expected = kgm::search_result(job, desc, {}, capture.snapshot, path_settings());

  // flags of the search's milliseconds, and of the chirp window 6 to 15 when the stage ran
  auto ms_flags = [&](unsigned m) { return (m < 8 ? capture.ms_flags_lo >> (4 * m) : capture.ms_flags_hi >> (4 * (m - 8))) & 0xF; };
  uint32_t read_flags = 0;
  for (unsigned m = 0; m < job.ms(); m++) read_flags |= ms_flags(m);
  if (expected[0] & (1u << 21))
    for (unsigned m = 6; m < 16; m++) read_flags |= ms_flags(m);
  expected[14] |= read_flags << 20;
  expected[10] = static_cast<uint32_t>(capture.origin >> 16);
  expected[11] = static_cast<uint32_t>((capture.origin >> 48) & 0xFFFF) | static_cast<uint32_t>((capture.origin & 0xFFFF) << 16);
  kgt::expect_record(bench, record, expected, kgm::search_result_mask(), "capture result against the model");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_CLIP_COUNT, capture.clip_count, "RS CLIP_COUNT");
  kgt::expect_read(bench, KG_FE_BASE(band) + KG_FE_AGC_GAIN,
                   (model.fe.agc_acc >> 8) | ((model.fe.agc_acc & 0xFF) << 16), "AGC_GAIN at the end");
  for (unsigned n = 0; n < 2; n++) {
    const kgm::NotchModel* notch = n ? &model.notch1 : &model.notch0;
    kgt::expect_read(bench, KG_IC_BASE(band) + KG_IC_NOTCH_BASE(n) + KG_IC_NOTCH_STATUS, notch->status(),
                     "NOTCH_STATUS at the end");
  }

  bool detected = record[0] & (1u << 19);
  unsigned phase = record[2] & 0xFFFF;
  double truth = path_truth(origin / 65536.0, delay);
  std::printf("target1_path_top: detected %d, code phase %u, truth %.1f, error %.1f, %u cycles, CLIP_COUNT %u, "
              "model word 2 0x%08x, RTL 0x%08x\n",
              detected ? 1 : 0, phase, truth, path_error(phase, truth), record[9], capture.clip_count, expected[2],
              record[2]);
  bench.checks.expect(((record[0] >> 16) & 7) == KG_RES_DONE, "capture job done, word 0 0x%08x", record[0]);
}
