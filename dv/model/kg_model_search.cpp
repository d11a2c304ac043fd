#include <algorithm>
#include <cmath>

#include "kg_model.h"
#include "kg_regs.h"

namespace kgm {

namespace {

int64_t floor_div(__int128 num, int64_t den) {
  __int128 q = num / den;
  if ((num % den != 0) && ((num < 0) != (den < 0))) q--;
  return static_cast<int64_t>(q);
}

int64_t clamp(int64_t v, int64_t lo, int64_t hi) { return v < lo ? lo : (v > hi ? hi : v); }

// r(v): drop six bits, rounded, into 16 bits
int64_t round16(int64_t v) { return clamp(floor_div(v + 32, 64), -32768, 32767); }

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

// wiped sample j of millisecond m in bin increment d
Complex wipe(const std::vector<uint8_t>& snapshot, size_t index, uint32_t phase) {
  static const Table table;
  uint8_t byte = index < snapshot.size() ? snapshot[index] : 0;
  int i = level(byte & 0xF);
  int q = level(byte >> 4);
  unsigned t = phase >> 24;
  return {i * table.c[t] + q * table.s[t], q * table.c[t] - i * table.s[t]};
}

// a bin whose sum exceeds the smallest by more than 2^7 times its largest cell is taken as
// raised by interference
constexpr unsigned kExcessShift = 7;

}  // namespace

uint16_t search_result_mask() { return static_cast<uint16_t>(0xFFFF & ~(1u << 9) & ~(1u << 15)); }

Record search_result(const Job& job, const CodeDescriptor& desc, const std::vector<uint32_t>& code_memory,
                     const std::vector<uint8_t>& snapshot, const AcqSettings& settings, SearchTrace* trace) {
  const unsigned size = job.rate() ? 16384 : 4096;
  const unsigned n = job.rate() ? 14 : 12;
  const unsigned ms = job.ms();
  const unsigned bins = job.bins();
  const int64_t spacing = job.spacing();
  const int64_t rate_word = job.rate() ? 2199023256ll : 8796093022ll;
  // at the 16,384 rate the engine takes {schedule[11:0], 11}, so the two extra stages halve
  auto schedule = [&job](uint32_t value) { return job.rate() ? ((value & 0xFFFu) << 2) | 3u : value; };

  // code spectrum, stored conjugated
  std::vector<uint8_t> code = acq_code_samples(desc, code_memory, size, 0, size);
  std::vector<Complex> code_in(size);
  for (unsigned k = 0; k < size; k++) code_in[k] = {code[k] ? -524288 : 524288, 0};
  unsigned e_c = 0;
  std::vector<Complex> code_spectrum = fft_engine(code_in, false, schedule(settings.sched_code), e_c);
  for (Complex& v : code_spectrum) v = {round16(v.re), clamp(-round16(v.im), -32768, 32767)};

  uint32_t d0 = static_cast<uint32_t>(
      floor_div(static_cast<__int128>(1 - static_cast<int64_t>(bins)) * spacing * rate_word + (1 << 23), 1 << 24));
  uint32_t dstep = static_cast<uint32_t>(floor_div(static_cast<__int128>(2) * spacing * rate_word + (1 << 23), 1 << 24));

  std::vector<uint32_t> profile(size, 0);
  std::vector<uint64_t> bin_sum(bins, 0);
  // the peak's bin: each bin's largest cell against its own bin sum, cross-multiplied; a bin
  // raised well above the quietest bin so far without a cell to match is left out
  unsigned peak = 0;
  unsigned peak_bin = 0;
  uint32_t peak_value = 0;
  uint64_t quietest = 0;
  int s0 = 0;
  for (unsigned b = 0; b < bins; b++) {
    uint32_t d = d0 + b * dstep;
    std::vector<uint64_t> sum(size, 0);
    for (unsigned m = 0; m < ms; m++) {
      std::vector<Complex> wiped(size);
      for (unsigned j = 0; j < size; j++)
        wiped[j] = wipe(snapshot, static_cast<size_t>(m) * size + j, static_cast<uint32_t>(j * d));
      unsigned e_f = 0, e_i = 0;
      std::vector<Complex> spectrum = fft_engine(wiped, false, schedule(settings.sched_fwd), e_f);
      std::vector<Complex> product(size);
      for (unsigned k = 0; k < size; k++) {
        int64_t a = round16(spectrum[k].re), bb = round16(spectrum[k].im);
        int64_t c = code_spectrum[k].re, dd = code_spectrum[k].im;
        product[k] = {clamp(floor_div(a * c - bb * dd + (1 << 10), 1 << 11), -(1 << 21), (1 << 21) - 1),
                      clamp(floor_div(a * dd + bb * c + (1 << 10), 1 << 11), -(1 << 21), (1 << 21) - 1)};
      }
      std::vector<Complex> correlation = fft_engine(product, true, schedule(settings.sched_inv), e_i);
      int sp = static_cast<int>(e_f + e_i);
      if (b == 0 && m == 0) s0 = sp;
      int shift = 2 * (sp - s0);
      for (unsigned k = 0; k < size; k++) {
        int64_t re = round16(correlation[k].re), im = round16(correlation[k].im);
        uint64_t u = static_cast<uint64_t>(re * re + im * im) >> 4;
        if (shift > 0) u = std::min<uint64_t>(u << shift, (1ull << 28) - 1);
        else if (shift < 0) u >>= -shift;
        sum[k] = m == 0 ? u : std::min<uint64_t>(sum[k] + u, 0xFFFFFFFFull);
      }
    }
    unsigned best = 0;
    for (unsigned k = 0; k < size; k++) {
      uint32_t a = static_cast<uint32_t>(sum[k]);
      if (b == 0 || a > profile[k]) profile[k] = a;
      bin_sum[b] += a;
      if (a > sum[best]) best = k;
    }
    bool left_out = b > 0 && bin_sum[b] > quietest + (sum[best] << kExcessShift);
    unsigned __int128 ahead = static_cast<unsigned __int128>(sum[best]) * bin_sum[peak_bin];
    unsigned __int128 held = static_cast<unsigned __int128>(peak_value) * bin_sum[b];
    if (b == 0 || (!left_out && ((bin_sum[peak_bin] == 0 && bin_sum[b] != 0) || ahead > held))) {
      peak = best;
      peak_bin = b;
      peak_value = static_cast<uint32_t>(sum[best]);
    }
    if (b == 0 || bin_sum[b] < quietest) quietest = bin_sum[b];
  }
  bool refused = bin_sum[peak_bin] > quietest + (static_cast<uint64_t>(peak_value) << kExcessShift);
  unsigned period = desc.period();
  unsigned exclusion = (size + period - 1) / period;
  unsigned second = 0;
  uint32_t second_value = 0;
  bool second_found = false;
  for (unsigned k = 0; k < size; k++) {
    unsigned distance = k > peak ? k - peak : peak - k;
    distance = std::min(distance, size - distance);
    if (distance >= exclusion && (!second_found || profile[k] > second_value)) {
      second = k;
      second_value = profile[k];
      second_found = true;
    }
  }

  Record record = early_result(job, KG_RES_DONE);
  record[1] |= peak_bin << 24;
  record[2] = peak | (second << 16);
  record[3] = static_cast<uint32_t>((2 * static_cast<int64_t>(job.centre()) +
                                     (2 * static_cast<int64_t>(peak_bin) - bins + 1) * spacing) * 128);
  record[5] = peak_value;
  record[6] = second_found ? second_value : 0;
  record[7] = static_cast<uint32_t>(bin_sum[peak_bin] >> n);
  record[8] = static_cast<uint32_t>(2 * (static_cast<int>(e_c) + s0) + 62) & 0xFF;

  if (trace) {
    trace->bin_sums = bin_sum;
    trace->peak_bin_sum = bin_sum[peak_bin];
    trace->refused = refused;
  }

  // the CFAR threshold of the peak's own bin
  bool any = bin_sum[peak_bin] != 0 && !refused;
  unsigned __int128 left = static_cast<unsigned __int128>(peak_value) << (n + 4);
  unsigned __int128 right = static_cast<unsigned __int128>(job.cfar()) * bin_sum[peak_bin];
  bool cfar = any && left >= right;
  // a peak that passes at three quarters of the factor gets a dwell at twice its factor
  bool second_chance = any && !cfar && 4 * left >= 3 * right;

  // verification dwell at the peak's bin and three lags
  bool dwell_ran = (cfar || second_chance) && job.dwell();
  bool confirmed = false;
  bool reused = false;
  if (dwell_ran) {
    unsigned first_ms = (job.rate() == 0 && ms <= 4) ? 4 : 0;
    reused = first_ms == 0;
    uint32_t d = d0 + peak_bin * dstep;
    int64_t best_power = -1;
    unsigned best_lag = peak;
    uint64_t energy_word = 0;
    // ties go to p, then p-1, then p+1
    const int offsets[3] = {0, -1, 1};
    for (int offset : offsets) {
      unsigned lag = (peak + size + offset) % size;
      int64_t power = 0;
      for (unsigned m = first_ms; m < first_ms + 2; m++) {
        int64_t c_re = 0, c_im = 0;
        uint64_t energy = 0;
        for (unsigned k = 0; k < size; k++) {
          Complex x = wipe(snapshot, static_cast<size_t>(m) * size + k, static_cast<uint32_t>(k * d));
          int sign = code[(k + size - lag) % size] ? -1 : 1;
          c_re += sign * x.re;
          c_im += sign * x.im;
          energy += static_cast<uint64_t>(x.re * x.re + x.im * x.im);
        }
        if (offset == 0) energy_word += energy >> 20;
        int64_t q_re = clamp(floor_div(c_re + 512, 1024), -32768, 32767);
        int64_t q_im = clamp(floor_div(c_im + 512, 1024), -32768, 32767);
        power = std::min<int64_t>(power + q_re * q_re + q_im * q_im, 0xFFFFFFFFll);
      }
      if (power > best_power) {
        best_power = power;
        best_lag = lag;
      }
    }
    uint64_t scale = second_chance ? 8 : 16;
    confirmed = static_cast<uint64_t>(scale * best_power) >= settings.dwell_factor * energy_word;
    record[12] = static_cast<uint32_t>(best_power);
    record[13] = static_cast<uint32_t>(energy_word);
    record[14] = best_lag;
  }
  bool detected = (cfar && (!job.dwell() || confirmed)) || (second_chance && dwell_ran && confirmed);

  // chirp stage at the best dwell lag, or at the peak without the dwell
  bool chirp = detected && ((job.word[0] >> 23) & 1);
  if (chirp) {
    unsigned delay = dwell_ran ? record[14] & 0xFFFF : peak;
    ChirpResult fine = chirp_transform(chirp_window(snapshot, code, job.rate(), d0 + peak_bin * dstep, delay));
    record[0] |= (1u << 21) | (fine.flip ? 1u << 22 : 0);
    record[4] = record[3] + static_cast<uint32_t>(fine.offset);
    reused = reused || job.rate() == 1 || ms > 6;
  }
  record[0] |= (detected ? 1u << 19 : 0) | (confirmed ? 1u << 20 : 0) | (reused ? 1u << 23 : 0);
  if (job.handoff()) record[0] |= (job.source() == KG_JOB_SRC_LOAD || !detected ? (detected ? 3u : 5u) : 0u) << 24;
  record[14] |= (cfar ? 1u << 16 : 0) | (dwell_ran ? 1u << 17 : 0) | ((e_c & 0x3F) << 24);
  return record;
}

}  // namespace kgm
