#include <algorithm>
#include <cmath>

#include "kg_model.h"

namespace kgm {

namespace {

int64_t floor_div(int64_t num, int64_t den) {
  int64_t q = num / den;
  if ((num % den != 0) && ((num < 0) != (den < 0))) q--;
  return q;
}

struct SineTable {
  int s[256];
  SineTable() {
    for (int p = 0; p < 256; p++) s[p] = static_cast<int>(std::lround(127.0 * std::sin(2.0 * M_PI * (p + 0.5) / 256.0)));
  }
};

}  // namespace

uint32_t centre_rate_word(int32_t hz) {
  return static_cast<uint32_t>(floor_div(256ll * hz * 6878665ll + (1ll << 23), 1ll << 24));
}

void mixer(int i, int q, uint32_t phase, int& mi, int& mq) {
  static const SineTable table;
  unsigned p = phase >> 24;
  int s = table.s[p];
  int c = table.s[(p + 64) & 255];
  mi = static_cast<int>(floor_div(static_cast<int64_t>(i) * c + static_cast<int64_t>(q) * s + 64, 128));
  mq = static_cast<int>(floor_div(static_cast<int64_t>(q) * c - static_cast<int64_t>(i) * s + 64, 128));
}

int farrow(int a, int b, int c, int d, unsigned mu) {
  int64_t c0 = 6 * static_cast<int64_t>(b);
  int64_t c1 = -2 * static_cast<int64_t>(a) - 3 * b + 6 * c - d;
  int64_t c2 = 3 * static_cast<int64_t>(a) - 6 * b + 3 * c;
  int64_t c3 = -static_cast<int64_t>(a) + 3 * b - 3 * c + d;
  int64_t v2 = c2 + ((c3 * mu) >> 16);
  int64_t v1 = c1 + ((v2 * mu) >> 16);
  return static_cast<int>(c0 + ((v1 * mu) >> 16));
}

size_t capture_span(unsigned rate) {
  // the last snapshot sample reads x(i + 2), which sums band samples up to R (i + 2) + D - 1
  uint64_t step = rate ? 81840 : 130944;
  uint64_t position = 65536 + 65535ull * step;
  uint64_t i = position >> 16;
  unsigned r = rate ? 2 : 5, d = rate ? 2 : 10;
  return static_cast<size_t>(r * (i + 2) + d);
}

Capture capture(const std::vector<BandSample>& stream, uint64_t first, unsigned rate, uint32_t freq, uint32_t scale) {
  Capture out;
  const unsigned r = rate ? 2 : 5, d = rate ? 2 : 10;
  const uint64_t step = rate ? 81840 : 130944;
  const size_t span = capture_span(rate);
  out.origin = (first << 16) + (rate ? 0x28000 : 0x98000);

  // mixer
  std::vector<int> mi(span, 0), mq(span, 0);
  std::vector<unsigned> band_flags(span, 0);
  for (size_t n = 0; n < span && first + n < stream.size(); n++) {
    const BandSample& sample = stream[first + n];
    mixer(sample.i, sample.q, static_cast<uint32_t>(n * freq), mi[n], mq[n]);
    band_flags[n] = sample.flags & 0xF;
  }

  // prefilter
  size_t intermediate = (span - d) / r + 1;
  std::vector<int> xi(intermediate, 0), xq(intermediate, 0);
  std::vector<unsigned> xflags(intermediate, 0);
  for (size_t k = 0; k < intermediate; k++)
    for (unsigned t = 0; t < d; t++) {
      xi[k] += mi[r * k + t];
      xq[k] += mq[r * k + t];
      xflags[k] |= band_flags[r * k + t];
    }

  // interpolator and requantizer
  out.snapshot.assign(65536, 0);
  out.flags.assign(65536, 0);
  for (uint64_t j = 0; j < 65536; j++) {
    uint64_t position = 65536 + j * step;
    uint64_t i = position >> 16;
    unsigned mu = static_cast<unsigned>(position & 0xFFFF);
    int parts[2];
    for (int part = 0; part < 2; part++) {
      const std::vector<int>& x = part ? xq : xi;
      int v0 = farrow(x[i - 1], x[i], x[i + 1], x[i + 2], mu);
      int64_t value = (static_cast<int64_t>(v0) * scale) >> 17;
      if (value < -8 || value > 7) out.clip_count = (out.clip_count + 1) & 0x3FFFF;
      parts[part] = static_cast<int>(std::min<int64_t>(std::max<int64_t>(value, -8), 7));
    }
    out.snapshot[j] = static_cast<uint8_t>((parts[0] & 0xF) | ((parts[1] & 0xF) << 4));
    unsigned flags = xflags[i - 1] | xflags[i] | xflags[i + 1] | xflags[i + 2];
    out.flags[j] = static_cast<uint8_t>(flags);
    unsigned ms = static_cast<unsigned>(j / (rate ? 16384 : 4096));
    if (ms < 8) out.ms_flags_lo |= flags << (4 * ms);
    else out.ms_flags_hi |= flags << (4 * (ms - 8));
  }
  return out;
}

}  // namespace kgm
