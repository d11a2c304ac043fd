// Dump-level signal model and fixed-point reference of the tracking unit, written from
// the tracking section of the interface specification. Called from the testbench by DPI.
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <random>
#include <vector>

namespace {

const double kSampleRate = 40.92e6;
const double kPi = 3.14159265358979323846;
const double kRatePerHz = 4294967296.0 / kSampleRate;
const double kL1 = 1575.42e6;
const double kChipRate = 1.023e6;

int64_t sra(int64_t x, int n) { return n >= 64 ? (x < 0 ? -1 : 0) : (x >> n); }

int msb(uint64_t x) {
  int p = -1;
  while (x) {
    ++p;
    x >>= 1;
  }
  return p;
}

// circular cordic, 24-bit data, 20 iterations, angles in 2^-32 cycles
struct CordicOut {
  int32_t x;
  int32_t y;
  uint32_t z;
};

int32_t wrap24(int64_t v) {
  v &= 0xFFFFFF;
  if (v & 0x800000) v -= 0x1000000;
  return static_cast<int32_t>(v);
}

uint32_t atan_step(int i) {
  return static_cast<uint32_t>(std::llround(std::atan(std::ldexp(1.0, -i)) / (2 * kPi) * 4294967296.0));
}

CordicOut cordic(bool rotate, int32_t x, int32_t y, uint32_t angle) {
  bool flip = rotate ? (((angle >> 31) ^ (angle >> 30)) & 1) : (x < 0);
  uint32_t z = rotate ? (flip ? angle + 0x80000000u : angle) : (flip ? 0x80000000u : 0u);
  int32_t cx = wrap24(flip ? -static_cast<int64_t>(x) : x);
  int32_t cy = wrap24(flip ? -static_cast<int64_t>(y) : y);
  for (int i = 0; i < 20; ++i) {
    bool up = rotate ? !(z >> 31) : (cy < 0);
    int32_t xs = cx >> i;
    int32_t ys = cy >> i;
    if (up) {
      cx = wrap24(static_cast<int64_t>(cx) - ys);
      cy = wrap24(static_cast<int64_t>(cy) + xs);
      z -= atan_step(i);
    } else {
      cx = wrap24(static_cast<int64_t>(cx) + ys);
      cy = wrap24(static_cast<int64_t>(cy) - xs);
      z += atan_step(i);
    }
  }
  return {cx, cy, z};
}

uint32_t fold_half(uint32_t a) { return (((a >> 31) ^ (a >> 30)) & 1) ? a + 0x80000000u : a; }

uint16_t log_table(int i) {
  double f = (i + 0.5) / 32.0;
  return static_cast<uint16_t>(std::llround(65536.0 * (std::log2(1 + f) - f)));
}

int64_t log_q16(uint32_t x) {
  int p = msb(x);
  if (p < 0) p = 0;
  uint32_t f = static_cast<uint32_t>((static_cast<uint64_t>(x) << 16 >> p) - 65536);
  return static_cast<int64_t>(p) * 65536 + f + log_table(f >> 11);
}

uint32_t isqrt(uint64_t z) {
  uint64_t r = static_cast<uint64_t>(std::sqrt(static_cast<double>(z)));
  while (r * r > z) --r;
  while ((r + 1) * (r + 1) <= z) ++r;
  return static_cast<uint32_t>(r);
}

struct Regs {
  uint32_t ctrl = 0x08;
  uint32_t fll_dumps = 100, pullin_dumps = 500;
  uint32_t pli_shift = 5;
  int32_t pli_on = 0x080000, pli_off = 0x040000;
  uint32_t cn0_log2 = 7, loss_windows = 3;
  int32_t cn0_offset = 7680;
  uint32_t cn0_lock = 0x2000, cn0_loss = 0x1E00;
  uint32_t bs_high = 10, bs_low = 3;
  uint32_t coef[7] = {0, 0, 0, 0, 0, 0, 0};  // k1 k2 k3 kf1 kf2 kd1 kd2
};

struct RefChan {
  bool fresh = true;
  uint32_t carr0 = 0, code0 = 0, ratio = 0;
  unsigned band = 0;
  int64_t c1 = 0, c2 = 0, cd = 0;
  uint32_t theta_prev = 0, k_prev = 0;
  bool prev = false;
  uint32_t mode_cnt = 0;
  int32_t pli = 0;
  uint32_t win = 0;
  int sref = 0;
  uint64_t m2 = 0, m4 = 0;
  uint32_t cn0 = 0, loss = 0;
  int64_t last_m2 = 0, last_m4 = 0, last_z = 0, last_pc = 0, last_pn = 0;
  double em2 = 0, em4 = 0, cn0_exact = 0;
  uint32_t hist[20] = {};
  uint32_t edge = 0;
  bool fll = true, plock = false, clock = false, bsync = false, cn0v = false;
};

// discriminator of the jitter study (make trk-jitter-study): 0 the design's, 1 an exact
// arctangent of the normalized prompt, 2 the true mean phase plus Gaussian noise of the
// variance of the thermal-noise formula
int g_study_disc = 0;
uint32_t g_study_theta = 0;

struct RefOut {
  uint32_t carr, code;
  bool stop;
  uint32_t lock5;
  uint32_t cn0;
};

int64_t term(int32_t x16, uint32_t coef) {
  uint32_t m = coef & 0xFFFF, h = (coef >> 16) & 0x1F;
  return sra(static_cast<int64_t>(x16) * m * 65536, h);
}

RefOut ref_step(const Regs& r, RefChan& c, const uint32_t* w) {
  if (c.fresh) {
    uint32_t carr0 = c.carr0, code0 = c.code0, ratio = c.ratio;
    unsigned band = c.band;
    c = RefChan();
    c.carr0 = carr0;
    c.code0 = code0;
    c.ratio = ratio;
    c.band = band;
    c.c1 = static_cast<int64_t>(static_cast<uint64_t>(carr0) << 32);
    c.fresh = false;
  }
  uint32_t k = w[1];
  int32_t v[6] = {(int32_t)w[6], (int32_t)w[7], (int32_t)w[8], (int32_t)w[9], (int32_t)w[10], (int32_t)w[11]};
  uint32_t o = 0;
  for (int i = 0; i < 6; ++i) o |= static_cast<uint32_t>(v[i] ^ (v[i] >> 31));
  int p = msb(o);
  int s = p > 20 ? p - 20 : 0;
  int32_t n[6];
  for (int i = 0; i < 6; ++i) n[i] = v[i] >> s;
  CordicOut cp = cordic(false, n[2], n[3], 0);
  CordicOut ce = cordic(false, n[0], n[1], 0);
  CordicOut cl = cordic(false, n[4], n[5], 0);
  uint32_t theta = cp.z;
  if (g_study_disc == 1) {
    theta = static_cast<uint32_t>(std::llround(std::atan2(n[3], n[2]) / (2 * kPi) * 4294967296.0));
  } else if (g_study_disc == 2) {
    theta = g_study_theta;
  }
  int64_t mp = cp.x & 0x7FFFFF, me = ce.x & 0x7FFFFF, ml = cl.x & 0x7FFFFF;

  bool pll4 = (r.ctrl >> (c.band & 1)) & 1;
  int32_t ep = static_cast<int32_t>(pll4 ? theta : fold_half(theta));
  uint32_t delta = theta - c.theta_prev;
  bool consec = c.prev && (k == c.k_prev + 1);
  int32_t ef = consec ? static_cast<int32_t>((r.ctrl & 4) ? delta : fold_half(delta)) : 0;
  bool trans = consec && (((delta >> 31) ^ (delta >> 30)) & 1);
  c.theta_prev = theta;
  c.k_prev = k;
  c.prev = true;

  // early minus late by newton reciprocal
  int64_t sum = me + ml, diff = me - ml;
  int32_t d16 = 0;
  {
    int64_t d, nn;
    if (sum == 0) {
      d = 0x8000;
      nn = 0;
    } else {
      int q = msb(sum);
      d = (static_cast<uint64_t>(sum) << (31 - q)) >> 16;
      nn = sra(diff * (int64_t(1) << (31 - q)), 16);
    }
    int64_t rr = 46261 - ((30840 * d) >> 16);
    for (int it = 0; it < 2; ++it) {
      int64_t t = (d * rr) >> 16;
      rr = (rr * (32768 - t)) >> 14;
    }
    int64_t dw = sra(nn * rr, 15);
    d16 = static_cast<int32_t>(dw > 32767 ? 32767 : (dw < -32768 ? -32768 : dw));
  }

  int32_t ep16 = static_cast<int32_t>(sra(ep, 16));
  int32_t ef16 = static_cast<int32_t>(sra(ef, 16));
  bool pll_on = !c.fll;
  bool fll_on = c.fll || ((r.ctrl >> 3) & 1);
  int64_t tk1 = pll_on ? term(ep16, r.coef[0]) : 0;
  int64_t tk2 = pll_on ? term(ep16, r.coef[1]) : 0;
  int64_t tk3 = pll_on ? term(ep16, r.coef[2]) : 0;
  int64_t tf1 = fll_on ? term(ef16, r.coef[3]) : 0;
  int64_t tf2 = fll_on ? term(ef16, r.coef[4]) : 0;
  int64_t td1 = term(d16, r.coef[5]);
  int64_t td2 = term(d16, r.coef[6]);

  auto add = [](int64_t a, int64_t b) { return static_cast<int64_t>(static_cast<uint64_t>(a) + static_cast<uint64_t>(b)); };
  c.c2 = add(add(c.c2, tk3), tf2);
  c.c1 = add(add(add(c.c1, c.c2), tk2), tf1);
  uint32_t carr = static_cast<uint32_t>(static_cast<uint64_t>(add(c.c1, tk1)) >> 32);
  c.cd = add(c.cd, td2);
  uint32_t code_loop = static_cast<uint32_t>(static_cast<uint64_t>(add(c.cd, td1)) >> 32);
  int64_t dc = static_cast<int64_t>(static_cast<int32_t>(carr)) - static_cast<int32_t>(c.carr0);
  if (dc > 0x7FFFFFFF) dc = 0x7FFFFFFF;
  if (dc < -0x80000000LL) dc = -0x80000000LL;
  __int128 prod = static_cast<__int128>(dc) * static_cast<__int128>(c.ratio);
  int64_t aid = static_cast<int64_t>(prod >> 32);
  uint32_t code = c.code0 + static_cast<uint32_t>(aid) + code_loop;

  // phase-lock indicator
  CordicOut cr = cordic(true, 636750, 0, theta << 1);
  int64_t pdiff = static_cast<int64_t>(cr.x) - c.pli;
  int64_t pli = c.pli + sra(pdiff, r.pli_shift);
  pli &= 0xFFFFFF;
  if (pli & 0x800000) pli -= 0x1000000;
  c.pli = static_cast<int32_t>(pli);

  // moments
  bool first = (c.win == 0);
  int sref = first ? (p - 18 > -15 ? p - 18 : -15) : c.sref;
  c.sref = sref;
  uint64_t a = (s >= sref) ? (static_cast<uint64_t>(mp) << (s - sref)) : (static_cast<uint64_t>(mp) >> (sref - s));
  a >>= 7;
  if (a > 65535) a = 65535;
  uint64_t p2 = a * a;
  uint64_t p4 = (p2 >> 16) * (p2 >> 16);
  c.m2 = (first ? 0 : c.m2) + p2;
  c.m4 = (first ? 0 : c.m4) + p4;
  {
    double m = static_cast<double>(mp) * std::ldexp(1.0, s);
    c.em2 = (first ? 0 : c.em2) + m * m;
    c.em4 = (first ? 0 : c.em4) + m * m * m * m;
  }
  uint32_t wn = c.win + 1;
  bool win_end = (wn == (1u << r.cn0_log2));
  c.win = win_end ? 0 : wn;
  uint32_t cn = 0;
  {
    uint64_t m2 = (c.m2 >> (r.cn0_log2 + 16)) & 0xFFFF;
    uint64_t m4 = (c.m4 >> r.cn0_log2) & 0xFFFFFFFF;
    int64_t z = 2 * static_cast<int64_t>(m2 * m2) - static_cast<int64_t>(m4);
    uint64_t zc = z < 0 ? 0 : (z > 0xFFFFFFFFLL ? 0xFFFFFFFFull : static_cast<uint64_t>(z));
    uint32_t pc = isqrt(zc);
    uint32_t pn = (m2 > pc) ? static_cast<uint32_t>(m2 - pc) : 1;
    int64_t dl = log_q16(pc) - log_q16(pn);
    int64_t raw = sra(sra(dl, 5) * 24660, 16) + static_cast<int16_t>(r.cn0_offset);
    if (pc == 0 || raw < 0) cn = 0;
    else if (raw > 65535) cn = 65535;
    else cn = static_cast<uint32_t>(raw);
  }
  bool stop = false;
  if (win_end) {
    double n2 = c.em2 / (1u << r.cn0_log2), n4 = c.em4 / (1u << r.cn0_log2);
    double z2 = 2 * n2 * n2 - n4;
    double pc2 = z2 > 0 ? std::sqrt(z2) : 0;
    c.cn0_exact = (pc2 > 0 && n2 > pc2) ? 10 * std::log10(pc2 / (n2 - pc2) / 1e-3) : 0;
    c.cn0 = cn;
    c.last_m2 = static_cast<int64_t>((c.m2 >> (r.cn0_log2 + 16)) & 0xFFFF);
    c.last_m4 = static_cast<int64_t>((c.m4 >> r.cn0_log2) & 0xFFFFFFFF);
    c.last_z = 2 * c.last_m2 * c.last_m2 - c.last_m4;
    c.last_pc = isqrt(c.last_z < 0 ? 0 : std::min<int64_t>(c.last_z, 0xFFFFFFFFLL));
    c.last_pn = std::max<int64_t>(c.last_m2 - c.last_pc, 1);
    bool low = cn < r.cn0_loss;
    c.loss = low ? (c.loss == 255 ? 255 : c.loss + 1) : 0;
    c.clock = cn >= r.cn0_lock;
    c.cn0v = true;
    stop = low && c.loss >= r.loss_windows;
  }

  // modes
  uint32_t inc = c.mode_cnt == 0xFFFF ? 0xFFFF : c.mode_cnt + 1;
  if (c.fll) {
    c.plock = false;
    if (inc >= r.fll_dumps) {
      c.fll = false;
      c.mode_cnt = 0;
    } else {
      c.mode_cnt = inc;
    }
  } else if (c.plock) {
    if (c.pli < r.pli_off) {
      c.plock = false;
      c.fll = true;
      c.mode_cnt = 0;
    }
  } else if (c.pli >= r.pli_on) {
    c.plock = true;
    c.mode_cnt = inc;
  } else if (inc >= r.pullin_dumps) {
    c.fll = true;
    c.mode_cnt = 0;
  } else {
    c.mode_cnt = inc;
  }

  // bit edges
  if (trans && !c.bsync) {
    unsigned j = k % 20;
    c.hist[j] = c.hist[j] == 63 ? 63 : c.hist[j] + 1;
    if (c.hist[j] >= r.bs_high) {
      bool quiet = true;
      for (unsigned i = 0; i < 20; ++i)
        if (i != j && c.hist[i] > r.bs_low) quiet = false;
      if (quiet) {
        c.bsync = true;
        c.edge = j;
      } else {
        for (auto& h : c.hist) h = 0;
      }
    }
  }
  RefOut out;
  out.carr = carr;
  out.code = code;
  out.stop = stop;
  out.lock5 = (c.clock ? 1 : 0) | (c.plock ? 2 : 0) | (c.fll ? 4 : 0) | (c.bsync ? 8 : 0) | (c.cn0v ? 16 : 0);
  out.cn0 = c.cn0;
  return out;
}

// a forced dump: prompt (ip, 0), early and late (ip / 2, 0), as model_dump writes it
int32_t forced_side(int32_t ip) { return static_cast<int32_t>(std::llround(0.5 * ip)); }

int forced_msb(int32_t ip) {
  int32_t e = forced_side(ip);
  return msb(static_cast<uint32_t>((ip ^ (ip >> 31)) | (e ^ (e >> 31))));
}

// the moment term a of step 13 of a forced dump against the reference shift sref
int64_t forced_a(int32_t ip, int sref) {
  int p = forced_msb(ip);
  int s = p > 20 ? p - 20 : 0;
  uint64_t mp = static_cast<uint64_t>(cordic(false, ip >> s, 0, 0).x & 0x7FFFFF);
  uint64_t a = (s >= sref) ? (mp << (s - sref)) : (mp >> (sref - s));
  a >>= 7;
  return static_cast<int64_t>(a > 65535 ? 65535 : a);
}

// a prompt whose term a equals the target, or 0
int32_t forced_prompt(int64_t target, int sref) {
  int64_t lo = 1, hi = 0x7FFFFFFF;
  while (lo < hi) {
    int64_t mid = (lo + hi) / 2;
    if (forced_a(static_cast<int32_t>(mid), sref) < target) lo = mid + 1;
    else hi = mid;
  }
  for (int64_t v = std::max<int64_t>(1, lo - 4096); v < std::min<int64_t>(0x7FFFFFFF, lo + 4096); ++v)
    if (forced_a(static_cast<int32_t>(v), sref) == target) return static_cast<int32_t>(v);
  return 0;
}

// dump-level signal model of one channel
struct SigChan {
  std::mt19937_64 rng;
  std::mt19937_64 study_rng;
  double cn0_dbhz = 45;
  double doppler = 0;       // Hz
  double doppler_rate = 0;  // Hz/s
  double carr_phase = 0;    // true carrier phase, cycles
  double nco_phase = 0;     // replica phase, cycles
  double code_err = 0;      // replica code phase minus true, chips
  double nco_carr_hz = 0, nco_code_cps = 0;
  struct Pending {
    uint32_t tag;
    double carr_hz, code_cps;
  };
  std::vector<Pending> pend;
  uint32_t k = 0;
  double t = 0;
  bool data = true;
  bool signal_on = true;
  double sigma = 65536.0;
  double last_err = 0;
  double anchor = 0;
  uint32_t gen = 0;
  unsigned chan = 0;
  unsigned band = 0;
  std::vector<int32_t> forced;
};

std::vector<SigChan> g_sig(64);
std::vector<RefChan> g_ref(64);
Regs g_regs;
std::vector<RefOut> g_expect(64);
std::vector<bool> g_expect_valid(64, false);

double tri(double tau) {
  double a = std::fabs(tau);
  return a < 1 ? 1 - a : 0;
}

}  // namespace

