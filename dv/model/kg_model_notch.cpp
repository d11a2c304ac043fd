#include <algorithm>
#include <cmath>
#include <cstdlib>

#include "kg_model.h"

namespace kgm {

namespace {

int64_t clamp64(int64_t v, int64_t lo, int64_t hi) { return v < lo ? lo : (v > hi ? hi : v); }

int msb(uint64_t v) {
  int m = -1;
  while (v) {
    m++;
    v >>= 1;
  }
  return m;
}

// 16 m plus the four bits below the leading one at bit m
int lg(uint32_t v) {
  if (v == 0) return 0;
  int m = msb(v);
  uint32_t below = m >= 4 ? (v >> (m - 4)) & 0xF : (v << (4 - m)) & 0xF;
  return 16 * m + static_cast<int>(below);
}

}  // namespace

void NotchModel::filter(const BandSample& x, const BandSample& p, BandSample& out, BandSample& shadow) {
  updated = false;
  if (!enabled()) {
    z_i = z_q = z1_i = z1_q = u_i = u_q = 0;
    n = a = 0;
    count = 0;
    engaged = false;
    settle = 0;
    depth = 0;
    out = p;
    shadow = x;
    shadow.flags = p.flags;
    return;
  }
  const bool freeze = ctrl_ & 2, bypass = ctrl_ & 4;
  const unsigned pole = static_cast<unsigned>(clamp64((ctrl_ >> 4) & 0xF, 3, 10));
  const unsigned step = (ctrl_ >> 8) & 0xF;

  // filter
  // the products use the coefficient before the last sample
  int64_t w_i = z1_i >> 7, w_q = z1_q >> 7;
  int64_t p_i = w_i * u_i - w_q * u_q;
  int64_t p_q = w_i * u_q + w_q * u_i;
  int64_t r_i = p_i >> 17, r_q = p_q >> 17;
  int64_t d_i = p_i >> (17 + pole), d_q = p_q >> (17 + pole);
  int64_t y_i = x.i - d_i, y_q = x.q - d_q;
  bool held = p.flags & (FLAG_GAP | FLAG_SAT | FLAG_BLANK);
  int64_t v_i = clamp64(held ? r_i : y_i + r_i, -32768, 32767);
  int64_t v_q = clamp64(held ? r_q : y_q + r_q, -32768, 32767);

  // output and shadow output; a saturated sample still holds the tone, so the notch
  // subtracts its estimate from it too
  out = p;
  bool empty = p.flags & (FLAG_GAP | FLAG_BLANK);
  if (!empty && engaged && !bypass) {
    out.i = static_cast<int>(clamp64(p.i - d_i, -127, 127));
    out.q = static_cast<int>(clamp64(p.q - d_q, -127, 127));
  }
  shadow = x;
  if (!empty && !bypass) {
    shadow.i = static_cast<int>(clamp64(y_i, -127, 127));
    shadow.q = static_cast<int>(clamp64(y_q, -127, 127));
  }
  if (settle != 0) {
    out.flags |= FLAG_SETTLE;
    settle--;
  }
  shadow.flags = out.flags;

  // adaptation
  z1_i = z_i;
  z1_q = z_q;
  if (!held && !freeze) {
    int64_t g_i = y_i * u_i + y_q * u_q;
    int64_t g_q = y_q * u_i - y_i * u_q;
    int level = n > 0 ? msb(n) : 0;
    int shift = static_cast<int>(step) + 2 * std::max(level, 6) - 12;
    z_i = clamp64(z_i + ((((g_i * (1ll << 17)) >> shift) + 1) >> 1), -(1ll << 24), (1ll << 24) - 1);
    z_q = clamp64(z_q + ((((g_q * (1ll << 17)) >> shift) + 1) >> 1), -(1ll << 24), (1ll << 24) - 1);
    n = n - (n >> 4) + static_cast<uint32_t>(std::max(std::llabs(v_i), std::llabs(v_q)));
    a = a - (a >> 10) + static_cast<uint32_t>(std::llabs(d_i) + std::llabs(d_q));
    updated = true;
  }
  u_i = v_i;
  u_q = v_q;
}

void NotchModel::decide(uint32_t floor, bool previous_open) {
  if (!updated) return;
  depth = lg(a) - lg(floor);
  unsigned hold = std::max(shared_.hold & 0xFFFF, 1u);
  if (!engaged) {
    count = (depth >= shared_.engage && previous_open) ? count + 1 : 0;
    if (count == hold) {
      engaged = true;
      count = 0;
      settle = shared_.settle & 0xFFFFF;
      engages++;
    }
  } else {
    count = depth < shared_.release ? count + 1 : 0;
    if (count == hold) {
      engaged = false;
      count = 0;
      releases++;
    }
  }
}

BandSample notch_cascade(NotchModel& notch0, NotchModel& notch1, uint32_t& floor, const BandSample& in) {
  BandSample out0, shadow0, out1, shadow1;
  notch0.filter(in, in, out0, shadow0);
  notch1.filter(shadow0, out0, out1, shadow1);

  // the floor follows the shadow output of notch 1
  if (!(out1.flags & (FLAG_GAP | FLAG_SAT | FLAG_BLANK)))
    floor = floor - (floor >> 10) + static_cast<uint32_t>(std::abs(shadow1.i) + std::abs(shadow1.q));
  notch0.decide(floor, true);
  notch1.decide(floor, notch0.open_for_next());
  return out1;
}

uint32_t NotchModel::status() const {
  bool enable = ctrl_ & 1, freeze = ctrl_ & 2, bypass = ctrl_ & 4;
  return (engaged ? 1u : 0) | (settle ? 2u : 0) | (freeze && enable ? 4u : 0) | (enable && (!engaged || bypass) ? 8u : 0) |
         ((count & 0xFFFF) << 16);
}

// a vectoring CORDIC of 16 iterations with a 24-bit angle
int32_t NotchModel::frequency() const {
  int64_t x = z_i >> 7, y = z_q >> 7;
  if (x == 0 && y == 0) return 0;
  uint32_t angle = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    angle = 1u << 23;
  }
  for (int i = 0; i < 16; i++) {
    uint32_t step = static_cast<uint32_t>(
        std::llround(16777216.0L * std::atan(std::ldexp(1.0L, -i)) / (2.0L * 3.14159265358979323846264338327950288L)));
    int64_t dx = y >> i, dy = x >> i;
    if (y < 0) {
      x -= dx;
      y += dy;
      angle -= step;
    } else {
      x += dx;
      y -= dy;
      angle += step;
    }
    angle &= 0xFFFFFF;
  }
  int64_t top = static_cast<int64_t>(angle >> 4);
  if (top & 0x80000) top -= 0x100000;
  return static_cast<int32_t>((top * 40920000) >> 20);
}

}  // namespace kgm
