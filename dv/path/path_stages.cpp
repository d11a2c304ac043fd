// The band samples of one analog file through the models of the front end, the canceller and
// the resampler, with the output of every stage written for the loss study. The converter is
// the bench's, at the gain word the front-end model held five samples earlier, as at the port.
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "../units/acq/acq_snap_util.h"
#include "kg_model.h"

namespace {

struct Options {
  std::string analog;
  std::string out;
  uint64_t push = 102300;
  bool agc = true;
  bool notches = true;
  unsigned gain_delay = 5;
  unsigned scale = 0x220;
};

int code_of(unsigned nibble) { return (nibble & 0x8) ? static_cast<int>(nibble) - 16 : static_cast<int>(nibble); }

template <typename T>
bool write_values(const std::string& path, const std::vector<T>& values) {
  FILE* file = std::fopen(path.c_str(), "wb");
  if (!file) return false;
  size_t put = std::fwrite(values.data(), sizeof(T), values.size(), file);
  std::fclose(file);
  return put == values.size();
}

bool parse(int argc, char** argv, Options& options) {
  for (int k = 1; k < argc; k++) {
    std::string arg = argv[k];
    auto value = [&]() -> const char* { return k + 1 < argc ? argv[++k] : "0"; };
    if (arg == "--analog") options.analog = value();
    else if (arg == "--out") options.out = value();
    else if (arg == "--push") options.push = std::strtoull(value(), nullptr, 0);
    else if (arg == "--manual") options.agc = false;
    else if (arg == "--no-notch") options.notches = false;
    else if (arg == "--gain-delay") options.gain_delay = static_cast<unsigned>(std::atoi(value()));
    else if (arg == "--scale") options.scale = static_cast<unsigned>(std::strtoul(value(), nullptr, 0));
    else {
      std::fprintf(stderr, "path_stages: unknown option %s\n", arg.c_str());
      return false;
    }
  }
  return !options.analog.empty() && !options.out.empty();
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  if (!parse(argc, argv, options)) {
    std::fprintf(stderr, "usage: path_stages --analog FILE --out PREFIX [--push S] [--manual] [--no-notch] "
                         "[--gain-delay N] [--scale S]\n");
    return 2;
  }
  std::vector<float> analog = kgsnap::read_floats(options.analog);
  const size_t span = kgm::capture_span(0);
  const uint64_t first = options.push + 16;
  const size_t total = first + span;
  if (analog.size() / 2 < total) {
    std::fprintf(stderr, "path_stages: %s holds %zu samples, %zu needed\n", options.analog.c_str(), analog.size() / 2,
                 total);
    return 1;
  }

  kgm::FeSettings fe_settings;
  fe_settings.agc_enable = options.agc;
  kgm::FrontEndModel fe(fe_settings);
  const uint32_t notch_ctrl = options.notches ? (1u | (6u << 4) | (4u << 8)) : 0u;
  kgm::NotchModel notch0(notch_ctrl, kgm::NotchShared()), notch1(notch_ctrl, kgm::NotchShared());
  uint32_t floor = 0;

  // converter, front end and canceller
  std::vector<kgm::BandSample> fe_out, ic_out;
  fe_out.reserve(total);
  ic_out.reserve(total);
  std::vector<int8_t> levels;
  levels.reserve(2 * span);
  std::vector<unsigned> gains(1, fe.gain_word());
  unsigned gain_low = 63, gain_high = 0, saturated = 0;
  for (size_t n = 0; n < total; n++) {
    unsigned word = gains[n >= options.gain_delay ? n - options.gain_delay : 0];
    uint8_t byte = kgsnap::quantize(analog[2 * n], analog[2 * n + 1], word);
    kgm::BandSample sample = fe.sample(byte);
    gains.push_back(fe.gain_word());
    fe_out.push_back(sample);
    ic_out.push_back(kgm::notch_cascade(notch0, notch1, floor, sample));
    if (n >= first) {
      int ci = code_of(byte & 0xF), cq = code_of(byte >> 4);
      levels.push_back(static_cast<int8_t>(2 * ci + 1));
      levels.push_back(static_cast<int8_t>(2 * cq + 1));
      saturated += (ci == -8 || ci == 7 || cq == -8 || cq == 7);
      gain_low = std::min(gain_low, word);
      gain_high = std::max(gain_high, word);
    }
  }

  std::vector<int16_t> fe_part, ic_part;
  fe_part.reserve(2 * span);
  ic_part.reserve(2 * span);
  for (size_t n = first; n < total; n++) {
    fe_part.push_back(static_cast<int16_t>(fe_out[n].i));
    fe_part.push_back(static_cast<int16_t>(fe_out[n].q));
    ic_part.push_back(static_cast<int16_t>(ic_out[n].i));
    ic_part.push_back(static_cast<int16_t>(ic_out[n].q));
  }

  // resampler before the requantizer, as the model's capture forms it
  const uint32_t freq = kgm::centre_rate_word(0);
  std::vector<int> mi(span), mq(span);
  for (size_t n = 0; n < span; n++)
    kgm::mixer(ic_out[first + n].i, ic_out[first + n].q, static_cast<uint32_t>(n * freq), mi[n], mq[n]);
  const size_t intermediate = (span - 10) / 5 + 1;
  std::vector<int> xi(intermediate, 0), xq(intermediate, 0);
  for (size_t k = 0; k < intermediate; k++)
    for (unsigned t = 0; t < 10; t++) {
      xi[k] += mi[5 * k + t];
      xq[k] += mq[5 * k + t];
    }
  std::vector<int32_t> x(2 * intermediate);
  for (size_t k = 0; k < intermediate; k++) {
    x[2 * k] = xi[k];
    x[2 * k + 1] = xq[k];
  }
  std::vector<int32_t> v0(2 * 65536);
  for (uint64_t j = 0; j < 65536; j++) {
    uint64_t position = 65536 + j * 130944;
    uint64_t i = position >> 16;
    unsigned mu = static_cast<unsigned>(position & 0xFFFF);
    v0[2 * j] = kgm::farrow(xi[i - 1], xi[i], xi[i + 1], xi[i + 2], mu);
    v0[2 * j + 1] = kgm::farrow(xq[i - 1], xq[i], xq[i + 1], xq[i + 2], mu);
  }

  kgm::Capture snap = kgm::capture(ic_out, first, 0, freq, options.scale);

  bool ok = write_values(options.out + ".adc", levels) && write_values(options.out + ".fe", fe_part) &&
            write_values(options.out + ".ic", ic_part) && write_values(options.out + ".x", x) &&
            write_values(options.out + ".v0", v0) &&
            write_values(options.out + ".snap", snap.snapshot);
  if (!ok) {
    std::fprintf(stderr, "path_stages: cannot write %s.*\n", options.out.c_str());
    return 1;
  }
  std::printf("{\"first\": %llu, \"origin\": %.6f, \"scale\": %u, \"clip_count\": %u, \"saturated\": %u, "
              "\"gain_low\": %u, \"gain_high\": %u, \"dc_i\": %d, \"dc_q\": %d, \"notch0\": %u, \"notch1\": %u}\n",
              static_cast<unsigned long long>(first), static_cast<double>(snap.origin) / 65536.0, options.scale,
              snap.clip_count, saturated, gain_low, gain_high, fe.dc_i, fe.dc_q, notch0.status(), notch1.status());
  return 0;
}