extern "C" {

void model_reg(int which, int value) {
  uint32_t v = static_cast<uint32_t>(value);
  switch (which) {
    case 0x000: g_regs.ctrl = v & 0x1F; break;
    case 0x004: g_regs.fll_dumps = v & 0xFFFF; g_regs.pullin_dumps = v >> 16; break;
    case 0x008: g_regs.pli_shift = v & 0xF; break;
    case 0x00C: g_regs.pli_on = static_cast<int32_t>(v << 8) >> 8; break;
    case 0x010: g_regs.pli_off = static_cast<int32_t>(v << 8) >> 8; break;
    case 0x014: g_regs.cn0_log2 = v & 0xF; g_regs.loss_windows = (v >> 8) & 0xFF; break;
    case 0x018: g_regs.cn0_offset = static_cast<int16_t>(v & 0xFFFF); break;
    case 0x01C: g_regs.cn0_lock = v & 0xFFFF; g_regs.cn0_loss = v >> 16; break;
    case 0x020: g_regs.bs_high = v & 0x3F; g_regs.bs_low = (v >> 8) & 0x3F; break;
    default:
      if (which >= 0x40 && which <= 0x58) g_regs.coef[(which - 0x40) / 4] = v & 0x1FFFFF;
  }
}

// a start of channel ch: signal parameters and the configuration record
void model_start(int ch, int gen, int seed, double cn0_dbhz, double doppler, double doppler_err,
                 double code_err, int data) {
  SigChan& s = g_sig[ch];
  s = SigChan();
  s.rng.seed(static_cast<uint64_t>(seed) * 7919 + ch);
  s.study_rng.seed(static_cast<uint64_t>(seed) * 104729 + ch);
  s.cn0_dbhz = cn0_dbhz;
  s.doppler = doppler;
  s.code_err = code_err;
  s.data = data != 0;
  s.gen = static_cast<uint32_t>(gen);
  s.chan = ch;
  std::uniform_real_distribution<double> u(0, 1);
  s.carr_phase = u(s.rng);
  double f0 = doppler + doppler_err;
  uint32_t carr0 = static_cast<uint32_t>(static_cast<int32_t>(std::llround(f0 * kRatePerHz)));
  double code_hz0 = kChipRate * (1 + f0 / kL1);
  uint32_t code0 = static_cast<uint32_t>(std::llround(code_hz0 * kRatePerHz));
  s.nco_carr_hz = static_cast<int32_t>(carr0) / kRatePerHz;
  s.nco_code_cps = code0 / kRatePerHz;
  RefChan& r = g_ref[ch];
  r = RefChan();
  r.carr0 = carr0;
  r.code0 = code0;
  r.ratio = static_cast<uint32_t>(std::llround(4294967296.0 * kChipRate / kL1));
  r.band = 0;
  g_expect_valid[ch] = false;
}

int model_cfg_word(int ch, int word) {
  RefChan& r = g_ref[ch];
  switch (word) {
    case 0: return static_cast<int>((r.code0 << 8) | (r.band & 3));
    case 1: return static_cast<int>((r.code0 >> 24) | (r.carr0 << 8));
    case 2: return static_cast<int>((r.carr0 >> 24) | (r.ratio << 8));
    default: return static_cast<int>(r.ratio >> 24);
  }
}

void model_set_signal(int ch, int on, double cn0_dbhz) {
  g_sig[ch].signal_on = on != 0;
  g_sig[ch].cn0_dbhz = cn0_dbhz;
}

void model_set_gen(int ch, int gen) { g_sig[ch].gen = static_cast<uint32_t>(gen); }

// noise sigma of the dump words of channel ch, which sets the dump scale
void model_set_scale(int ch, double sigma) { g_sig[ch].sigma = sigma; }

// C/N0 of the last window of channel ch by the moments in double precision, dB-Hz
double model_cn0_exact(int ch) { return g_ref[ch].cn0_exact; }

// code period count of the last dump of channel ch, so that the next dump carries count + 1
void model_set_count(int ch, int count) { g_sig[ch].k = static_cast<uint32_t>(count); }

// next dump of channel ch into w[0..15]; also forms the reference expectation
void model_dump(int ch, int* w) {
  SigChan& s = g_sig[ch];
  const double T = 1e-3;
  s.k += 1;
  // the update made from dump k applies at epoch k + 1, the start of dump k + 2
  for (size_t i = 0; i < s.pend.size();) {
    if (((s.pend[i].tag + 2) & 0xFFFF) == (s.k & 0xFFFF)) {
      s.nco_carr_hz = s.pend[i].carr_hz;
      s.nco_code_cps = s.pend[i].code_cps;
      s.pend.erase(s.pend.begin() + i);
    } else {
      ++i;
    }
  }
  double f_true = s.doppler;
  double code_true = kChipRate * (1 + f_true / kL1);
  double phase_err_start = s.carr_phase - s.nco_phase;
  double df = f_true - s.nco_carr_hz;
  double mean_err = phase_err_start + 0.5 * df * T;
  double sinc = std::fabs(df * T) < 1e-9 ? 1.0 : std::sin(kPi * df * T) / (kPi * df * T);
  double tau = s.code_err + 0.5 * (s.nco_code_cps - code_true) * T;
  double cn0 = std::pow(10.0, s.cn0_dbhz / 10.0);
  double amp = s.signal_on ? s.sigma * std::sqrt(2 * cn0 * T) : 0.0;
  double bit = 1.0;
  if (s.data) bit = ((s.k / 20) * 2654435761u >> 7) & 1 ? -1.0 : 1.0;
  std::normal_distribution<double> g(0, 1);
  double ni[3], nq[3];
  for (int i = 0; i < 3; ++i) {
    ni[i] = g(s.rng);
    nq[i] = g(s.rng);
  }
  // early, prompt and late half a chip apart: correlations 0.5, 0 and 0.5
  const double c0 = 0.5, c1 = std::sqrt(0.75);
  double ei = ni[0], eq = nq[0];
  double pi = c0 * ni[0] + c1 * ni[1], pq = c0 * nq[0] + c1 * nq[1];
  // late: correlation 0.5 with prompt and 0 with early
  const double a2 = 0.5 / c1, a3 = std::sqrt(1 - a2 * a2);
  double li = a2 * ni[1] + a3 * ni[2];
  double lq = a2 * nq[1] + a3 * nq[2];
  double ph = 2 * kPi * mean_err;
  double re = amp * bit * sinc * std::cos(ph), im = amp * bit * sinc * std::sin(ph);
  // the early replica leads by half a chip
  double re_e = re * tri(tau + 0.5), im_e = im * tri(tau + 0.5);
  double re_p = re * tri(tau), im_p = im * tri(tau);
  double re_l = re * tri(tau - 0.5), im_l = im * tri(tau - 0.5);
  auto q = [](double x) { return static_cast<int>(static_cast<int32_t>(std::llround(x))); };
  if (!s.forced.empty()) {
    int32_t prompt = s.forced.front();
    s.forced.erase(s.forced.begin());
    re_e = im_e = re_p = im_p = re_l = im_l = 0;
    ei = eq = pq = li = lq = 0;
    pi = static_cast<double>(prompt) / s.sigma;
    re_e = re_l = 0.5 * prompt;
  }
  for (int i = 0; i < 16; ++i) w[i] = 0;
  w[0] = static_cast<int>(2 | (ch << 8) | (s.band << 14) | ((s.gen & 0xFF) << 16));
  w[1] = static_cast<int>(s.k);
  w[4] = q(0);
  w[6] = q(re_e + s.sigma * ei);
  w[7] = q(im_e + s.sigma * eq);
  w[8] = q(re_p + s.sigma * pi);
  w[9] = q(im_p + s.sigma * pq);
  w[10] = q(re_l + s.sigma * li);
  w[11] = q(im_l + s.sigma * lq);
  w[14] = static_cast<int>(std::llround(s.nco_code_cps * kRatePerHz));
  w[15] = static_cast<int>(std::llround(s.nco_carr_hz * kRatePerHz));
  s.last_err = mean_err;
  // advance the truth and the replica over the integration
  s.carr_phase += f_true * T;
  s.nco_phase += s.nco_carr_hz * T;
  s.code_err += (s.nco_code_cps - code_true) * T;
  double shift = std::floor(s.carr_phase);
  s.carr_phase -= shift;
  s.nco_phase -= shift;
  uint32_t uw[16];
  for (int i = 0; i < 16; ++i) uw[i] = static_cast<uint32_t>(w[i]);
  if (g_study_disc == 2) {
    std::normal_distribution<double> gs(0, 1);
    double snr = cn0 * T;
    double sd = std::sqrt(1.0 / (2 * snr) * (1 + 1 / (2 * snr))) / (2 * kPi);
    g_study_theta = static_cast<uint32_t>(std::llround((mean_err + sd * gs(s.study_rng)) * 4294967296.0));
  }
  if (((uw[0] >> 16) & 0xFF) == (g_sig[ch].gen & 0xFF)) {
    g_expect[ch] = ref_step(g_regs, g_ref[ch], uw);
    g_expect_valid[ch] = true;
  }
}

// fixed-point reference of a dump that the testbench built itself
void model_ref_dump(int ch, const int* w) {
  uint32_t uw[16];
  for (int i = 0; i < 16; ++i) uw[i] = static_cast<uint32_t>(w[i]);
  g_expect[ch] = ref_step(g_regs, g_ref[ch], uw);
  g_expect_valid[ch] = true;
}

void model_restart_ref(int ch) { g_ref[ch].fresh = true; }

// compare an update from the design with the reference; returns mismatches
int model_check_update(int ch, int tag, int code_rate, int carr_rate, int stop) {
  SigChan& s = g_sig[ch];
  int errors = 0;
  if (!g_expect_valid[ch]) {
    std::printf("ERROR: update for channel %d with no expected dump\n", ch);
    return 1;
  }
  const RefOut& e = g_expect[ch];
  if (static_cast<uint32_t>(tag) != (s.k & 0xFFFF) || static_cast<uint32_t>(carr_rate) != e.carr ||
      static_cast<uint32_t>(code_rate) != e.code || (stop != 0) != e.stop) {
    std::printf("ERROR: ch %d k %u: update tag %d carr %08x code %08x stop %d, model carr %08x code %08x stop %d\n", ch, s.k,
                tag, static_cast<uint32_t>(carr_rate), static_cast<uint32_t>(code_rate), stop, e.carr, e.code, e.stop);
    errors = 1;
  }
  g_expect_valid[ch] = false;
  s.pend.push_back({static_cast<uint32_t>(tag) & 0xFFFF, static_cast<int32_t>(carr_rate) / kRatePerHz,
                    static_cast<uint32_t>(code_rate) / kRatePerHz});
  return errors;
}

// queues one forced dump of channel ch with the prompt (ip, 0)
void model_force_prompt(int ch, int ip) { g_sig[ch].forced.push_back(ip); }

// queues the four forced dumps of a window of channel ch whose moments are m2 and m4, the
// first dump in [2^20, 2^21); returns 0 when the windows are not four dumps long, the next
// dump does not start a window or no such window is found
int model_force_window(int ch, int m2, int m4, int seed) {
  if (g_regs.cn0_log2 != 2 || g_ref[ch].win != 0 || !g_sig[ch].forced.empty()) return 0;
  std::mt19937_64 rng(static_cast<uint64_t>(seed));
  const int64_t lo2 = static_cast<int64_t>(m2) << 18, width2 = int64_t(1) << 18;
  const int64_t lo4 = static_cast<int64_t>(m4) << 2;
  auto b = [](int64_t a) { return (a * a) >> 16; };
  auto root = [](int64_t x) {
    int64_t r = static_cast<int64_t>(std::sqrt(static_cast<double>(x)));
    while (r * r > x) --r;
    while ((r + 1) * (r + 1) <= x) ++r;
    return r;
  };
  // with a1 and a2 chosen, b3 + b4 = S and b3^2 + b4^2 = q give d = b3 - b4 from
  // d^2 = 2 q - S^2, and a3 and a4 are then taken from their ranges to meet m2
  int32_t v1 = static_cast<int32_t>((1u << 20) + rng() % (1u << 20));
  int sref = std::max(forced_msb(v1) - 18, -15);
  int64_t a[4];
  a[0] = forced_a(v1, sref);
  int64_t first = 2000 + static_cast<int64_t>(rng() % 4000);
  for (a[1] = first; a[1] < 65536; ++a[1]) {
    int64_t rest = lo2 - a[0] * a[0] - a[1] * a[1];
    if (rest <= 0) break;
    int64_t target = lo4 - b(a[0]) * b(a[0]) - b(a[1]) * b(a[1]);
    for (int64_t sum = std::max<int64_t>(0, (rest >> 16) - 3); sum <= ((rest + width2) >> 16) + 2; ++sum) {
      for (int64_t q = target; q < target + 4; ++q) {
        int64_t d2 = 2 * q - sum * sum;
        if (d2 < 0) continue;
        int64_t d = root(d2);
        if (d * d != d2 || ((sum - d) & 1)) continue;
        int64_t b3 = (sum + d) / 2, b4 = (sum - d) / 2;
        for (a[2] = root(b3 << 16); a[2] * a[2] < ((b3 + 1) << 16) && a[2] < 65536; ++a[2]) {
          if (b(a[2]) != b3) continue;
          for (a[3] = root(b4 << 16); a[3] * a[3] < ((b4 + 1) << 16) && a[3] < 65536; ++a[3]) {
            int64_t m2sum = a[0] * a[0] + a[1] * a[1] + a[2] * a[2] + a[3] * a[3];
            if (b(a[3]) != b4 || m2sum < lo2 || m2sum >= lo2 + width2) continue;
            int32_t v[4] = {v1, forced_prompt(a[1], sref), forced_prompt(a[2], sref), forced_prompt(a[3], sref)};
            if (v[1] == 0 || v[2] == 0 || v[3] == 0) continue;
            for (int i = 0; i < 4; ++i) g_sig[ch].forced.push_back(v[i]);
            return 1;
          }
        }
      }
    }
  }
  return 0;
}

// moments of the last window of channel ch: 0 m2, 1 m4, 2 z, 3 Pc, 4 Pn
long long model_window(int ch, int which) {
  const RefChan& r = g_ref[ch];
  const int64_t v[5] = {r.last_m2, r.last_m4, r.last_z, r.last_pc, r.last_pn};
  return (which >= 0 && which < 5) ? v[which] : 0;
}

int model_expect_lock(int ch) { return static_cast<int>(g_expect[ch].lock5); }
int model_expect_cn0(int ch) { return static_cast<int>(g_ref[ch].cn0); }
int model_expect_bin_edge(int ch) { return static_cast<int>(g_ref[ch].edge); }
int model_expect_hist(int ch, int bin) { return static_cast<int>(g_ref[ch].hist[bin % 20]); }

// the half-cycle ambiguity of the Costas loop is resolved once, at the first measured dump;
// the error is not folded afterwards, so a slip stays in the measurement
void model_phase_anchor(int ch) { g_sig[ch].anchor = 0.5 * std::round(2 * g_sig[ch].last_err); }

// phase error of the last dump against the anchor, cycles, and code error in chips
double model_phase_err(int ch) { return g_sig[ch].last_err - g_sig[ch].anchor; }
double model_code_err(int ch) { return g_sig[ch].code_err; }
double model_freq_err(int ch) { return g_sig[ch].doppler - g_sig[ch].nco_carr_hz; }

// noise bandwidth of the sampled third-order loop with gains b w0, a w0^2 T and w0^3 T^2:
// the update made from dump k sets the rate of dump k + 2, and a dump sees the mean phase
static double loop_bn(double w0, double a, double b) {
  const double T = 1e-3;
  const int n = 20000;
  std::vector<double> rate(n + 3, 0.0);
  double phase = 0, c1 = 0, c2 = 0, sum = 0;
  for (int k = 0; k < n; ++k) {
    double replica = phase + 0.5 * T * rate[k];
    phase += T * rate[k];
    double e = (k == 0 ? 1.0 : 0.0) - replica;
    c2 += w0 * w0 * w0 * T * T * e;
    c1 += c2 + a * w0 * w0 * T * e;
    rate[k + 2] = c1 + b * w0 * e;
    sum += replica * replica;
  }
  return sum / (2 * T);
}

// loop coefficient words for a noise bandwidth, T = 1 ms; the PLL has its three poles at
// -w0, with w0 set so that the sampled loop, delay included, has the noise bandwidth bn
int model_coef(int which, double bn) {
  const double T = 1e-3;
  const double a = 3.0, b = 3.0;
  double k = 0;
  double w0 = bn * 32.0 / 33.0;
  if (which <= 2) {
    for (int i = 0; i < 4; ++i) w0 *= bn / loop_bn(w0, a, b);
  }
  switch (which) {
    case 0: k = b * w0 * kRatePerHz; break;
    case 1: k = a * w0 * w0 * T * kRatePerHz; break;
    case 2: k = w0 * w0 * w0 * T * T * kRatePerHz; break;
    case 3: k = 4 * bn * kRatePerHz; break;             // first-order fll, per cycle of ef per dump
    case 5: k = 4 * bn * kRatePerHz; break;  // first-order dll, D16 carries 2^15 per unit of D
    default: k = 0;
  }
  if (k <= 0) return 0;
  int h = 0;
  while (k * std::ldexp(1.0, h + 1) < 65535.0 && h < 31) ++h;
  int m = static_cast<int>(std::llround(k * std::ldexp(1.0, h)));
  return m | (h << 16);
}

double model_sigma_formula(double bn, double cn0_dbhz) {
  double cn0 = std::pow(10.0, cn0_dbhz / 10.0);
  return 360.0 / (2 * kPi) * std::sqrt(bn / cn0 * (1 + 1 / (2 * 1e-3 * cn0)));
}
}
