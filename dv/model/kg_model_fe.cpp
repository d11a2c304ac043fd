#include <algorithm>
#include <cstdlib>

#include "kg_model.h"

namespace kgm {

namespace {

int code_of(unsigned nibble) { return (nibble & 0x8) ? static_cast<int>(nibble) - 16 : static_cast<int>(nibble); }

int64_t clamp64(int64_t v, int64_t lo, int64_t hi) { return v < lo ? lo : (v > hi ? hi : v); }

// sign-extend the low bits of a value
int64_t sext(int64_t v, unsigned bits) {
  uint64_t mask = (1ull << bits) - 1;
  uint64_t u = static_cast<uint64_t>(v) & mask;
  if (u >> (bits - 1)) u |= ~mask;
  return static_cast<int64_t>(u);
}

}  // namespace

FrontEndModel::FrontEndModel(const FeSettings& settings) : settings_(settings) {
  if (!settings_.agc_enable) agc_acc = (settings_.agc_manual & 0x3F) << 8;
}

void FrontEndModel::start_histogram() {
  for (unsigned k = 0; k < 16; k++) hist_i[k] = hist_q[k] = 0;
  hist_left_ = 1ull << std::min(settings_.hist_window, 24u);
  hist_busy = true;
  hist_done = false;
}

BandSample FrontEndModel::sample(uint8_t codes) {
  int ci = code_of(codes & 0xF), cq = code_of(codes >> 4);

  // histogram and AGC count on the raw codes
  if (hist_busy) {
    hist_i[ci + 8] = (hist_i[ci + 8] + 1) & 0x1FFFFFF;
    hist_q[cq + 8] = (hist_q[cq + 8] + 1) & 0x1FFFFFF;
    if (--hist_left_ == 0) {
      hist_busy = false;
      hist_done = true;
    }
  }
  if (settings_.agc_enable) {
    int li = 2 * ci + 1, lq = 2 * cq + 1;
    agc_window_count_ += (std::abs(li) >= static_cast<int>(settings_.agc_level)) ? 1 : 0;
    agc_window_count_ += (std::abs(lq) >= static_cast<int>(settings_.agc_level)) ? 1 : 0;
    agc_window_sats_ += (std::abs(li) == 15 ? 1 : 0) + (std::abs(lq) == 15 ? 1 : 0);
    unsigned window = std::min(std::max(settings_.agc_window, 4u), 20u);
    if (++agc_window_samples_ == (1u << window)) {
      int64_t error = clamp64(static_cast<int64_t>(agc_window_count_) - settings_.agc_setpoint, -32768, 32767);
      // fast attack: sixteen gain steps after a window with a sixteenth of its levels saturated
      int64_t limit = agc_window_sats_ >= (1u << (window - 3)) ? 4096 : 256;
      int64_t step = clamp64(error * settings_.agc_gain, -limit, limit);
      agc_acc = static_cast<uint32_t>(clamp64(static_cast<int64_t>(agc_acc) - step, 0, 16383));
      agc_count = agc_window_count_;
      agc_window_count_ = 0;
      agc_window_sats_ = 0;
      agc_window_samples_ = 0;
    }
  }

  bool saturated = ci == -8 || ci == 7 || cq == -8 || cq == 7;
  return process(2 * ci + 1, 2 * cq + 1, false, saturated);
}

BandSample FrontEndModel::gap() { return process(0, 0, true, false); }

BandSample FrontEndModel::process(int level_i, int level_q, bool is_gap, bool saturated) {
  samples++;
  BandSample out;
  if (is_gap) out.flags |= FLAG_GAP;
  if (saturated) {
    out.flags |= FLAG_SAT;
    sats++;
  }

  // blanking with hold-off
  bool blanked = false;
  if (settings_.blank_enable) {
    int magnitude = std::abs(level_i) + std::abs(level_q);
    bool trigger = magnitude >= static_cast<int>(settings_.blank_threshold);
    blanked = trigger || hold != 0;
    if (trigger) hold = settings_.blank_holdoff & 0xFFFF;
    else if (hold != 0) hold--;
  } else {
    hold = 0;
  }
  if (blanked) {
    level_i = level_q = 0;
    out.flags |= FLAG_BLANK;
    blanks++;
  }

  // DC removal
  unsigned shift = std::min(settings_.dc_shift, 20u);
  int32_t* estimate[2] = {&dc_i, &dc_q};
  int levels[2] = {level_i, level_q};
  int y[2];
  for (int part = 0; part < 2; part++) {
    int64_t d = *estimate[part];
    int64_t rounded = (d + (1 << 12)) >> 13;
    y[part] = (is_gap || blanked) ? 0 : static_cast<int>(clamp64(8 * levels[part] - rounded, -127, 127));
    if (settings_.dc_enable && !(out.flags & (FLAG_GAP | FLAG_SAT | FLAG_BLANK))) {
      int64_t difference = sext((static_cast<int64_t>(levels[part]) << 16) - d, 23);
      *estimate[part] = static_cast<int32_t>(sext(d + (difference >> shift), 22));
    }
    if (!settings_.dc_enable) *estimate[part] = 0;
  }
  out.i = y[0];
  out.q = y[1];
  return out;
}

uint8_t RequantizerModel::code(const BandSample& sample) {
  int64_t scale = acc >> 12;
  int64_t z[2] = {sample.i * scale, sample.q * scale};
  int c[2];
  for (int part = 0; part < 2; part++) c[part] = static_cast<int>(clamp64(z[part] >> 9, -8, 7));
  if (!settings_.freeze && !(sample.flags & (FLAG_GAP | FLAG_BLANK))) {
    int64_t magnitude = std::llabs(z[0]) + std::llabs(z[1]);
    int64_t difference = sext((static_cast<int64_t>(settings_.target & 0xFFFF) << 4) - magnitude, 22);
    acc = static_cast<uint32_t>(clamp64(static_cast<int64_t>(acc) + (difference >> (settings_.shift & 0xF)), 0,
                                        (1 << 24) - 1));
  }
  return static_cast<uint8_t>((c[0] & 0xF) | ((c[1] & 0xF) << 4));
}

BandStream band_stream(const std::vector<uint8_t>& delivered, FrontEndModel& fe, RequantizerModel& requantizer,
                       NotchModel* notch0, NotchModel* notch1) {
  BandStream out;
  out.stream.reserve(delivered.size());
  out.codes.reserve(delivered.size());
  out.flags.reserve(delivered.size());
  NotchModel idle0(0, NotchShared()), idle1(0, NotchShared());
  uint32_t floor = 0;
  for (uint8_t byte : delivered) {
    BandSample sample = fe.sample(byte);
    if (notch0 || notch1) sample = notch_cascade(notch0 ? *notch0 : idle0, notch1 ? *notch1 : idle1, floor, sample);
    out.stream.push_back(sample);
    out.codes.push_back(requantizer.code(sample));
    out.flags.push_back(static_cast<uint8_t>(sample.flags));
  }
  return out;
}

}  // namespace kgm
