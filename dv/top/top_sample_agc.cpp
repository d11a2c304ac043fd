#include "top_sample_util.h"

namespace {

// the faster set-up of the front-end section: level 11, windows of 2^13 samples, set-point 18
constexpr unsigned kWindowLog2 = 13;
constexpr unsigned kLevel = 11;
constexpr unsigned kSetpoint = 18;
constexpr unsigned kLoopGain = 16;

// the AGC loop on the codes the port took, from the accumulator at enable
struct AgcModel {
  int32_t accumulator = 0;
  uint32_t count = 0;
  uint32_t saturated = 0;
  uint32_t last_count = 0;
  uint32_t in_window = 0;
  std::vector<unsigned> words;

  void take(uint8_t sample) {
    int li = 2 * kgs::code_of(sample & 0xF) + 1, lq = 2 * kgs::code_of(sample >> 4) + 1;
    count += (std::abs(li) >= static_cast<int>(kLevel)) + (std::abs(lq) >= static_cast<int>(kLevel));
    saturated += (std::abs(li) == 15) + (std::abs(lq) == 15);
    if (++in_window < (1u << kWindowLog2)) return;
    int64_t error = std::clamp<int64_t>(static_cast<int64_t>(count) - kSetpoint, -32768, 32767);
    // sixteen gain steps after a window with a sixteenth of its levels saturated
    int64_t limit = saturated >= (1u << (kWindowLog2 - 3)) ? 4096 : 256;
    int64_t step = std::clamp<int64_t>(error * kLoopGain, -limit, limit);
    accumulator = static_cast<int32_t>(std::clamp<int64_t>(accumulator - step, 0, 16383));
    last_count = count;
    count = 0;
    saturated = 0;
    in_window = 0;
    words.push_back(static_cast<unsigned>(accumulator >> 8));
  }
};

}  // namespace

