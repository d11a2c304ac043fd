#pragma once
#include <cmath>
#include <cstdint>
#include <cstddef>
#include <functional>
#include <vector>

#include "kg_check.h"

namespace kg {

// femtoseconds of one nominal 40.92 MHz sample clock
constexpr double kFemtoPerSecond = 1e15;
constexpr double kSampleRate = 40.92e6;
constexpr double kCoreRate = 450.12e6;

struct GainChange {
  uint64_t sample = 0;
  unsigned gain = 0;
};

// one band's front end: its own clock, a valid pattern and a sample file
class FeDriver {
 public:
  int band = 0;
  double clock_hz = kSampleRate;
  // bursts of back-to-back samples, spaced so the mean rate stays at 40.92 Msps
  unsigned burst = 1;
  // mean sample rate offered, 1.0 is 40.92 Msps; above 1.0 overruns the port
  double rate_scale = 1.0;
  bool loop = true;
  bool enabled = false;
  bool in_reset = false;
  // the core reset holds the write side too
  bool core_hold = false;
  // keep fe_valid asserted while the port is in reset
  bool valid_in_reset = false;
  std::vector<uint8_t> samples;
  size_t position = 0;
  uint64_t delivered = 0;
  uint64_t delivered_total = 0;
  uint64_t edges = 0;
  unsigned gain = 0;
  std::vector<GainChange> gain_log;
  // analog I and Q levels at gain 32, interleaved; when set they replace samples and are
  // quantized at the gain word the port drives, as the front end would
  std::vector<float> analog;
  // when set, gives the sample offered with fe_clk edge number edge, in place of the file
  std::function<uint8_t(uint64_t edge)> source;
  // no sample is offered at or past this position of the file
  size_t end = SIZE_MAX;
  // every sample the port took, in order, while record is set
  bool record = false;
  std::vector<uint8_t> taken;

  uint64_t half_period_fs() const {
    uint64_t half = static_cast<uint64_t>(kFemtoPerSecond / clock_hz / 2.0 + 0.5);
    return half ? half : 1;
  }

  // the port leaves reset on the third edge after the release and takes the sample of the next
  unsigned edges_after_reset = 3;

  void restart_count() {
    delivered = 0;
    skip_ = edges_after_reset;
  }

  // the last rising edge took a sample
  bool accepted_last() const { return accepted_last_; }

  // before the rising edge: take the sample on the port
  template <class Top>
  void pre_edge(Top* top) {
    edges++;
    bool held = in_reset || core_hold;
    bool open = !held && skip_ == 0;
    if (!held && skip_ > 0) skip_--;
    accepted_last_ = valid_ && open;
    if (valid_ && open) {
      delivered++;
      delivered_total++;
      if (record) taken.push_back(offered_);
    }
    if (valid_) {
      position++;
      size_t length = analog.empty() ? samples.size() : analog.size() / 2;
      if (position >= length && loop) position = 0;
    }
    unsigned word = (static_cast<unsigned>(top->fe_gain) >> (6 * band)) & 0x3F;
    if (word != gain || gain_log.empty()) {
      gain = word;
      gain_log.push_back({delivered_total, word});
    }
  }

  template <class Top>
  void post_edge(Top* top) {
    credit_ += rate_scale * kSampleRate / clock_hz;
    size_t length = analog.empty() ? samples.size() : analog.size() / 2;
    bool have = (source ? true : (length > 0 && position < length)) && position < end;
    bool want;
    if (burst <= 1) {
      want = credit_ >= 1.0;
    } else {
      if (run_ == 0 && credit_ >= static_cast<double>(burst)) run_ = burst;
      want = run_ > 0;
    }
    valid_ = enabled && have && want && (!in_reset || valid_in_reset);
    if (valid_) {
      credit_ -= 1.0;
      if (run_ > 0) run_--;
    }
    if (credit_ > 4.0 * burst + 4.0) credit_ = 4.0 * burst + 4.0;
    uint8_t sample = 0;
    if (source) sample = source(edges + 1);
    else if (have && !analog.empty()) sample = quantize(analog[2 * position], analog[2 * position + 1], gain);
    else if (have) sample = samples[position];
    offered_ = sample;
    set_bits(top->fe_valid, band, 1, valid_ ? 1 : 0);
    set_bits(top->fe_i, band * 4, 4, sample & 0xF);
    set_bits(top->fe_q, band * 4, 4, sample >> 4);
  }

  // amplitude gain of a gain word, 0.5 dB per step about 32
  static double gain_law(unsigned word) { return std::pow(10.0, (static_cast<double>(word) - 32.0) * 0.5 / 20.0); }

  // levels to a 4-bit code pair, saturating at -8 and +7 as the generator quantizes
  static uint8_t quantize(float i, float q, unsigned word) {
    double g = gain_law(word);
    auto code = [g](float x) {
      double c = std::floor(static_cast<double>(x) * g / 2.0);
      c = c < -8.0 ? -8.0 : (c > 7.0 ? 7.0 : c);
      return static_cast<unsigned>(static_cast<int>(c)) & 0xF;
    };
    return static_cast<uint8_t>(code(i) | (code(q) << 4));
  }

 private:
  uint8_t offered_ = 0;
  unsigned skip_ = 0;
  bool accepted_last_ = false;
  double credit_ = 0.0;
  unsigned run_ = 0;
  bool valid_ = false;

  template <class Field>
  static void set_bits(Field& field, int lsb, int width, unsigned value) {
    uint64_t mask = ((1ull << width) - 1) << lsb;
    uint64_t word = static_cast<uint64_t>(field);
    word = (word & ~mask) | ((static_cast<uint64_t>(value) << lsb) & mask);
    field = static_cast<Field>(word);
  }
};

}  // namespace kg
