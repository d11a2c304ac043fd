#pragma once
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "kg_model.h"
#include "kg_regs.h"

namespace kgdop {

constexpr double kBandRate = 40.92e6;
constexpr double kTwo32 = 4294967296.0;
constexpr double kRatePerHz = kTwo32 / kBandRate;
constexpr uint32_t kEpochPeriod = 40920;
constexpr uint64_t kFirstStartBlock = 4;
constexpr double kDumpTime = 1e-3;
constexpr double kPllBandwidth = 15.0;
constexpr double kDllBandwidth = 1.0;
constexpr unsigned kEarly = 8;
constexpr unsigned kVeryEarly = 16;
// epochs before this one hold the carrier loop's settling from the start and are not counted
constexpr uint32_t kFirstCountedEpoch = 20;
constexpr unsigned kLogEvery = 5;
constexpr double kCn0Margin = 3.0;
constexpr double kSigmas = 4.0;

// one line of a band file's .sats table
struct Satellite {
  unsigned prn = 0;
  double cn0 = 0, doppler = 0, delay = 0, code_rate = 0, phase = 0;

  double chips_at(double n) const {
    double chips = std::fmod((n - delay) / kBandRate * code_rate, 1023.0);
    return chips < 0 ? chips + 1023.0 : chips;
  }
  double cycles_at(double n) const { return doppler * n / kBandRate + phase / (2.0 * M_PI); }
};

inline std::vector<Satellite> read_sats(const std::string& path) {
  std::vector<Satellite> sats;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    Satellite sat;
    if (!(fields >> sat.prn >> sat.cn0 >> sat.doppler >> sat.delay >> sat.code_rate >> sat.phase)) return {};
    sats.push_back(sat);
  }
  return sats;
}

inline uint32_t rate_word(double per_second) {
  return static_cast<uint32_t>(static_cast<int32_t>(std::llround(per_second * kRatePerHz)));
}

inline double word_hz(uint32_t word) { return static_cast<int32_t>(word) / kRatePerHz; }

// the ring as the top-level test sets it: DC removal, blanking and AGC off at gain 32, and the
// requantizer frozen at scale 32, so that the ring holds the port's codes
inline kgm::BandStream ring_stream(const std::vector<uint8_t>& samples) {
  kgm::FeSettings fe_settings;
  fe_settings.dc_enable = false;
  kgm::FrontEndModel front_end(fe_settings);
  kgm::ReqSettings req_settings;
  req_settings.shift = 8;
  req_settings.freeze = true;
  kgm::RequantizerModel requantizer(req_settings);
  requantizer.set_scale(32);
  return kgm::band_stream(samples, front_end, requantizer);
}

// a host start with the truth's phases and rates at the first sample of the channel's block
inline kgm::LaneStart start_from_truth(const Satellite& sat, unsigned channel) {
  kgm::LaneStart start;
  start.channel = channel;
  start.block = kFirstStartBlock + channel;
  start.early = kEarly;
  start.very_early = kVeryEarly;
  double first = static_cast<double>(start.block << 11);
  double chips = sat.chips_at(first);
  double whole = std::floor(chips);
  start.code_phase = (static_cast<uint64_t>(whole) << 32) | static_cast<uint64_t>(std::floor((chips - whole) * kTwo32));
  start.code_rate = rate_word(sat.code_rate);
  start.carr_rate = rate_word(sat.doppler);
  double cycles = sat.cycles_at(first);
  start.carr_phase = static_cast<uint32_t>(std::llround((cycles - std::floor(cycles)) * kTwo32));
  return start;
}

// the code aiding ratio of L1 C/A, 1.023 MHz over 1575.42 MHz
inline uint32_t aiding_ratio() { return static_cast<uint32_t>(std::llround(kTwo32 / 1540.0)); }

// noise bandwidth of the sampled third-order loop with its poles at -w0, the update of dump k
// setting the rate of dump k + 2 and each dump seeing the mean phase of its millisecond
inline double sampled_bandwidth(double w0) {
  const int steps = 20000;
  std::vector<double> rate(steps + 3, 0.0);
  double phase = 0, c1 = 0, c2 = 0, sum = 0;
  for (int k = 0; k < steps; k++) {
    double replica = phase + 0.5 * kDumpTime * rate[k];
    phase += kDumpTime * rate[k];
    double error = (k == 0 ? 1.0 : 0.0) - replica;
    c2 += w0 * w0 * w0 * kDumpTime * kDumpTime * error;
    c1 += c2 + 3.0 * w0 * w0 * kDumpTime * error;
    rate[k + 2] = c1 + 3.0 * w0 * error;
    sum += replica * replica;
  }
  return sum / (2.0 * kDumpTime);
}

