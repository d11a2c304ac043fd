#include <algorithm>
#include <cmath>

#include "kg_model.h"

namespace kgm {

namespace {

constexpr unsigned kLength = 4096;
constexpr unsigned kOutputs = 512;
constexpr int64_t kFull = 524288;

int64_t floor_div(int64_t num, int64_t den) {
  int64_t q = num / den;
  if ((num % den != 0) && ((num < 0) != (den < 0))) q--;
  return q;
}

int64_t clamp(int64_t v, int64_t lo, int64_t hi) { return v < lo ? lo : (v > hi ? hi : v); }

int64_t sat22(int64_t v) { return clamp(v, -(1 << 21), (1 << 21) - 1); }

int64_t round16(int64_t v) { return clamp(floor_div(v + 32, 64), -32768, 32767); }

unsigned bit_length(uint64_t v) {
  unsigned bits = 0;
  while (v) {
    bits++;
    v >>= 1;
  }
  return bits;
}

uint64_t magnitude(int64_t v) { return static_cast<uint64_t>(v < 0 ? -v : v); }

int level(uint8_t nibble) {
  int code = (nibble & 0x8) ? static_cast<int>(nibble) - 16 : static_cast<int>(nibble);
  return 2 * code + 1;
}

struct Table {
  int c[256];
  int s[256];
  Table() {
    for (int t = 0; t < 256; t++) {
      c[t] = static_cast<int>(std::round(127.0 * std::cos(2.0 * M_PI * t / 256.0)));
      s[t] = static_cast<int>(std::round(127.0 * std::sin(2.0 * M_PI * t / 256.0)));
    }
  }
};

}  // namespace

ChirpWindow chirp_window(const std::vector<uint8_t>& snapshot, const std::vector<uint8_t>& code, unsigned rate,
                         uint32_t increment, unsigned delay) {
  static const Table table;
  const unsigned size = rate ? 16384 : 4096;
  const unsigned ms = rate ? 4 : 10;
  const size_t first = rate ? 0 : 6 * static_cast<size_t>(size);
  const unsigned group = rate ? 256 : 64;
  const unsigned phase = delay % size;

  ChirpWindow out;
  out.rate = rate;
  out.delay = phase;
  out.decimated.resize(64 * ms);
  out.segments.resize(ms + 1);
  out.alternates.resize(ms);
  unsigned segment = 0;
  for (unsigned n = 0; n < out.decimated.size(); n++) {
    int64_t re = 0, im = 0, head_re = 0, head_im = 0;
    int held = -1;
    for (unsigned j = 0; j < group; j++) {
      uint32_t k = n * group + j;
      if (k % size == phase) {
        held = static_cast<int>(segment);
        head_re = re;
        head_im = im;
        segment++;
      }
      size_t index = first + k;
      uint8_t byte = index < snapshot.size() ? snapshot[index] : 0;
      int i = level(byte & 0xF), q = level(byte >> 4);
      unsigned t = static_cast<uint32_t>(k * increment) >> 24;
      int sign = code[(k + size - phase) % size] ? -1 : 1;
      int64_t x_re = sign * (i * table.c[t] + q * table.s[t]);
      int64_t x_im = sign * (q * table.c[t] - i * table.s[t]);
      re += x_re;
      im += x_im;
      out.segments[segment].re += x_re;
      out.segments[segment].im += x_im;
    }
    if (held >= 0) {
      int64_t alt_re = 2 * head_re - re, alt_im = 2 * head_im - im;
      if (rate) {
        alt_re = floor_div(alt_re + 2, 4);
        alt_im = floor_div(alt_im + 2, 4);
      }
      out.alternates[held] = {alt_re, alt_im};
    }
    if (rate) {
      re = floor_div(re + 2, 4);
      im = floor_div(im + 2, 4);
    }
    out.decimated[n] = {re, im};
  }
  return out;
}

ChirpResult chirp_transform(const ChirpWindow& window) {
  ChirpResult out;
  const unsigned q_count = static_cast<unsigned>(window.decimated.size());
  const unsigned ms = q_count / 64;
  const unsigned group = window.rate ? 256 : 64;
  const unsigned size = window.rate ? 16384 : 4096;
  std::vector<Complex> y = window.decimated;
  const std::vector<Complex>& sums = window.segments;

  // segment sums, phase steps and the flip test
  uint64_t any = 0;
  for (const Complex& c : sums) any |= magnitude(c.re) | magnitude(c.im);
  unsigned shift = bit_length(any) > 14 ? bit_length(any) - 14 : 0;
  std::vector<Complex> step(ms + 1);
  int64_t total_re = 0, total_im = 0;
  for (unsigned s = 1; s <= ms; s++) {
    int64_t u = sums[s].re >> shift, v = sums[s].im >> shift;
    int64_t u0 = sums[s - 1].re >> shift, v0 = sums[s - 1].im >> shift;
    step[s] = {u * u0 + v * v0, v * u0 - u * v0};
    total_re += step[s].re;
    total_im += step[s].im;
  }
  // each boundary against the sum of the other steps, along it and across it
  int64_t lowest = 0, along = 0, across = 0;
  for (unsigned s = 1; s <= ms; s++) {
    int64_t ref_re = floor_div(total_re - step[s].re, 1 << 18);
    int64_t ref_im = floor_div(total_im - step[s].im, 1 << 18);
    int64_t re = floor_div(step[s].re, 1 << 14), im = floor_div(step[s].im, 1 << 14);
    int64_t t = re * ref_re + im * ref_im;
    int64_t q = im * ref_re - re * ref_im;
    out.flip_test.push_back(t);
    out.flip_across.push_back(q);
    along += t;
    across += q < 0 ? -q : q;
    if (t < lowest) {
      lowest = t;
      out.flip_boundary = s;
    }
  }
  out.flip = lowest < 0 && 2 * static_cast<int64_t>(ms) * lowest + across < 0 && 2 * (along - 2 * lowest) > 3 * across;
  if (!out.flip) out.flip_boundary = 0;
  if (out.flip) {
    unsigned held = (window.delay % size + (out.flip_boundary - 1) * size) / group;
    for (unsigned n = held + 1; n < q_count; n++) y[n] = {-y[n].re, -y[n].im};
    y[held] = window.alternates[out.flip_boundary - 1];
  }

  // normalization to 2^19
  uint64_t bits = 0;
  for (const Complex& v : window.decimated) bits |= magnitude(v.re) | magnitude(v.im);
  for (const Complex& v : window.alternates) bits |= magnitude(v.re) | magnitude(v.im);
  out.scale_bits = bit_length(bits);
  int up = 19 - static_cast<int>(out.scale_bits);

  // chirp filter and data inputs
  std::vector<Complex> filter(kLength), data(kLength);
  for (unsigned n = 0; n + 1 < q_count + kOutputs; n++) {
    int64_t i = static_cast<int64_t>(n) - static_cast<int64_t>(q_count) + 1;
    uint32_t angle = static_cast<uint32_t>(static_cast<uint64_t>(i * i) << 17);
    CordicOut r = cordic_rotate(kFull, 0, angle);
    filter[n] = {r.x, r.y};
  }
  for (unsigned n = 0; n < q_count; n++) {
    int64_t re = up >= 0 ? y[n].re * (1ll << up) : y[n].re >> -up;
    int64_t im = up >= 0 ? y[n].im * (1ll << up) : y[n].im >> -up;
    uint64_t wide = static_cast<uint64_t>(n);
    uint32_t angle = static_cast<uint32_t>((wide << 26) - ((wide * wide) << 17));
    CordicOut r = cordic_rotate(re, im, angle);
    data[n] = {r.x, r.y};
  }

  // three passes on the engine
  bool long_window = q_count > 256;
  std::vector<Complex> h = fft_engine(filter, false, 0x0FF, out.e_h);
  std::vector<Complex> g = fft_engine(data, false, long_window ? 0xFFC : 0xFF0, out.e_g);
  std::vector<Complex> product(kLength);
  for (unsigned k = 0; k < kLength; k++)
    product[k] = {sat22(floor_div(g[k].re * h[k].re - g[k].im * h[k].im + (1 << 18), 1 << 19)),
                  sat22(floor_div(g[k].re * h[k].im + g[k].im * h[k].re + (1 << 18), 1 << 19))};
  std::vector<Complex> inverse = fft_engine(product, true, long_window ? 0xE00 : 0xF00, out.e_i);

  // peak and interpolation
  out.outputs.assign(inverse.begin() + (q_count - 1), inverse.begin() + (q_count - 1 + kOutputs));
  out.powers.resize(kOutputs);
  for (unsigned j = 0; j < kOutputs; j++) {
    int64_t re = round16(out.outputs[j].re), im = round16(out.outputs[j].im);
    out.powers[j] = static_cast<uint32_t>(re * re + im * im);
    if (out.powers[j] > out.powers[out.peak]) out.peak = j;
  }
  out.delta = 0;
  if (out.peak > 0 && out.peak + 1 < kOutputs) {
    int64_t a = out.powers[out.peak - 1], b = out.powers[out.peak], c = out.powers[out.peak + 1];
    int64_t den = 2 * b - a - c;
    if (den != 0) {
      int64_t value = floor_div(128 * (c > a ? c - a : a - c), den);
      out.delta = static_cast<int>(c < a ? -value : value);
    }
  }
  out.offset = 1000 * (static_cast<int32_t>(out.peak) - 256) +
               static_cast<int32_t>(floor_div(125 * static_cast<int64_t>(out.delta) + 16, 32));
  return out;
}

}  // namespace kgm
