// Two-replica dump generator and shape-monitor reference for the monitor testbench, with a
// study mode that closes the loops through the fixed-point tracking reference alone.
#include "trk_model.cpp"

#include <algorithm>
#include <cstdlib>
#include <string>

#include "../../model/kg_model_mon.h"

namespace {

const double kChipsPerCycle = kL1 / kChipRate;  // 1540 carrier cycles per chip on L1

// one channel: the true signal and, for a spoofing trial, a replica of the same code that
// starts on it and drifts later at a constant rate with a consistent carrier
struct MonSig {
  std::mt19937_64 rng;
  double cn0_dbhz = 45;
  double doppler = 0;
  bool spoof = false;
  double spoof_gain = std::sqrt(2.0);
  double drift = 0.1;  // chips per second, the replica lags more and more
  std::vector<std::pair<double, double>> fades;  // start and end, seconds, 3 dB down
  double carr_phase[2] = {0, 0};
  double code_err[2] = {0, 0};  // replica minus signal, chips
  double nco_phase = 0;
  double nco_carr_hz = 0, nco_code_cps = 0;
  struct Pending {
    uint32_t tag;
    double carr_hz, code_cps;
  };
  std::vector<Pending> pend;
  uint32_t k = 0;
  double t = 0;
  double sigma = 65536.0;
  uint32_t gen = 0;
  unsigned chan = 0, band = 0;
  unsigned early = 8, very_early = 16;
  double chol[5][5] = {};
  uint32_t next_flags = 0;
  uint32_t carr0 = 0, code0 = 0, ratio = 0;
  RefChan ref;
  RefOut expect;
  bool expect_valid = false;
  uint32_t update_errors = 0;
};

std::vector<MonSig> g_mon(64);
kgm::MonModel* g_model = nullptr;
uint32_t g_model_errors = 0;

// first DISTORT of each channel since its start, and the separation at that time
struct Detect {
  bool seen = false;
  double delta = 0, time = 0;
  uint64_t cycle = 0;
  uint32_t windows = 0, deviations = 0;
};
std::vector<Detect> g_detect(64);

void set_cholesky(MonSig& s) {
  double d[5] = {s.very_early / 16.0, s.early / 16.0, 0.0, -(s.early / 16.0), -(s.very_early / 16.0)};
  double a[5][5];
  for (int i = 0; i < 5; ++i)
    for (int j = 0; j < 5; ++j) a[i][j] = tri(d[i] - d[j]);
  for (int i = 0; i < 5; ++i)
    for (int j = 0; j < 5; ++j) s.chol[i][j] = 0;
  for (int j = 0; j < 5; ++j) {
    double sum = a[j][j];
    for (int m = 0; m < j; ++m) sum -= s.chol[j][m] * s.chol[j][m];
    double pivot = sum > 1e-12 ? std::sqrt(sum) : 0.0;
    s.chol[j][j] = pivot;
    for (int i = j + 1; i < 5; ++i) {
      double v = a[i][j];
      for (int m = 0; m < j; ++m) v -= s.chol[i][m] * s.chol[j][m];
      s.chol[i][j] = pivot > 0 ? v / pivot : 0.0;
    }
  }
}

double fade_gain(const MonSig& s) {
  for (const auto& f : s.fades)
    if (s.t >= f.first && s.t < f.second) return std::pow(10.0, -3.0 / 20.0);
  return 1.0;
}

void gen_start(int ch, uint32_t gen, int seed, double cn0, double doppler, double doppler_err,
               double code_err, bool spoof, int fade, unsigned early, unsigned very_early, unsigned band) {
  MonSig& s = g_mon[ch];
  s = MonSig();
  s.band = band & 1;
  s.rng.seed(static_cast<uint64_t>(seed) * 6151 + 17 * ch + 3);
  s.cn0_dbhz = cn0;
  s.doppler = doppler;
  s.spoof = spoof;
  s.gen = gen;
  s.chan = ch;
  s.early = early;
  s.very_early = very_early;
  std::uniform_real_distribution<double> u(0, 1);
  s.carr_phase[0] = s.carr_phase[1] = u(s.rng);
  s.code_err[0] = s.code_err[1] = code_err;
  if (fade) {
    // two fades of a few seconds at a trial-dependent start
    double t0 = 3.0 + 2.0 * u(s.rng);
    s.fades.push_back({t0, t0 + 3.0 + u(s.rng)});
    double t1 = t0 + 8.0 + 2.0 * u(s.rng);
    s.fades.push_back({t1, t1 + 2.0 + 2.0 * u(s.rng)});
  }
  set_cholesky(s);
  double f0 = doppler + doppler_err;
  s.carr0 = static_cast<uint32_t>(static_cast<int32_t>(std::llround(f0 * kRatePerHz)));
  s.code0 = static_cast<uint32_t>(std::llround(kChipRate * (1 + f0 / kL1) * kRatePerHz));
  s.ratio = static_cast<uint32_t>(std::llround(4294967296.0 * kChipRate / kL1));
  s.nco_carr_hz = static_cast<int32_t>(s.carr0) / kRatePerHz;
  s.nco_code_cps = s.code0 / kRatePerHz;
  s.ref = RefChan();
  s.ref.carr0 = s.carr0;
  s.ref.code0 = s.code0;
  s.ref.ratio = s.ratio;
  s.ref.band = s.band;
  s.expect_valid = false;
  g_detect[ch] = Detect();
}

uint32_t gen_cfg_word(int ch, int word) {
  const MonSig& s = g_mon[ch];
  switch (word) {
    case 0: return (s.code0 << 8) | (s.band & 3);
    case 1: return (s.code0 >> 24) | (s.carr0 << 8);
    case 2: return (s.carr0 >> 24) | (s.ratio << 8);
    default: return (s.ratio >> 24) | ((s.early & 0x1F) << 8) | ((s.very_early & 0x1F) << 16);
  }
}

void gen_dump(int ch, uint32_t* w) {
  MonSig& s = g_mon[ch];
  const double T = 1e-3;
  s.k += 1;
  for (size_t i = 0; i < s.pend.size();) {
    if (((s.pend[i].tag + 2) & 0xFFFF) == (s.k & 0xFFFF)) {
      s.nco_carr_hz = s.pend[i].carr_hz;
      s.nco_code_cps = s.pend[i].code_cps;
      s.pend.erase(s.pend.begin() + i);
    } else {
      ++i;
    }
  }
  double freq[2], code_true[2], amp[2];
  freq[0] = s.doppler;
  freq[1] = s.doppler - s.drift * kChipsPerCycle;
  code_true[0] = kChipRate * (1 + freq[0] / kL1);
  code_true[1] = code_true[0] - s.drift;
  double cn0 = std::pow(10.0, s.cn0_dbhz / 10.0);
  amp[0] = s.sigma * std::sqrt(2 * cn0 * T) * fade_gain(s);
  amp[1] = s.spoof ? amp[0] * s.spoof_gain : 0.0;
  double bit = (((s.k / 20) * 2654435761u >> 7) & 1) ? -1.0 : 1.0;
  double d[5] = {s.very_early / 16.0, s.early / 16.0, 0.0, -(s.early / 16.0), -(s.very_early / 16.0)};
  double re[5] = {0, 0, 0, 0, 0}, im[5] = {0, 0, 0, 0, 0};
  for (int r = 0; r < 2; ++r) {
    if (amp[r] == 0) continue;
    double df = freq[r] - s.nco_carr_hz;
    double ph = 2 * kPi * (s.carr_phase[r] - s.nco_phase + 0.5 * df * T);
    double sinc = std::fabs(df * T) < 1e-9 ? 1.0 : std::sin(kPi * df * T) / (kPi * df * T);
    double tau = s.code_err[r] + 0.5 * (s.nco_code_cps - code_true[r]) * T;
    for (int x = 0; x < 5; ++x) {
      double a = amp[r] * bit * sinc * tri(tau + d[x]);
      re[x] += a * std::cos(ph);
      im[x] += a * std::sin(ph);
    }
  }
  std::normal_distribution<double> g(0, 1);
  double ni[5], nq[5];
  for (int x = 0; x < 5; ++x) {
    ni[x] = g(s.rng);
    nq[x] = g(s.rng);
  }
  for (int x = 0; x < 5; ++x) {
    double a = 0, b = 0;
    for (int m = 0; m <= x; ++m) {
      a += s.chol[x][m] * ni[m];
      b += s.chol[x][m] * nq[m];
    }
    re[x] += s.sigma * a;
    im[x] += s.sigma * b;
  }
  auto q = [](double v) { return static_cast<uint32_t>(static_cast<int32_t>(std::llround(v))); };
  for (int i = 0; i < 16; ++i) w[i] = 0;
  w[0] = 2 | (ch << 8) | (s.band << 14) | ((s.gen & 0xFF) << 16) | s.next_flags;
  s.next_flags = 0;
  w[1] = s.k;
  for (int x = 0; x < 5; ++x) {
    w[4 + 2 * x] = q(re[x]);
    w[5 + 2 * x] = q(im[x]);
  }
  w[14] = static_cast<uint32_t>(std::llround(s.nco_code_cps * kRatePerHz));
  w[15] = static_cast<uint32_t>(static_cast<int32_t>(std::llround(s.nco_carr_hz * kRatePerHz)));
  for (int r = 0; r < 2; ++r) {
    s.carr_phase[r] += freq[r] * T;
    s.code_err[r] += (s.nco_code_cps - code_true[r]) * T;
  }
  s.nco_phase += s.nco_carr_hz * T;
  double shift = std::floor(s.nco_phase);
  s.nco_phase -= shift;
  s.carr_phase[0] -= shift;
  s.carr_phase[1] -= shift;
  s.t += T;
  if (((w[0] >> 16) & 0xFF) == (s.gen & 0xFF)) {
    s.expect = ref_step(g_regs, s.ref, w);
    s.expect_valid = true;
  }
}

void gen_update(int ch, uint32_t tag, uint32_t code_rate, uint32_t carr_rate) {
  MonSig& s = g_mon[ch];
  s.pend.push_back({tag & 0xFFFF, static_cast<int32_t>(carr_rate) / kRatePerHz, code_rate / kRatePerHz});
}

double gen_delta(int ch) { return g_mon[ch].code_err[1] - g_mon[ch].code_err[0]; }

void note_outcomes(uint64_t cycle) {
  for (const auto& o : g_model->take_outcomes(cycle)) {
    Detect& d = g_detect[o.chan];
    if (o.distort && !d.seen) {
      d.seen = true;
      d.cycle = o.cycle;
      d.delta = gen_delta(o.chan);
      d.time = g_mon[o.chan].t;
      d.windows = g_model->channel(cycle, o.chan).windows;
      d.deviations = o.deviations;
    }
  }
}

}  // namespace

