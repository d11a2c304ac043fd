// One target 4 trial for the acquisition unit testbench: the snapshot that the front-end,
// canceller and resampler models form from the trial's analog file, as the top-level trial
// target4_model forms it, with the record the search model expects for the unit testbench's
// job on it and the notch settling of the same models.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "acq_snap_util.h"
#include "kg_model.h"
#include "kg_regs.h"

namespace {

constexpr uint64_t kPushSample = 102300;
constexpr uint64_t kGainDelay = 5;
constexpr double kBandRate = 40.92e6;
constexpr double kBandPeriod = 40920.0;
constexpr double kCodeStep = 10230.0 / 1024.0;
const uint32_t kNotchCtrl = KG_IC_NOTCH_CTRL_ENABLE | KG_IC_NOTCH_CTRL_POLE(6) | KG_IC_NOTCH_CTRL_STEP(4);

// the job of run_trials in tb_acq.sv with the chirp stage off: descriptor 0, 77 bins 263 Hz
// apart, 4 ms, CFAR 6.0, dwell on, a load of 4,096 words from 0x10000, channel field 3
kgm::Job unit_job(unsigned tag) {
  kgm::Job job;
  job.word[0] = (tag & 0xFF) | (KG_JOB_SRC_LOAD << 12) | (1u << 22) | (3u << 24);
  job.word[1] = (4u - 1) | (77u << 8) | (0x60u << 24);
  job.word[2] = 263;
  job.word[3] = 0;
  job.word[4] = 0x00010000;
  job.word[5] = 4096;
  return job;
}

double truth_number(const std::string& json_path, const char* key) {
  FILE* file = std::fopen(json_path.c_str(), "r");
  if (!file) return NAN;
  std::string text;
  char buffer[4096];
  size_t got;
  while ((got = std::fread(buffer, 1, sizeof buffer, file)) > 0) text.append(buffer, got);
  std::fclose(file);
  size_t at = text.find(std::string("\"") + key + "\"");
  if (at == std::string::npos) return NAN;
  return std::strtod(text.c_str() + text.find(':', at) + 1, nullptr);
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 5) {
    std::fprintf(stderr, "usage: acq_target4_snap ANALOG TAG SNAPSHOT_HEX TRIAL_JSON\n");
    return 2;
  }
  const std::string analog_path = argv[1];
  const unsigned tag = static_cast<unsigned>(std::atoi(argv[2]));
  std::vector<float> analog = kgsnap::read_floats(analog_path);
  double delay = truth_number(analog_path + ".json", "delay_samples");
  const uint64_t first = kPushSample;
  const size_t samples = first + kgm::capture_span(0);
  if (analog.size() < 2 * samples || std::isnan(delay)) {
    std::fprintf(stderr, "acq_target4_snap: %s needs %zu samples and its truth\n", analog_path.c_str(), samples);
    return 1;
  }

  // front end with the AGC loop, both notches and the requantizer, one sample at a time; a
  // new gain word quantizes the fifth sample after the one that closed the AGC window
  kgm::FeSettings fe_settings;
  fe_settings.agc_enable = true;
  kgm::FrontEndModel fe(fe_settings);
  kgm::ReqSettings req_settings;
  req_settings.shift = 4;
  kgm::RequantizerModel requantizer(req_settings);
  kgm::NotchModel notch0(kNotchCtrl, kgm::NotchShared());
  kgm::NotchModel notch1(kNotchCtrl, kgm::NotchShared());
  uint32_t floor = 0;
  uint32_t req_scale_at_push = 0;
  uint64_t settled_at[2] = {~0ull, ~0ull};
  std::vector<kgm::BandSample> stream;
  stream.reserve(samples);
  std::vector<unsigned> gains(1, fe.gain_word());
  for (uint64_t n = 0; n < samples; n++) {
    unsigned gain = gains[n >= kGainDelay ? n - kGainDelay : 0];
    kgm::BandSample sample = fe.sample(kgsnap::quantize(analog[2 * n], analog[2 * n + 1], gain));
    gains.push_back(fe.gain_word());
    sample = kgm::notch_cascade(notch0, notch1, floor, sample);
    stream.push_back(sample);
    requantizer.code(sample);

    // settling as the canceller section defines it, counted while the notch stays engaged
    const kgm::NotchModel* notches[2] = {&notch0, &notch1};
    for (unsigned k = 0; k < 2; k++) {
      uint32_t status = notches[k]->status();
      if (!(status & KG_IC_NOTCH_STATUS_ENGAGED)) settled_at[k] = ~0ull;
      else if (!(status & KG_IC_NOTCH_STATUS_SETTLING) && settled_at[k] == ~0ull) settled_at[k] = stream.size();
    }
    if (stream.size() == kPushSample) req_scale_at_push = requantizer.scale();
  }

  // snapshot scale that puts the requantizer's noise level where the reset scale puts 32
  double level = 1280.0 / std::max(req_scale_at_push & 0xFFFu, 1u);
  uint32_t scale = static_cast<uint32_t>(std::min(std::lround(0x220 * 32.0 / level), 0xFFFFl));
  kgm::Capture capture = kgm::capture(stream, first, 0, kgm::centre_rate_word(0), scale);

  FILE* hex = std::fopen(argv[3], "w");
  if (!hex) {
    std::fprintf(stderr, "acq_target4_snap: cannot write %s\n", argv[3]);
    return 1;
  }
  for (size_t word = 0; word + 16 <= capture.snapshot.size(); word += 16) {
    for (int s = 15; s >= 0; s--) std::fprintf(hex, "%02x", capture.snapshot[word + s]);
    std::fprintf(hex, "\n");
  }
  std::fclose(hex);

  kgm::AcqSettings settings;
  settings.sched_code = 0x7F;
  settings.sched_fwd = 0;
  settings.sched_inv = 0x1;
  kgm::Record expected = kgm::search_result(unit_job(tag), kgm::CodeDescriptor::ca(1), {}, capture.snapshot, settings);
  uint64_t settled = std::min(settled_at[0], settled_at[1]);
  double origin = capture.origin / 65536.0;

  FILE* json = std::fopen(argv[4], "w");
  if (!json) {
    std::fprintf(stderr, "acq_target4_snap: cannot write %s\n", argv[4]);
    return 1;
  }
  std::fprintf(json, "{\"origin\": %.6f, \"delay\": %.6f, \"band_period\": %.1f, \"code_step\": %.10f, ", origin, delay,
               kBandPeriod, kCodeStep);
  std::fprintf(json, "\"settle_ms\": %.6f, \"req_scale\": %u, \"scale\": %u, \"clip_count\": %u, \"mask\": %u, ",
               settled == ~0ull ? -1.0 : settled / kBandRate * 1e3, req_scale_at_push, scale, capture.clip_count,
               kgm::search_result_mask());
  std::fprintf(json, "\"expected\": [");
  for (size_t k = 0; k < expected.size(); k++) std::fprintf(json, "%s%u", k ? ", " : "", expected[k]);
  std::fprintf(json, "]}\n");
  std::fclose(json);
  return 0;
}
