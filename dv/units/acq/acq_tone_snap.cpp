// Snapshot of a target 4 trial from the models of the front end, the canceller and the
// resampler, without the RTL. The converter is the bench's: the analog levels of the file are
// quantized at the gain word the front-end model holds after the previous sample.
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "acq_snap_util.h"
#include "kg_model.h"

namespace {

struct Options {
  std::string analog;
  std::string out;
  // the trial pushes its capture job at this band sample
  uint64_t push = 102300;
  bool notches = true;
  bool agc = true;
  unsigned manual = 32;
  unsigned level = 13;
  unsigned setpoint = 12;
  unsigned window = 16;
  double amplitude = 1.0;
  // the rule the canceller does not use, for comparison: a saturated sample that reaches an
  // engaged notch leaves as zero with the blank flag
  bool erase = false;
};

bool parse(int argc, char** argv, Options& options) {
  for (int k = 1; k < argc; k++) {
    std::string arg = argv[k];
    auto value = [&]() -> const char* { return k + 1 < argc ? argv[++k] : ""; };
    if (arg == "--analog") options.analog = value();
    else if (arg == "--out") options.out = value();
    else if (arg == "--push") options.push = std::strtoull(value(), nullptr, 0);
    else if (arg == "--no-notch") options.notches = false;
    else if (arg == "--manual") {
      options.agc = false;
      options.manual = static_cast<unsigned>(std::atoi(value()));
    } else if (arg == "--level") options.level = static_cast<unsigned>(std::atoi(value()));
    else if (arg == "--setpoint") options.setpoint = static_cast<unsigned>(std::atoi(value()));
    else if (arg == "--window") options.window = static_cast<unsigned>(std::atoi(value()));
    else if (arg == "--amplitude") options.amplitude = std::atof(value());
    else if (arg == "--erase-saturated") options.erase = true;
    else {
      std::fprintf(stderr, "acq_tone_snap: unknown option %s\n", arg.c_str());
      return false;
    }
  }
  return !options.analog.empty() && !options.out.empty();
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  if (!parse(argc, argv, options)) {
    std::fprintf(stderr, "usage: acq_tone_snap --analog FILE --out FILE [--push S] [--no-notch] [--manual G] "
                         "[--level L] [--setpoint N] [--window W] [--amplitude A] [--erase-saturated]\n");
    return 2;
  }
  std::vector<float> analog = kgsnap::read_floats(options.analog);
  const size_t span = kgm::capture_span(0);
  // the capture starts a few samples after the push, as in the trial
  const uint64_t first = options.push + 16;
  if (analog.size() / 2 < first + span) {
    std::fprintf(stderr, "acq_tone_snap: %s holds %zu samples, %llu needed\n", options.analog.c_str(),
                 analog.size() / 2, static_cast<unsigned long long>(first + span));
    return 1;
  }

  kgm::FeSettings fe_settings;
  fe_settings.agc_enable = options.agc;
  fe_settings.agc_manual = options.manual;
  fe_settings.agc_level = options.level;
  fe_settings.agc_setpoint = options.setpoint;
  fe_settings.agc_window = options.window;
  kgm::FrontEndModel fe(fe_settings);
  kgm::NotchShared shared;
  const uint32_t notch_ctrl = options.notches ? (1u | (6u << 4) | (4u << 8)) : 0u;
  kgm::NotchModel notch0(notch_ctrl, shared), notch1(notch_ctrl, shared);
  kgm::ReqSettings req_settings;
  req_settings.shift = 4;
  kgm::RequantizerModel requantizer(req_settings);

  // converter, front end, notches and requantizer, one sample at a time for the gain loop
  std::vector<kgm::BandSample> stream;
  const size_t total = first + span;
  stream.reserve(total);
  uint32_t floor = 0;
  unsigned saturated = 0;
  unsigned gain_low = 63, gain_high = 0;
  uint32_t req_scale = 0;
  for (size_t n = 0; n < total; n++) {
    unsigned word = fe.gain_word();
    uint8_t byte = kgsnap::quantize(options.amplitude * analog[2 * n], options.amplitude * analog[2 * n + 1], word);
    kgm::BandSample sample = fe.sample(byte);
    sample = kgm::notch_cascade(notch0, notch1, floor, sample);
    // a held sample leaves the engage state as it was during the sample
    bool empty = sample.flags & (kgm::FLAG_GAP | kgm::FLAG_BLANK);
    if (options.erase && (sample.flags & kgm::FLAG_SAT) && !empty && (notch0.engaged || notch1.engaged)) {
      sample.i = sample.q = 0;
      sample.flags |= kgm::FLAG_BLANK;
    }
    stream.push_back(sample);
    requantizer.code(sample);
    if (n == options.push) req_scale = requantizer.scale();
    if (n >= first) {
      int ci = byte & 0x8 ? (byte & 0xF) - 16 : byte & 0xF;
      int cq = byte & 0x80 ? (byte >> 4) - 16 : byte >> 4;
      saturated += (ci == -8 || ci == 7 || cq == -8 || cq == 7);
      gain_low = std::min(gain_low, word);
      gain_high = std::max(gain_high, word);
    }
  }

  // the trial's snapshot scale from the requantizer's scale at the push
  double level = 1280.0 / std::max(req_scale, 1u);
  uint32_t scale = static_cast<uint32_t>(std::min(std::lround(0x220 * 32.0 / level), 0xFFFFl));
  if (!options.notches) scale = 0x220;
  kgm::Capture snap = kgm::capture(stream, first, 0, kgm::centre_rate_word(0), scale);

  FILE* file = std::fopen(options.out.c_str(), "wb");
  if (!file) {
    std::fprintf(stderr, "acq_tone_snap: cannot write %s\n", options.out.c_str());
    return 1;
  }
  std::fwrite(snap.snapshot.data(), 1, snap.snapshot.size(), file);
  std::fclose(file);
  std::printf("{\"origin\": %.6f, \"req_scale\": %u, \"scale\": %u, \"clip_count\": %u, \"saturated\": %u, "
              "\"span\": %zu, \"gain_low\": %u, \"gain_high\": %u, \"notch0\": %u, \"notch1\": %u, "
              "\"ms_flags\": %u}\n",
              static_cast<double>(snap.origin) / 65536.0, req_scale, scale, snap.clip_count, saturated, span, gain_low,
              gain_high, notch0.status(), notch1.status(), snap.ms_flags_lo);
  return 0;
}