extern "C" {

// generator

void mon_gen_start(int ch, int gen, int seed, double cn0, double doppler, double doppler_err,
                   double code_err, int spoof, int fade, int early, int very_early, int band) {
  gen_start(ch, static_cast<uint32_t>(gen), seed, cn0, doppler, doppler_err, code_err, spoof != 0, fade,
            static_cast<unsigned>(early), static_cast<unsigned>(very_early), static_cast<unsigned>(band));
}

int mon_gen_cfg_word(int ch, int word) { return static_cast<int>(gen_cfg_word(ch, word)); }

void mon_gen_dump(int ch, int* w) { gen_dump(ch, reinterpret_cast<uint32_t*>(w)); }

// flags OR-ed into word 0 of the next dump of ch (bits 24 to 28)
void mon_gen_flags(int ch, int flags) { g_mon[ch].next_flags = static_cast<uint32_t>(flags) & 0x1F000000u; }

// the new spacings of a reconfigure, for the noise and the taps of later dumps
void mon_gen_spacings(int ch, int early, int very_early) {
  g_mon[ch].early = static_cast<unsigned>(early);
  g_mon[ch].very_early = static_cast<unsigned>(very_early);
  set_cholesky(g_mon[ch]);
}

// an update from the design: checked against the fixed-point reference and applied to the
// replica NCOs at epoch tag + 1; returns 1 on a mismatch
int mon_gen_update(int ch, int tag, int code_rate, int carr_rate, int stop) {
  MonSig& s = g_mon[ch];
  int error = 0;
  if (!s.expect_valid || static_cast<uint32_t>(tag) != (s.k & 0xFFFF) ||
      static_cast<uint32_t>(code_rate) != s.expect.code || static_cast<uint32_t>(carr_rate) != s.expect.carr ||
      (stop != 0) != s.expect.stop) {
    if (s.update_errors < 5)
      std::printf("ERROR: ch %d k %u: update tag %d carr %08x code %08x stop %d, reference carr %08x code %08x\n", ch,
                  s.k, tag, static_cast<uint32_t>(carr_rate), static_cast<uint32_t>(code_rate), stop, s.expect.carr,
                  s.expect.code);
    s.update_errors += 1;
    error = 1;
  }
  s.expect_valid = false;
  gen_update(ch, static_cast<uint32_t>(tag), static_cast<uint32_t>(code_rate), static_cast<uint32_t>(carr_rate));
  return error;
}

double mon_gen_delta(int ch) { return gen_delta(ch); }
double mon_gen_time(int ch) { return g_mon[ch].t; }
double mon_gen_code_err(int ch) { return g_mon[ch].code_err[0]; }
int mon_gen_lock(int ch) { return static_cast<int>(g_mon[ch].expect.lock5); }

// noise power of one tap of one dump after the shift, in the units of p
int mon_gen_noise(int ch, int shift) {
  double p = 2.0 * g_mon[ch].sigma * g_mon[ch].sigma * std::ldexp(1.0, -2 * shift);
  return static_cast<int>(std::llround(p));
}

// monitor reference

void mm_reset(int channels) {
  delete g_model;
  g_model = new kgm::MonModel(channels, 2);
  g_model_errors = 0;
  for (auto& d : g_detect) d = Detect();
}

void mm_dump(long long cycle, const int* w) {
  g_model->dump(static_cast<uint64_t>(cycle), reinterpret_cast<const uint32_t*>(w));
}

void mm_start(long long cycle, int ch, int gen, int cfg3) {
  g_model->start_spacings(static_cast<uint64_t>(cycle), ch, static_cast<uint32_t>(gen),
                          (static_cast<uint32_t>(cfg3) >> 8) & 0x1F, (static_cast<uint32_t>(cfg3) >> 16) & 0x1F);
  g_detect[ch] = Detect();
}

void mm_stop(long long cycle, int ch) { g_model->stop(static_cast<uint64_t>(cycle), ch); }
void mm_recfg(long long cycle, int ch, int spacing) {
  g_model->reconfigure(static_cast<uint64_t>(cycle), ch, static_cast<unsigned>(spacing));
}
void mm_lost(long long cycle, int ch) { g_model->lost(static_cast<uint64_t>(cycle), ch); }
int mm_claims(int offset) { return kgm::MonModel::claims(static_cast<uint32_t>(offset)) ? 1 : 0; }

int mm_write(long long cycle, int offset, int data, int strobe) {
  return g_model->write(static_cast<uint64_t>(cycle), static_cast<uint32_t>(offset), static_cast<uint32_t>(data),
                        static_cast<unsigned>(strobe))
             ? 1
             : 0;
}

int mm_read(long long cycle, int offset, int* data) {
  uint32_t v = 0;
  bool ok = g_model->read(static_cast<uint64_t>(cycle), static_cast<uint32_t>(offset), &v);
  *data = static_cast<int>(v);
  return ok ? 1 : 0;
}

void mm_stat(long long cycle, int ch, int* w) {
  uint32_t v[3];
  g_model->stat(static_cast<uint64_t>(cycle), ch, v);
  for (int i = 0; i < 3; ++i) w[i] = static_cast<int>(v[i]);
}

int mm_irq(long long cycle) { return g_model->irq(static_cast<uint64_t>(cycle)) ? 1 : 0; }

void mm_poll(long long cycle) { note_outcomes(static_cast<uint64_t>(cycle)); }

int mm_detected(int ch) { return g_detect[ch].seen ? 1 : 0; }
double mm_detect_delta(int ch) { return g_detect[ch].delta; }
double mm_detect_time(int ch) { return g_detect[ch].time; }

// state of ch as a read in cycle sees it: 0 counted dumps, 1 skipped, 2 deadline discards,
// 3 window count n, 4 skip count, 5 windows, 6 configuration count, 7 DISTORT
long long mm_chan(long long cycle, int ch, int what) {
  const kgm::MonModel::Channel& c = g_model->channel(static_cast<uint64_t>(cycle), ch);
  switch (what) {
    case 0: return static_cast<long long>(c.counted);
    case 1: return static_cast<long long>(c.skipped);
    case 2: return static_cast<long long>(c.deadline_discards);
    case 3: return c.n;
    case 4: return c.skip;
    case 5: return c.windows;
    case 6: return c.config;
    case 8: return c.tracking ? 1 : 0;
    default: return c.distort ? 1 : 0;
  }
}

long long mm_pending_outcome(long long cycle, int ch) {
  return static_cast<long long>(g_model->pending_outcome(static_cast<uint64_t>(cycle), ch));
}

int mm_entry_waiting(long long cycle, int ch) {
  return g_model->channel(static_cast<uint64_t>(cycle), ch).entry_waiting ? 1 : 0;
}

long long mm_counter(long long cycle, int which) {
  uint64_t c = static_cast<uint64_t>(cycle);
  switch (which) {
    case 0: return g_model->stale_count(c);
    case 1: return g_model->overrun_count(c);
    default: return g_model->window_count(c);
  }
}

}  // extern "C"

