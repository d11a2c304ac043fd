#include <cmath>

#include "kg_model.h"

namespace kgm {

namespace {

constexpr int64_t kMax = (1 << 21) - 1;
constexpr int64_t kMin = -(1 << 21);

int64_t floor_div(int64_t num, int64_t den) {
  int64_t q = num / den;
  if ((num % den != 0) && ((num < 0) != (den < 0))) q--;
  return q;
}

int64_t sat(int64_t v) { return v > kMax ? kMax : (v < kMin ? kMin : v); }

int64_t halve(int64_t v) {
  int64_t low = floor_div(v, 2);
  return (((v % 4) + 4) % 4) == 3 ? low + 1 : low;
}

Complex stage(const Complex& v, bool halving) {
  if (halving) return {sat(halve(v.re)), sat(halve(v.im))};
  return {sat(v.re), sat(v.im)};
}

Complex add(const Complex& a, const Complex& b) { return {a.re + b.re, a.im + b.im}; }
Complex sub(const Complex& a, const Complex& b) { return {a.re - b.re, a.im - b.im}; }

// multiplies by -j forward and +j inverse
Complex rot(const Complex& v, bool inverse) {
  if (inverse) return {-v.im, v.re};
  return {v.im, -v.re};
}

unsigned bitrev(unsigned value, unsigned bits) {
  unsigned out = 0;
  for (unsigned i = 0; i < bits; i++) out |= ((value >> i) & 1u) << (bits - 1 - i);
  return out;
}

// twiddle e of a table of size B as the pair (c, s)
void twiddle(unsigned table, unsigned e, int64_t& c, int64_t& s) {
  auto cosine = [&](unsigned i) { return static_cast<int64_t>(std::floor(131072.0 * std::cos(2.0 * M_PI * i / table) + 0.5)); };
  auto sine = [&](unsigned i) { return static_cast<int64_t>(std::floor(131072.0 * std::sin(2.0 * M_PI * i / table) + 0.5)); };
  unsigned eighth = table / 8;
  unsigned octant = (8 * e) / table;
  unsigned r = e % eighth;
  unsigned ri = eighth - r;
  switch (octant) {
    case 0: c = cosine(r); s = sine(r); break;
    case 1: c = sine(ri); s = cosine(ri); break;
    case 2: c = -sine(r); s = cosine(r); break;
    case 3: c = -cosine(ri); s = sine(ri); break;
    case 4: c = -cosine(r); s = -sine(r); break;
    case 5: c = -sine(ri); s = -cosine(ri); break;
    case 6: c = sine(r); s = -cosine(r); break;
    default: c = cosine(ri); s = -sine(ri); break;
  }
}

Complex multiply(const Complex& v, unsigned table, unsigned e, bool inverse) {
  if (e == 0) return v;
  int64_t c, s;
  twiddle(table, e, c, s);
  if (inverse)
    return {sat(floor_div(v.re * c - v.im * s + (1 << 16), 1 << 17)), sat(floor_div(v.im * c + v.re * s + (1 << 16), 1 << 17))};
  return {sat(floor_div(v.re * c + v.im * s + (1 << 16), 1 << 17)), sat(floor_div(v.im * c - v.re * s + (1 << 16), 1 << 17))};
}

}  // namespace

std::vector<Complex> fft_engine(const std::vector<Complex>& input, bool inverse, uint32_t schedule,
                                unsigned& exponent) {
  unsigned size = static_cast<unsigned>(input.size());
  unsigned n = 0;
  while ((1u << n) < size) n++;
  unsigned lanes_m = size / 4;
  exponent = static_cast<unsigned>(__builtin_popcount(schedule & ((1u << n) - 1)));

  std::vector<std::vector<Complex>> lane(4, std::vector<Complex>(lanes_m));
  for (unsigned t = 0; t < lanes_m; t++)
    for (unsigned k = 0; k < 4; k++) lane[k][t] = input[4 * t + k];

  // lane stages
  for (unsigned s = 0; s + 2 < n; s++) {
    bool halving = (schedule >> s) & 1;
    unsigned span = lanes_m >> (s + 1);
    unsigned span_log = 0;
    while ((1u << span_log) < span) span_log++;
    for (unsigned k = 0; k < 4; k++) {
      std::vector<Complex>& y = lane[k];
      for (unsigned t = 0; t < lanes_m; t++) {
        if ((t >> span_log) & 1) continue;
        Complex a = y[t];
        Complex b = y[t + span];
        if ((s & 1) && (((t + span) >> (span_log + 1)) & 1)) b = rot(b, inverse);
        y[t] = stage(add(a, b), halving);
        y[t + span] = stage(sub(a, b), halving);
      }
      unsigned block = 4 * span;
      if ((s & 1) && block >= 16) {
        unsigned block_log = span_log + 2;
        for (unsigned t = 0; t < lanes_m; t++) {
          unsigned r = t % block;
          unsigned r1 = (r >> (block_log - 1)) & 1;
          unsigned r2 = (r >> (block_log - 2)) & 1;
          unsigned r3 = r % (block / 4);
          y[t] = multiply(y[t], block, r3 * (r1 + 2 * r2), inverse);
        }
      }
    }
  }

  // combine twiddles
  for (unsigned k = 1; k < 4; k++)
    for (unsigned t = 0; t < lanes_m; t++) lane[k][t] = multiply(lane[k][t], size, (k * bitrev(t, n - 2)) % size, inverse);

  // combine stages and output order
  bool halving_a = (schedule >> (n - 2)) & 1;
  bool halving_b = (schedule >> (n - 1)) & 1;
  std::vector<Complex> output(size);
  for (unsigned t = 0; t < lanes_m; t++) {
    Complex u0 = stage(add(lane[0][t], lane[2][t]), halving_a);
    Complex u1 = stage(add(lane[1][t], lane[3][t]), halving_a);
    Complex u2 = stage(sub(lane[0][t], lane[2][t]), halving_a);
    Complex u3 = stage(sub(lane[1][t], lane[3][t]), halving_a);
    Complex w = rot(u3, inverse);
    Complex z[4] = {stage(add(u0, u1), halving_b), stage(sub(u0, u1), halving_b), stage(add(u2, w), halving_b),
                    stage(sub(u2, w), halving_b)};
    for (unsigned k = 0; k < 4; k++) output[bitrev(4 * t + k, n)] = z[k];
  }
  return output;
}

}  // namespace kgm
