#include <algorithm>
#include <cmath>

#include "kg_model.h"

namespace kgm {

namespace {

constexpr unsigned kIterations = 20;

int64_t sra(int64_t v, unsigned n) { return n >= 63 ? (v < 0 ? -1 : 0) : (v >> n); }

int msb(uint64_t x) {
  int p = -1;
  while (x) {
    p++;
    x >>= 1;
  }
  return p;
}

struct AtanTable {
  uint32_t a[kIterations];
  AtanTable() {
    for (unsigned i = 0; i < kIterations; i++)
      a[i] = static_cast<uint32_t>(std::llround(4294967296.0L * std::atan(std::ldexp(1.0L, -static_cast<int>(i))) /
                                                (2.0L * 3.14159265358979323846264338327950288L)));
  }
};

struct LogTable {
  int64_t t[32];
  LogTable() {
    for (int i = 0; i < 32; i++) {
      long double f = (i + 0.5L) / 32.0L;
      t[i] = std::llround(65536.0L * (std::log2(1.0L + f) - f));
    }
  }
};

CordicOut cordic_iterate(int64_t x, int64_t y, uint32_t z, bool vectoring, unsigned iterations = kIterations) {
  static const AtanTable atan;
  for (unsigned i = 0; i < iterations && i < kIterations; i++) {
    bool plus = vectoring ? (y < 0) : (static_cast<int32_t>(z) >= 0);
    int64_t dx = sra(y, i), dy = sra(x, i);
    if (plus) {
      x -= dx;
      y += dy;
      z -= atan.a[i];
    } else {
      x += dx;
      y -= dy;
      z += atan.a[i];
    }
  }
  return {x, y, z};
}

// the half-cycle fold of the two-quadrant discriminators
int32_t wrap_h(uint32_t a) {
  if (((a >> 31) ^ (a >> 30)) & 1) a += 0x80000000u;
  return static_cast<int32_t>(a);
}

}  // namespace

CordicOut cordic_vector(int64_t x, int64_t y, unsigned iterations) {
  uint32_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = 0x80000000u;
  }
  return cordic_iterate(x, y, z, true, iterations);
}

CordicOut cordic_rotate(int64_t x, int64_t y, uint32_t angle) {
  if (((angle >> 31) ^ (angle >> 30)) & 1) {
    angle += 0x80000000u;
    x = -x;
    y = -y;
  }
  return cordic_iterate(x, y, angle, false);
}

int32_t early_minus_late(int64_t early, int64_t late) {
  int64_t sum = early + late, difference = early - late;
  if (sum == 0) return 0;
  int q = msb(static_cast<uint64_t>(sum));
  int64_t d = (sum << (31 - q)) >> 16;
  int64_t n = sra(difference * (1ll << (31 - q)), 16);
  int64_t r = 46261 - ((30840 * d) >> 16);
  for (int step = 0; step < 2; step++) {
    int64_t t = (d * r) >> 16;
    r = (r * (32768 - t)) >> 14;
  }
  int64_t value = sra(n * r, 15);
  return static_cast<int32_t>(std::min<int64_t>(std::max<int64_t>(value, -32768), 32767));
}

int64_t trk_log(uint64_t x) {
  static const LogTable table;
  int p = msb(x);
  int64_t f = static_cast<int64_t>((x << 16) >> p) - 65536;
  return static_cast<int64_t>(p) * 65536 + f + table.t[f >> 11];
}

unsigned cn0_estimate(int64_t m2, int64_t m4, int32_t offset) {
  int64_t z = 2 * m2 * m2 - m4;
  if (z <= 0) return 0;
  uint64_t zz = std::min<uint64_t>(static_cast<uint64_t>(z), 0xFFFFFFFFull);
  uint64_t pc = static_cast<uint64_t>(std::sqrt(static_cast<long double>(zz)));
  while (pc * pc > zz) pc--;
  while ((pc + 1) * (pc + 1) <= zz) pc++;
  if (pc == 0) return 0;
  int64_t pn = std::max<int64_t>(m2 - static_cast<int64_t>(pc), 1);
  int64_t ratio = sra(trk_log(pc) - trk_log(static_cast<uint64_t>(pn)), 5);
  int64_t cn0 = sra(ratio * 24660, 16) + offset;
  return static_cast<unsigned>(std::min<int64_t>(std::max<int64_t>(cn0, 0), 65535));
}