#ifdef MON_STUDY
// the trials on the fixed-point reference alone: every channel is a trial, served one dump
// per 16 cycles in rounds as the testbench serves them
namespace {

struct StudyArgs {
  std::string mode = "detect";  // detect, clean, fade
  double cn0 = 45;
  int trials = 20;
  int seed0 = 1;
  double seconds = 8;
  // the settings of the testbench's trials
  uint32_t ctrl = 0x00056281, shift = 0x0606, tol0 = 0x07AE07AE, tol1 = 0x02E102E1;
  uint32_t lim0 = 0x7FFF7FFF, lim1 = 0x7FFF7FFF;
  unsigned early = 8, very_early = 16;
  bool verbose = false;
};

uint32_t arg_hex(const char* s) { return static_cast<uint32_t>(std::strtoul(s, nullptr, 0)); }

}  // namespace

int main(int argc, char** argv) {
  StudyArgs a;
  for (int i = 1; i + 1 < argc; i += 2) {
    std::string k = argv[i];
    const char* v = argv[i + 1];
    if (k == "--mode") a.mode = v;
    else if (k == "--cn0") a.cn0 = std::atof(v);
    else if (k == "--trials") a.trials = std::atoi(v);
    else if (k == "--seed") a.seed0 = std::atoi(v);
    else if (k == "--seconds") a.seconds = std::atof(v);
    else if (k == "--ctrl") a.ctrl = arg_hex(v);
    else if (k == "--shift") a.shift = arg_hex(v);
    else if (k == "--tol0") a.tol0 = arg_hex(v);
    else if (k == "--tol1") a.tol1 = arg_hex(v);
    else if (k == "--lim0") a.lim0 = arg_hex(v);
    else if (k == "--lim1") a.lim1 = arg_hex(v);
    else if (k == "--early") a.early = static_cast<unsigned>(std::atoi(v));
    else if (k == "--very-early") a.very_early = static_cast<unsigned>(std::atoi(v));
    else if (k == "--verbose") a.verbose = std::atoi(v) != 0;
  }
  int n = std::min(a.trials, 64);
  model_reg(0x040, model_coef(0, 15.0));
  model_reg(0x044, model_coef(1, 15.0));
  model_reg(0x048, model_coef(2, 15.0));
  model_reg(0x04C, model_coef(3, 1.5));
  model_reg(0x054, model_coef(5, 1.0));
  model_reg(0x000, 0);
  model_reg(0x004, (500u << 16) | 400u);
  model_reg(0x014, 0x0307);
  model_reg(0x01C, 0x10002000);
  mm_reset(64);
  uint64_t cycle = 16;
  unsigned sh = a.shift & 0x1F;
  g_model->write(cycle++, 0x0A4, a.shift);
  g_model->write(cycle++, 0x0A8, static_cast<uint32_t>(2.0 * 65536.0 * 65536.0 * std::ldexp(1.0, -2 * (int)sh)));
  g_model->write(cycle++, 0x0B0, a.tol0);
  g_model->write(cycle++, 0x0B4, a.tol1);
  g_model->write(cycle++, 0x0B8, a.lim0);
  g_model->write(cycle++, 0x0BC, a.lim1);
  g_model->write(cycle++, 0x0A0, a.ctrl);
  bool spoof = a.mode == "detect";
  for (int c = 0; c < n; ++c) {
    gen_start(c, 1, a.seed0 + c, a.cn0, 1500.0 - 47.0 * c, 3.0, 0.0, spoof, a.mode == "fade", a.early, a.very_early, 0);
    g_model->start_spacings(cycle++, c, 1, a.early, a.very_early);
  }
  int rounds = static_cast<int>(a.seconds * 1000);
  std::vector<double> msum(4 * n, 0), msq(4 * n, 0);
  std::vector<int> mcount(n, 0);
  std::vector<int> plock_clear(n, 0), counted_unlocked(n, 0);
  uint32_t wbuf[16];
  for (int r = 0; r < rounds; ++r) {
    uint64_t round_start = (cycle + 15) & ~15ull;
    for (int c = 0; c < n; ++c) {
      if (spoof && g_detect[c].seen) continue;
      uint64_t take = round_start + 16 * c + 15;
      gen_dump(c, wbuf);
      g_model->dump(take, wbuf);
      RefOut e = g_mon[c].expect;
      if (!(e.lock5 & 2)) plock_clear[c] += 1;
      gen_update(c, g_mon[c].k & 0xFFFF, e.code, e.carr);
      g_mon[c].expect_valid = false;
      if (e.stop) std::printf("trial %d: loss of lock at %.3f s\n", c, g_mon[c].t);
    }
    cycle = round_start + 16 * n + 112;
    for (const auto& o : g_model->take_outcomes(cycle)) {
      Detect& d = g_detect[o.chan];
      if (!o.stale && !o.weak) {
        for (int k = 0; k < 4; ++k) {
          msum[4 * o.chan + k] += o.metric[k];
          msq[4 * o.chan + k] += static_cast<double>(o.metric[k]) * o.metric[k];
        }
        mcount[o.chan] += 1;
      }
      if (a.verbose && o.chan == 0)
        std::printf("t %.3f delta %.4f wa %d ela %d ratio %d wratio %d dev %u distort %d\n", g_mon[0].t, gen_delta(0),
                    o.metric[0], o.metric[1], o.metric[2], o.metric[3], o.deviations, o.distort);
      if (o.distort && !d.seen) {
        d.seen = true;
        d.delta = gen_delta(o.chan);
        d.time = g_mon[o.chan].t;
      }
    }
  }
  int detected = 0, before = 0;
  double worst = 0;
  for (int c = 0; c < n; ++c) {
    const Detect& d = g_detect[c];
    if (d.seen) ++detected;
    if (d.seen && d.delta < 0.5) ++before;
    if (d.seen) worst = std::max(worst, d.delta);
    double m[4], sd[4];
    for (int k = 0; k < 4; ++k) {
      m[k] = mcount[c] ? msum[4 * c + k] / mcount[c] : 0;
      sd[k] = mcount[c] ? std::sqrt(std::max(0.0, msq[4 * c + k] / mcount[c] - m[k] * m[k])) : 0;
    }
    std::printf("trial %d: %s delta %.3f at %.3f s, windows %d, mean wa %.0f ela %.0f ratio %.0f wratio %.0f, "
                "sd %.0f %.0f %.0f %.0f, dumps without phase lock %d\n",
                a.seed0 + c, d.seen ? "DISTORT" : "clean", d.delta, d.time, mcount[c], m[0], m[1], m[2], m[3], sd[0],
                sd[1], sd[2], sd[3], plock_clear[c]);
  }
  if (spoof)
    std::printf("study detect %.0f dB-Hz: %d of %d trials flagged, %d before 0.5 chip, largest separation %.3f\n",
                a.cn0, detected, n, before, worst);
  else
    std::printf("study %s %.0f dB-Hz: %d of %d trials flagged in %.0f s\n", a.mode.c_str(), a.cn0, detected, n,
                a.seconds);
  return 0;
}
#endif