inline uint32_t coefficient(double gain) {
  int shift = 0;
  while (gain * std::ldexp(1.0, shift + 1) < 65535.0 && shift < 31) shift++;
  return KG_TRK_COEF(static_cast<uint32_t>(std::llround(gain * std::ldexp(1.0, shift))), shift);
}

// tracking registers: the 15 Hz PLL of target 3 with Costas discriminators, PLL mode after the
// first dump, and a first-order 1 Hz DLL; log2_window sets the C/N0 window, and the loss
// counter is set to its largest value so that the windows are read, not acted on
inline kgm::TrkSettings trk_settings(unsigned log2_window) {
  kgm::TrkSettings settings;
  double w0 = kPllBandwidth * 32.0 / 33.0;
  for (int i = 0; i < 4; i++) w0 *= kPllBandwidth / sampled_bandwidth(w0);
  settings.ctrl = 0;
  settings.mode = (500u << 16) | 1u;
  settings.cn0_ctrl = (255u << 8) | (log2_window & 0xF);
  settings.coef[0] = coefficient(3.0 * w0 * kRatePerHz);
  settings.coef[1] = coefficient(3.0 * w0 * w0 * kDumpTime * kRatePerHz);
  settings.coef[2] = coefficient(w0 * w0 * w0 * kDumpTime * kDumpTime * kRatePerHz);
  settings.coef[5] = coefficient(4.0 * kDllBandwidth * kRatePerHz);
  return settings;
}

// thermal code jitter of the normalized early-minus-late DLL in chips, spacing d chips
inline double dll_sigma(double cn0_dbhz, double spacing) {
  double cn0 = std::pow(10.0, cn0_dbhz / 10.0);
  return std::sqrt(kDllBandwidth * spacing / (2.0 * cn0) * (1.0 + 2.0 / ((2.0 - spacing) * kDumpTime * cn0)));
}

// the spread of the mean of a first-order loop's error over a window of the given length,
// against the error's own sigma (an exponential correlation of time constant 1 / (4 Bn))
inline double mean_factor(double window_s) {
  double x = window_s * 4.0 * kDllBandwidth;
  return std::sqrt(2.0 / (x * x) * (x - 1.0 + std::exp(-x)));
}

inline double wrap_chips(double chips) {
  chips = std::fmod(chips, 1023.0);
  if (chips >= 511.5) chips -= 1023.0;
  if (chips < -511.5) chips += 1023.0;
  return chips;
}

struct ChannelResult {
  double mean_chips = 0, bound_chips = 0, slope_chips_per_s = 0, cn0 = 0;
  unsigned lock = 0, counted = 0, missing = 0;
  std::vector<std::string> failures;
};