// The AGC loop closed through the gain port: the driver quantizes the generator's noise at the
// gain word the port drives. From a starting gain the loop must reach the gain that puts the
// noise at its reset standard deviation of 3.07 level units, and then hold it with few
// saturated samples. The loop itself is checked exactly against the codes the port took.
KG_TEST(sample_agc) {
  const int band = 0;
  std::string path = kgt::option("--analog");
  std::vector<float> analog = kgs::read_analog(path);
  double sigma = kgs::truth_number(path + ".json", "noise_sigma_levels");
  unsigned start_gain = static_cast<unsigned>(std::atoi(kgt::option("--gain-start").c_str()));
  const size_t settle = 160000, total = 360000;
  if (!bench.checks.expect(analog.size() >= 2 * total && !std::isnan(sigma) && start_gain < 64,
                           "analog file '%s' with its truth and a starting gain", path.c_str()))
    return;
  // the gain word that brings the noise to 3.07 levels, at 0.5 dB per step
  double ideal = 32.0 + 40.0 * std::log10(3.07 / sigma);

  bench.power_on();
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_AGC_MANUAL, start_gain, "AGC_MANUAL");
  bench.run(3000);
  bench.checks.expect(bench.fe[band].gain == start_gain, "fe_gain follows AGC_MANUAL %u, seen %u", start_gain,
                      bench.fe[band].gain);
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_AGC_LOOP, KG_FE_AGC_LOOP_GAIN(kLoopGain) | KG_FE_AGC_LOOP_LEVEL(kLevel),
                "AGC_LOOP");
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_AGC_SETPOINT, kSetpoint, "AGC_SETPOINT");
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_AGC_CTRL, KG_FE_AGC_CTRL_ENABLE | KG_FE_AGC_CTRL_WINDOW(kWindowLog2),
                "AGC_CTRL");
  bench.run(200);

  kg::FeDriver& port = bench.fe[band];
  port.analog = analog;
  port.loop = false;
  port.record = true;
  port.enabled = true;
  size_t gain_mark = port.gain_log.size();
  bench.run_until([&] { return port.delivered >= settle; }, 40 * settle, "the settling samples");
  size_t measure_mark = port.gain_log.size();
  unsigned settled_gain = port.gain;
  bench.run_until([&] { return port.delivered >= total; }, 40 * (total - settle), "the measured samples");
  port.enabled = false;
  bench.run(3000);

  // the loop against its model on the codes taken
  AgcModel model;
  model.accumulator = static_cast<int32_t>(start_gain << 8);
  for (uint8_t s : port.taken) model.take(s);
  uint32_t gain_reg = bench.read(KG_FE_BASE(band) + KG_FE_AGC_GAIN);
  uint32_t expected_reg = static_cast<uint32_t>(model.accumulator >> 8) | (static_cast<uint32_t>(model.accumulator & 0xFF) << 16);
  bench.checks.expect(gain_reg == expected_reg, "AGC_GAIN 0x%08x, model 0x%08x after %zu windows", gain_reg, expected_reg,
                      model.words.size());
  kgt::expect_read(bench, KG_FE_BASE(band) + KG_FE_AGC_COUNT, model.last_count, "AGC_COUNT of the last window");
  bench.checks.expect(port.gain == static_cast<unsigned>(model.accumulator >> 8), "fe_gain %u, model %d", port.gain,
                      model.accumulator >> 8);
  // every word the port saw after the enable is one the model went through, in order
  size_t w = 0;
  for (size_t k = gain_mark; k < port.gain_log.size(); k++) {
    while (w < model.words.size() && model.words[w] != port.gain_log[k].gain) w++;
    if (!bench.checks.expect(w < model.words.size() || port.gain_log[k].gain == start_gain,
                             "fe_gain %u after sample %llu is not in the model's sequence", port.gain_log[k].gain,
                             static_cast<unsigned long long>(port.gain_log[k].sample)))
      break;
  }

  // convergence and hold within two steps (1 dB) of the ideal word
  bool held = std::fabs(settled_gain - ideal) <= 2.0;
  for (size_t k = measure_mark; k < port.gain_log.size(); k++)
    held = held && std::fabs(port.gain_log[k].gain - ideal) <= 2.0;
  bench.checks.expect(held, "gain within two steps of %.1f from sample %zu on (at %zu: %u)", ideal, settle, settle,
                      settled_gain);

  // saturated samples: the counter against the codes, and the flagged blocks of the hold
  uint32_t saturated = 0, held_saturated = 0, blocks = 0, flagged = 0;
  for (size_t n = 0; n < port.taken.size(); n++) saturated += kgs::saturated(port.taken[n]);
  for (size_t b = settle / kgs::kBlock + 1; (b + 1) * kgs::kBlock <= port.taken.size(); b++) {
    bool any = false;
    for (size_t n = b * kgs::kBlock; n < (b + 1) * kgs::kBlock; n++) any = any || kgs::saturated(port.taken[n]);
    for (size_t n = b * kgs::kBlock; n < (b + 1) * kgs::kBlock; n++) held_saturated += kgs::saturated(port.taken[n]);
    blocks++;
    flagged += any;
  }
  kgt::expect_read(bench, KG_FE_BASE(band) + KG_FE_SATS, saturated, "SATS against the codes taken");
  double rate = blocks ? static_cast<double>(flagged) / blocks : 1.0;
  std::printf("sample_agc: start %u, ideal %.1f, gain at sample %zu %u, final %u, %zu windows, %u saturated samples "
              "in the hold (%.2g per sample), %u of %u blocks flagged (%.1f%%)\n",
              start_gain, ideal, settle, settled_gain, port.gain, model.words.size(), held_saturated,
              static_cast<double>(held_saturated) / (blocks * kgs::kBlock), flagged, blocks, 100.0 * rate);
  bench.checks.expect(blocks >= 90 && rate <= 0.05, "flagged blocks in the hold: %u of %u, at most 5%%", flagged, blocks);
}
