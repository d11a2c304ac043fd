// Target 3 on the fixed-point model alone, with the registers and dump sequence of the jitter
// part of tb_trk: the design's discriminator against an exact arctangent and a linear one,
// pooled over seeds, and one seed in detail.
#include "trk_model.cpp"

#include <cstdlib>

namespace {

const double kLevels[3] = {35.0, 40.0, 45.0};
const int kDumps = 3000;
const int kSkip = 1000;

struct Run {
  double ratio[3];
  double cn0[3];
  double cn0_exact[3];
  std::vector<double> error;
};

Run run_seed(int trial, bool keep_error) {
  g_regs = Regs();
  model_reg(0x040, model_coef(0, 15.0));
  model_reg(0x044, model_coef(1, 15.0));
  model_reg(0x048, model_coef(2, 15.0));
  model_reg(0x04C, model_coef(3, 1.5));
  model_reg(0x050, 0);
  model_reg(0x054, model_coef(5, 1.0));
  model_reg(0x058, 0);
  model_reg(0x000, 0);
  model_reg(0x004, (500 << 16) | 400);
  model_reg(0x014, 0x307);
  for (int c = 0; c < 3; ++c) {
    model_start(c, 1, 11 + c + 1000 * trial, kLevels[c], 1500.0 - 700.0 * c, 15.0, 0.1, 1);
  }
  Run run;
  double sum[3] = {0, 0, 0};
  int w[16];
  for (int n = 0; n < kDumps; ++n) {
    for (int c = 0; c < 3; ++c) {
      model_dump(c, w);
      if (n == kSkip) model_phase_anchor(c);
      if (n >= kSkip) {
        double e = model_phase_err(c);
        sum[c] += e * e;
        if (keep_error && c == 0) run.error.push_back(360.0 * e);
      }
    }
    for (int c = 0; c < 3; ++c) {
      const RefOut& e = g_expect[c];
      model_check_update(c, static_cast<int>(g_sig[c].k & 0xFFFF), static_cast<int>(e.code),
                         static_cast<int>(e.carr), e.stop ? 1 : 0);
    }
  }
  for (int c = 0; c < 3; ++c) {
    run.ratio[c] = 360.0 * std::sqrt(sum[c] / (kDumps - kSkip)) / model_sigma_formula(15.0, kLevels[c]);
    run.cn0[c] = g_ref[c].cn0 / 256.0;
    run.cn0_exact[c] = g_ref[c].cn0_exact;
  }
  return run;
}

// RMS of the error in a band of frequencies, from the DFT of the 1 ms samples
double band_rms(const std::vector<double>& x, double low_hz, double high_hz) {
  const double n = static_cast<double>(x.size());
  double power = 0;
  for (int k = 1; k < static_cast<int>(x.size()) / 2; ++k) {
    double f = k / (n * 1e-3);
    if (f < low_hz || f >= high_hz) continue;
    double re = 0, im = 0;
    for (size_t i = 0; i < x.size(); ++i) {
      re += x[i] * std::cos(2 * kPi * k * i / n);
      im -= x[i] * std::sin(2 * kPi * k * i / n);
    }
    power += 2 * (re * re + im * im) / (n * n);
  }
  return std::sqrt(power);
}

}  // namespace

int main(int argc, char** argv) {
  int seeds = argc > 1 ? std::atoi(argv[1]) : 100;
  int focus = argc > 2 ? std::atoi(argv[2]) : 19;
  const char* names[3] = {"design", "exact arctangent", "linear"};
  for (int variant = 0; variant < 3; ++variant) {
    g_study_disc = variant;
    double pooled[3] = {0, 0, 0};
    int within[3] = {0, 0, 0};
    double lowest[3] = {1e9, 1e9, 1e9};
    double highest[3] = {0, 0, 0};
    double cn0_bias[3] = {0, 0, 0};
    for (int trial = 1; trial <= seeds; ++trial) {
      Run run = run_seed(trial, false);
      for (int c = 0; c < 3; ++c) {
        double r = run.ratio[c];
        pooled[c] += r * r;
        within[c] += (r >= 0.75 && r <= 1.25) ? 1 : 0;
        lowest[c] = std::min(lowest[c], r);
        highest[c] = std::max(highest[c], r);
        cn0_bias[c] += run.cn0[c] - run.cn0_exact[c];
      }
    }
    for (int c = 0; c < 3; ++c) {
      std::printf("%s discriminator, %.0f dB-Hz: pooled ratio %.3f, %.2f to %.2f, %d of %d within 25%%, "
                  "C/N0 estimate minus exact moments %.2f dB on average\n",
                  names[variant], kLevels[c], std::sqrt(pooled[c] / seeds), lowest[c], highest[c],
                  within[c], seeds, cn0_bias[c] / seeds);
    }
    Run run = run_seed(focus, true);
    std::printf("%s discriminator, seed %d, 35 dB-Hz: ratio %.3f, C/N0 %.2f dB-Hz (exact moments %.2f)\n",
                names[variant], focus, run.ratio[0], run.cn0[0], run.cn0_exact[0]);
    const double bands[6] = {0, 2, 5, 10, 20, 500};
    std::printf("%s discriminator, seed %d, 35 dB-Hz, RMS error by band (deg):", names[variant], focus);
    for (int b = 0; b < 5; ++b) {
      std::printf(" %.0f-%.0f Hz %.2f", bands[b], bands[b + 1], band_rms(run.error, bands[b], bands[b + 1]));
    }
    std::printf("\n");
  }
  return 0;
}