// Logs one channel's measurement records against the truth and judges the end of the run.
// Code rate words are split as R_code0 + floor(dc A / 2^32) + loop word (trk.rst step 8), so
// the loop word is what the rates hold beyond the carrier aiding. A short run judges only the
// code phase against the truth, because its C/N0 window is shorter than the reset value and
// the phase-lock indicator has not settled at 35 dB-Hz.
inline ChannelResult judge_channel(const char* name, unsigned channel, const Satellite& sat,
                                   const kgm::LaneStart& start, const std::map<uint32_t, kgm::Record>& records,
                                   uint32_t last_epoch, bool short_run) {
  ChannelResult result;
  const uint32_t aiding = aiding_ratio();
  double sum = 0, sum_t = 0, sum_tt = 0, sum_te = 0;
  double spacing = 2.0 * kEarly / 16.0;
  for (uint32_t epoch = 1; epoch <= last_epoch; epoch++) {
    auto found = records.find(epoch);
    if (found == records.end()) {
      if (epoch >= kFirstCountedEpoch) result.missing++;
      continue;
    }
    const kgm::Record& record = found->second;
    double n = static_cast<double>(epoch) * kEpochPeriod;
    double chips = (record[5] & 0xFFFF) + record[4] / kTwo32;
    double error = wrap_chips(chips - sat.chips_at(n));
    uint32_t carr_rate = record[8], code_rate = record[9];
    int64_t dc = static_cast<int64_t>(static_cast<int32_t>(carr_rate)) - static_cast<int32_t>(start.carr_rate);
    dc = std::min<int64_t>(std::max<int64_t>(dc, INT32_MIN), INT32_MAX);
    uint32_t aided = start.code_rate + static_cast<uint32_t>(static_cast<int64_t>((static_cast<__int128>(dc) * aiding) >> 32));
    int32_t loop_word = static_cast<int32_t>(code_rate - aided);
    double code_error_hz = word_hz(code_rate) - sat.code_rate;
    double aided_error_hz = word_hz(aided) - sat.code_rate;
    double carr_error_hz = word_hz(carr_rate) - sat.doppler;
    unsigned cn0_word = record[10] & 0xFFFF, lock = (record[10] >> 16) & 0xFF;
    if (epoch % kLogEvery == 0 || epoch == last_epoch)
      std::printf("%s: ch %u prn %2u %+6.0f Hz %2.0f dB-Hz epoch %3u: code error %+.4f chips, code rate %+.4f "
                  "chips/s, aided %+.4f, loop word %+d (%+.4f chips/s), carrier rate %+.3f Hz, C/N0 %.2f, lock 0x%02x\n",
                  name, channel, sat.prn, sat.doppler, sat.cn0, epoch, error, code_error_hz, aided_error_hz, loop_word,
                  loop_word / kRatePerHz, carr_error_hz, cn0_word / 256.0, lock);
    if (epoch >= kFirstCountedEpoch) {
      double t = epoch * kDumpTime;
      sum += error;
      sum_t += t;
      sum_tt += t * t;
      sum_te += t * error;
      result.counted++;
    }
    if (epoch == last_epoch) {
      result.cn0 = cn0_word / 256.0;
      result.lock = lock;
    }
  }
  char text[240];
  if (result.counted >= 2) {
    double count = result.counted;
    result.mean_chips = sum / count;
    result.slope_chips_per_s = (count * sum_te - sum_t * sum) / (count * sum_tt - sum_t * sum_t);
  }
  double window = (last_epoch - kFirstCountedEpoch + 1) * kDumpTime;
  result.bound_chips = kSigmas * dll_sigma(sat.cn0, spacing) * mean_factor(window);
  std::printf("%s: ch %u prn %2u %+6.0f Hz %2.0f dB-Hz: mean code error %+.4f chips (bound %.4f) over %u epochs, "
              "drift %+.4f chips/s, C/N0 %.2f dB-Hz, lock 0x%02x\n",
              name, channel, sat.prn, sat.doppler, sat.cn0, result.mean_chips, result.bound_chips, result.counted,
              result.slope_chips_per_s, result.cn0, result.lock);

  if (result.missing || result.counted == 0) {
    std::snprintf(text, sizeof text, "channel %u: %u counted epochs without a latched record", channel, result.missing);
    result.failures.push_back(text);
  }
  if (!short_run && !(std::fabs(result.cn0 - sat.cn0) <= kCn0Margin)) {
    std::snprintf(text, sizeof text, "channel %u (%+.0f Hz, %.0f dB-Hz): C/N0 estimate %.2f dB-Hz", channel,
                  sat.doppler, sat.cn0, result.cn0);
    result.failures.push_back(text);
  }
  if (!short_run && (result.lock & (KG_LOCK_CODE | KG_LOCK_PHASE | KG_LOCK_TRACKING)) !=
                        (KG_LOCK_CODE | KG_LOCK_PHASE | KG_LOCK_TRACKING)) {
    std::snprintf(text, sizeof text, "channel %u (%+.0f Hz, %.0f dB-Hz): lock flags 0x%02x, CODE_LOCK, PHASE_LOCK "
                  "and TRACKING expected", channel, sat.doppler, sat.cn0, result.lock);
    result.failures.push_back(text);
  }
  if (!(std::fabs(result.mean_chips) <= result.bound_chips)) {
    std::snprintf(text, sizeof text, "channel %u (%+.0f Hz, %.0f dB-Hz): mean code error %+.4f chips, bound %.4f",
                  channel, sat.doppler, sat.cn0, result.mean_chips, result.bound_chips);
    result.failures.push_back(text);
  }
  return result;
}

}  // namespace kgdop