int64_t loop_term(int32_t x, uint32_t coef) {
  int64_t mantissa = coef & 0xFFFF;
  unsigned shift = (coef >> 16) & 0x1F;
  return sra(static_cast<int64_t>(x) * mantissa * 65536, shift);
}

TrackingChannel::TrackingChannel(const TrkSettings& settings, const TrkConfig& config)
    : settings_(settings), config_(config), c1_(static_cast<uint64_t>(config.carr_rate) << 32) {}

unsigned TrackingChannel::lock_flags() const {
  return (code_lock_ ? 1u : 0) | (phase_lock_ ? 2u : 0) | (!pll_mode_ ? 4u : 0) | (slip_ ? 8u : 0) |
         (bit_sync_ ? 16u : 0) | (tracking_ ? 32u : 0) | (lost_ ? 64u : 0) | (cn0_valid_ ? 128u : 0);
}

TrackingChannel::Update TrackingChannel::dump(const Record& dump) {
  trace = TrkTrace();
  const uint32_t k = dump[1];

  // 1. block normalization of words 6 to 11
  uint32_t o = 0;
  for (int w = 6; w <= 11; w++) {
    int32_t v = static_cast<int32_t>(dump[w]);
    o |= static_cast<uint32_t>(v ^ (v >> 31));
  }
  int p = msb(o);
  unsigned s = static_cast<unsigned>(std::max(0, p - 20));
  int64_t v[6];
  for (int w = 0; w < 6; w++) v[w] = sra(static_cast<int32_t>(dump[6 + w]), s);
  trace.shift = s;

  // 2. angles and magnitudes
  CordicOut prompt = cordic_vector(v[2], v[3]);
  CordicOut early = cordic_vector(v[0], v[1]);
  CordicOut late = cordic_vector(v[4], v[5]);
  uint32_t theta = prompt.z;
  trace.theta = theta;
  trace.mag_p = prompt.x;
  trace.mag_e = early.x;
  trace.mag_l = late.x;

  // 3. PLL discriminator
  bool pll_4q = (settings_.ctrl >> config_.band) & 1;
  int32_t ep = pll_4q ? static_cast<int32_t>(theta) : wrap_h(theta);
  int32_t ep16 = static_cast<int32_t>(sra(ep, 16));

  // 4. FLL discriminator
  bool valid = has_prev_ && k == k_prev_ + 1;
  uint32_t delta = theta - theta_prev_;
  int32_t ef = 0;
  if (valid) ef = (settings_.ctrl & 4) ? static_cast<int32_t>(delta) : wrap_h(delta);
  int32_t ef16 = static_cast<int32_t>(sra(ef, 16));
  trace.ep16 = ep16;
  trace.ef16 = ef16;
  trace.fll_valid = valid;

  // 5. early minus late
  int32_t d16 = early_minus_late(early.x, late.x);
  trace.d16 = d16;

  // 6. loop terms
  bool assist = (settings_.ctrl >> 3) & 1;
  int64_t t_k1 = 0, t_k2 = 0, t_k3 = 0, t_kf1 = 0, t_kf2 = 0;
  if (pll_mode_) {
    t_k1 = loop_term(ep16, settings_.coef[0]);
    t_k2 = loop_term(ep16, settings_.coef[1]);
    t_k3 = loop_term(ep16, settings_.coef[2]);
  }
  if (!pll_mode_ || assist) {
    t_kf1 = loop_term(ef16, settings_.coef[3]);
    t_kf2 = loop_term(ef16, settings_.coef[4]);
  }
  int64_t t_kd1 = loop_term(d16, settings_.coef[5]);
  int64_t t_kd2 = loop_term(d16, settings_.coef[6]);

  // 7. carrier loop
  c2_ += static_cast<uint64_t>(t_k3) + static_cast<uint64_t>(t_kf2);
  c1_ += c2_ + static_cast<uint64_t>(t_k2) + static_cast<uint64_t>(t_kf1);
  uint32_t carr_rate = static_cast<uint32_t>((c1_ + static_cast<uint64_t>(t_k1)) >> 32);

  // 8. code loop with carrier aiding
  cd_ += static_cast<uint64_t>(t_kd2);
  uint32_t loop_word = static_cast<uint32_t>((cd_ + static_cast<uint64_t>(t_kd1)) >> 32);
  int64_t dc = static_cast<int64_t>(static_cast<int32_t>(carr_rate)) - static_cast<int32_t>(config_.carr_rate);
  dc = std::min<int64_t>(std::max<int64_t>(dc, INT32_MIN), INT32_MAX);
  int64_t aiding = static_cast<int64_t>((static_cast<__int128>(dc) * config_.aiding) >> 32);
  uint32_t code_rate = config_.code_rate + static_cast<uint32_t>(aiding) + loop_word;

  // 9. phase-lock indicator
  CordicOut rotated = cordic_rotate(636750, 0, theta * 2u);
  int64_t pli = pli_ + sra(rotated.x - pli_, settings_.pli_shift & 0xF);
  pli_ = static_cast<int32_t>(pli << 8) >> 8;
  trace.pli = pli_;

  // 10. modes, 11. slip
  unsigned fll_dumps = settings_.mode & 0xFFFF, pullin_dumps = settings_.mode >> 16;
  int32_t pli_on = static_cast<int32_t>(static_cast<uint32_t>(settings_.pli_on) << 8) >> 8;
  int32_t pli_off = static_cast<int32_t>(static_cast<uint32_t>(settings_.pli_off) << 8) >> 8;
  if (!pll_mode_) {
    mode_count_ = std::min(mode_count_ + 1, 0xFFFFu);
    if (mode_count_ == fll_dumps) {
      pll_mode_ = true;
      mode_count_ = 0;
    }
  } else {
    if (!phase_lock_ && pli_ >= pli_on) {
      phase_lock_ = true;
    } else if (phase_lock_ && pli_ < pli_off) {
      phase_lock_ = false;
      pll_mode_ = false;
      mode_count_ = 0;
      slip_ = true;
    } else if (!phase_lock_) {
      mode_count_ = std::min(mode_count_ + 1, 0xFFFFu);
      if (mode_count_ == pullin_dumps) {
        pll_mode_ = false;
        mode_count_ = 0;
      }
    }
  }
  if (!pll_mode_) {
    phase_lock_ = false;
    slip_ = true;
  }

  // 12. bit edges
  if (valid && !bit_sync_ && (((delta >> 31) ^ (delta >> 30)) & 1)) {
    unsigned j = k % 20;
    bins_[j] = std::min(bins_[j] + 1, 63u);
    unsigned high = settings_.bitsync & 0x3F, low = (settings_.bitsync >> 8) & 0x3F;
    if (bins_[j] == high) {
      bool alone = true;
      for (unsigned b = 0; b < 20; b++)
        if (b != j && bins_[b] > low) alone = false;
      if (alone) bit_sync_ = true;
      else
        for (unsigned& bin : bins_) bin = 0;
    }
  }

  // 13. C/N0 by moments, 15. code lock and loss of lock
  unsigned log2_window = settings_.cn0_ctrl & 0xF;
  if (window_count_ == 0) {
    s_ref_ = std::max(p - 18, -15);
    m2_ = m4_ = 0;
  }
  uint64_t magnitude = static_cast<uint64_t>(prompt.x);
  int up = static_cast<int>(s) - s_ref_;
  uint64_t a = up >= 0 ? (magnitude << std::min(up, 23)) >> 7 : (magnitude >> -up) >> 7;
  a = std::min<uint64_t>(a, 65535);
  m2_ += a * a;
  m4_ += ((a * a) >> 16) * ((a * a) >> 16);
  bool stop = false;
  if (++window_count_ == (1u << log2_window)) {
    window_count_ = 0;
    trace.window_end = true;
    int64_t m2 = static_cast<int64_t>(m2_ >> (log2_window + 16));
    int64_t m4 = static_cast<int64_t>(m4_ >> log2_window);
    cn0_ = cn0_estimate(m2, m4, static_cast<int16_t>(settings_.cn0_offset & 0xFFFF));
    cn0_valid_ = true;
    trace.cn0 = cn0_;
    code_lock_ = cn0_ >= (settings_.cn0_thresh & 0xFFFF);
    if (cn0_ < (settings_.cn0_thresh >> 16)) loss_count_++;
    else loss_count_ = 0;
    if (loss_count_ == ((settings_.cn0_ctrl >> 8) & 0xFF)) stop = true;
  }

  theta_prev_ = theta;
  k_prev_ = k;
  has_prev_ = true;

  Update update;
  update.code_rate = code_rate;
  update.carr_rate = carr_rate;
  update.tag = static_cast<uint16_t>(k);
  update.stop = stop;
  if (stop) {
    tracking_ = false;
    lost_ = true;
  }
  return update;
}

}  // namespace kgm
