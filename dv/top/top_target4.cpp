#include "top_sample_util.h"

namespace {

constexpr uint32_t kResultRing = 0x00400000;
constexpr uint32_t kSnapshotBase = 0x01000000;
constexpr unsigned kDescriptor = 3;
constexpr unsigned kBins = 77, kSpacing = 263, kMs = 4;
constexpr uint64_t kPushSample = 102300;
constexpr double kTwoMs = 2.0e-3 * kgs::kBandRate;
constexpr double kCodeStep = 10230.0 / 1024.0;

// A new gain word quantizes the fifth band sample after the one that closed the AGC window
// (CDC FIFO and port pipeline), as target4_top prints for trial 1. The model trials quantize
// with this delay.
constexpr uint64_t kGainDelay = 5;

const uint32_t kNotchCtrl = KG_IC_NOTCH_CTRL_ENABLE | KG_IC_NOTCH_CTRL_POLE(6) | KG_IC_NOTCH_CTRL_STEP(4);

// the front end at its reset values with the AGC loop enabled (AGC_CTRL 0x1001)
kgm::FeSettings trial_fe() {
  kgm::FeSettings settings;
  settings.agc_enable = true;
  return settings;
}

// a short requantizer time constant (about 0.2 ms), so that its scale measures the level left
// by the notch before the capture
kgm::ReqSettings trial_req() {
  kgm::ReqSettings settings;
  settings.shift = 4;
  return settings;
}

// the snapshot scale that puts the requantizer's noise level (1,280 / S in 8-bit units) where
// the reset scale puts 32
uint32_t snapshot_scale(uint32_t req_scale) {
  double level = 1280.0 / std::max(req_scale & 0xFFFu, 1u);
  return static_cast<uint32_t>(std::min(std::lround(0x220 * 32.0 / level), 0xFFFFl));
}

// the capture job of target 4 (dwell on, chirp stage off), or its load twin
kgm::Job trial_job(unsigned tag, unsigned source) {
  kgm::Job job = kgm::Job::make(tag, 0, 0, source, kDescriptor, kMs, kBins, kSpacing, 0);
  job.word[0] |= 1u << 22;
  job.word[1] = (job.word[1] & 0x00FFFFFFu) | (0x60u << 24);
  return job;
}

// notch settling as the canceller section defines it: the first sample without the settle
// flag after an engage, counted only while the notch then stays engaged
struct SettleWatch {
  uint64_t settled_at[2] = {~0ull, ~0ull};

  void sample(const kgm::NotchModel* notch[2], uint64_t count) {
    for (unsigned n = 0; n < 2; n++) {
      uint32_t status = notch[n]->status();
      bool engaged = status & KG_IC_NOTCH_STATUS_ENGAGED;
      if (!engaged) settled_at[n] = ~0ull;
      else if (!(status & KG_IC_NOTCH_STATUS_SETTLING) && settled_at[n] == ~0ull) settled_at[n] = count;
    }
  }

  uint64_t first() const { return std::min(settled_at[0], settled_at[1]); }
};

// the model's band path: front end, both notches and the requantizer, one sample at a time
struct BandPath {
  kgm::FrontEndModel fe{trial_fe()};
  kgm::RequantizerModel requantizer{trial_req()};
  kgm::NotchModel notch0{kNotchCtrl, kgm::NotchShared()};
  kgm::NotchModel notch1{kNotchCtrl, kgm::NotchShared()};
  uint32_t floor = 0;
  std::vector<kgm::BandSample> stream;
  SettleWatch watch;
  uint32_t req_scale_at_push = 0;

  void take(uint8_t codes) {
    kgm::BandSample sample = fe.sample(codes);
    sample = kgm::notch_cascade(notch0, notch1, floor, sample);
    stream.push_back(sample);
    requantizer.code(sample);
    const kgm::NotchModel* notches[2] = {&notch0, &notch1};
    watch.sample(notches, stream.size());
    if (stream.size() == kPushSample) req_scale_at_push = requantizer.scale();
  }
};

double settle_ms(uint64_t sample) { return sample == ~0ull ? -1.0 : sample / kgs::kBandRate * 1e3; }

// code phase error in snapshot samples of a result against the band delay of the truth
double phase_error(double origin, unsigned phase, double delay) {
  double offset = std::fmod(origin + phase * kCodeStep - delay, 40920.0);
  if (offset < 0) offset += 40920.0;
  return std::fmin(offset, 40920.0 - offset) / kCodeStep;
}

bool read_trial(kg::Bench& bench, std::vector<float>& analog, double& delay) {
  std::string path = kgt::option("--analog");
  analog = kgs::read_analog(path);
  delay = kgs::truth_number(path + ".json", "delay_samples");
  size_t needed = kPushSample + 64 + kgm::capture_span(0);
  return bench.checks.expect(analog.size() >= 2 * needed && !std::isnan(delay),
                             "analog file '%s' of %zu samples or more with its truth", path.c_str(), needed);
}

}  // namespace

// One trial of target 4 at the level the figure needs. The front-end, canceller and
// resampler models (bit-exact to the RTL, see model_notch and model_capture) take the trial's
// analog file, quantized at the model's own gain word, and form the 4.096 Msps snapshot of a
// capture at sample 102,300; the snapshot is loaded by DMA and searched by the RTL with the
// target 4 job. The notch settling comes from the same models. target4_top runs the whole
// path through the RTL on one trial and checks that model and RTL agree.
KG_TEST(target4_model) {
  std::vector<float> analog;
  double delay = 0;
  if (!read_trial(bench, analog, delay)) return;

  BandPath path;
  std::vector<unsigned> gains(1, path.fe.gain_word());
  const uint64_t first = kPushSample;
  const size_t samples = first + kgm::capture_span(0);
  for (uint64_t n = 0; n < samples; n++) {
    unsigned gain = gains[n >= kGainDelay ? n - kGainDelay : 0];
    path.take(kg::FeDriver::quantize(analog[2 * n], analog[2 * n + 1], gain));
    gains.push_back(path.fe.gain_word());
  }
  uint32_t scale = snapshot_scale(path.req_scale_at_push);
  kgm::Capture capture = kgm::capture(path.stream, first, 0, kgm::centre_rate_word(0), scale);

  bench.power_on();
  bench.mem.set_latency(2, 30);
  bench.mem.set_backpressure(0.8);
  bench.mem.load(kSnapshotBase, capture.snapshot);
  kgt::setup_ring(bench, KG_RING_RESULT, kResultRing, 3, true);
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(1);
  kgt::write_descriptor(bench, kDescriptor, desc);
  kgm::Job job = trial_job(0x42, KG_JOB_SRC_LOAD);
  job.word[4] = kSnapshotBase;
  job.word[5] = static_cast<uint32_t>(capture.snapshot.size() / 16);
  bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "job push");
  bench.run_until([&] { return bench.read(KG_RING_BASE(KG_RING_RESULT) + KG_RING_WR_INDEX) >= 1; }, 1500000,
                  "the result");
  bench.run(5000);
  kgt::expect_read(bench, KG_RING_BASE(KG_RING_RESULT) + KG_RING_WR_INDEX, 1, "exactly one result");
  kgm::Record record = kgt::read_record(bench, kResultRing);

  kgm::AcqSettings settings;
  settings.sched_code = 0x7F;
  settings.sched_fwd = 0;
  settings.sched_inv = 0x1;
  kgm::Record expected = kgm::search_result(job, desc, {}, capture.snapshot, settings);
  kgt::expect_record(bench, record, expected, kgm::search_result_mask(), "result against the model");
  int other = bench.checks.failed;

  double origin = capture.origin / 65536.0;
  bool detected = record[0] & (1u << 19);
  unsigned phase = record[2] & 0xFFFF;
  double error = phase_error(origin, phase, delay);
  double truth_phase = std::fmod(delay - origin + 40920.0 * 4, 40920.0) / kCodeStep;
  uint64_t settled = path.watch.first();
  const kgm::NotchModel& notch = path.watch.settled_at[0] <= path.watch.settled_at[1] ? path.notch0 : path.notch1;
  std::printf("target4: trial %llu, detected %d, code phase %u, truth %.1f, error %.1f, settle %.3f ms, "
              "residue not measured, notch at %d Hz, %u cycles, other failures %d, REQ_SCALE %u, SCALE0 %u, "
              "%u parts clipped\n",
              static_cast<unsigned long long>(bench.seed), detected ? 1 : 0, phase, truth_phase, error,
              settle_ms(settled), notch.frequency(), record[9], other, path.req_scale_at_push, scale,
              capture.clip_count);
  bench.checks.expect(((record[0] >> 16) & 7) == KG_RES_DONE, "load job done, word 0 0x%08x", record[0]);
  bench.checks.expect(settled != ~0ull && settled <= kTwoMs, "a notch settled within 2 ms of the tone (sample %lld)",
                      static_cast<long long>(settled));
  bench.checks.expect(detected, "detected with the tone present");
  bench.checks.expect(!detected || error <= 1.0, "code phase within one sample: %u, truth %.1f", phase, truth_phase);
}

// The same trial through the whole top: the analog file at the L1 port with the AGC loop
// closed through fe_gain, the notches, a capture job pushed at sample 102,300. The port's
// samples are recorded and fed to the models, which must give the RTL's result word by word,
// its notch registers and a settle sample within one poll of the RTL's. Detection is printed,
// not judged, because make target4 judges it.
KG_TEST(target4_top) {
  std::vector<float> analog;
  double delay = 0;
  if (!read_trial(bench, analog, delay)) return;

  const int band = 0;
  bench.power_on();
  for (unsigned n = 0; n < 2; n++)
    kgt::write_ok(bench, KG_IC_BASE(band) + KG_IC_NOTCH_BASE(n) + KG_IC_NOTCH_CTRL, kNotchCtrl, "NOTCH_CTRL");
  bench.mem.set_latency(2, 30);
  bench.mem.set_backpressure(0.8);
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_AGC_CTRL, 0x1000u | KG_FE_AGC_CTRL_ENABLE, "AGC_CTRL");
  kgt::write_ok(bench, KG_IC_BASE(band) + KG_IC_REQ_CTRL, KG_IC_REQ_CTRL_SHIFT(trial_req().shift), "REQ_CTRL");
  kgt::setup_ring(bench, KG_RING_RESULT, kResultRing, 3, true);
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(1);
  kgt::write_descriptor(bench, kDescriptor, desc);
  bench.fe[band].analog = analog;
  bench.fe[band].loop = false;
  bench.fe[band].end = kPushSample + 64 + kgm::capture_span(0) + 2048;
  bench.fe[band].record = true;
  bench.fe[band].enabled = true;

  // the RTL's settle sample, polled every 2,000 cycles (about 182 samples)
  uint64_t rtl_settled[2] = {~0ull, ~0ull};
  auto poll = [&] {
    for (unsigned n = 0; n < 2; n++) {
      uint32_t status = bench.read(KG_IC_BASE(band) + KG_IC_NOTCH_BASE(n) + KG_IC_NOTCH_STATUS);
      if (!(status & KG_IC_NOTCH_STATUS_ENGAGED)) rtl_settled[n] = ~0ull;
      else if (!(status & KG_IC_NOTCH_STATUS_SETTLING) && rtl_settled[n] == ~0ull)
        rtl_settled[n] = bench.fe[band].delivered;
    }
  };
  while (bench.fe[band].delivered < kPushSample && !bench.simulation_error()) {
    uint64_t before = bench.cycle();
    bench.run(2000);
    poll();
    if (bench.cycle() == before) break;
  }

  uint32_t req_scale = bench.read(KG_IC_BASE(band) + KG_IC_REQ_SCALE) & 0xFFF;
  uint32_t scale = snapshot_scale(req_scale);
  kgt::write_ok(bench, KG_RS_BASE + KG_RS_SCALE0, scale, "SCALE0");
  kgm::Job job = trial_job(0x41, KG_JOB_SRC_CAPTURE);
  uint64_t before_push = bench.fe[band].delivered;
  bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "job push");
  uint64_t limit = bench.cycle() + 10000000;
  while (bench.read(KG_RING_BASE(KG_RING_RESULT) + KG_RING_WR_INDEX) < 1 && bench.cycle() < limit &&
         !bench.simulation_error()) {
    bench.run(20000);
    poll();
  }
  bench.checks.expect(bench.cycle() < limit, "the result within ten million cycles");
  bench.run_until([&] { return bench.fe[band].position >= bench.fe[band].end; }, 40 * 4096, "the rest of the samples");
  bench.run(4000);
  kgm::Record record = kgt::read_record(bench, kResultRing);

  // the models on the samples the port took
  const std::vector<uint8_t>& taken = bench.fe[band].taken;
  BandPath path;
  for (uint8_t codes : taken) path.take(codes);
  uint64_t origin = (static_cast<uint64_t>(record[11] & 0xFFFF) << 48) | (static_cast<uint64_t>(record[10]) << 16) |
                    (record[11] >> 16);
  uint64_t first = origin >= 0x98000 ? (origin - 0x98000) >> 16 : 0;
  bench.checks.expect((origin & 0xFFFF) == 0x8000 && first >= before_push && first <= before_push + 2048,
                      "capture origin 0x%llx after the push at sample %llu", static_cast<unsigned long long>(origin),
                      static_cast<unsigned long long>(before_push));
  bench.checks.expect(taken.size() >= first + kgm::capture_span(0), "the port took %zu samples, %zu needed",
                      taken.size(), static_cast<size_t>(first + kgm::capture_span(0)));
  kgm::Capture capture = kgm::capture(path.stream, first, 0, kgm::centre_rate_word(0), scale);
  kgm::AcqSettings settings;
  settings.sched_code = 0x7F;
  settings.sched_fwd = 0;
  settings.sched_inv = 0x1;
  kgm::Record expected = kgm::search_result(job, desc, {}, capture.snapshot, settings);
  uint32_t read_flags = 0;
  for (unsigned m = 0; m < job.ms(); m++) read_flags |= (capture.ms_flags_lo >> (4 * m)) & 0xF;
  expected[14] |= read_flags << 20;
  expected[10] = static_cast<uint32_t>(capture.origin >> 16);
  expected[11] = static_cast<uint32_t>((capture.origin >> 48) & 0xFFFF) | static_cast<uint32_t>((capture.origin & 0xFFFF) << 16);
  kgt::expect_record(bench, record, expected, kgm::search_result_mask(), "capture result against the model");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_CLIP_COUNT, capture.clip_count, "RS CLIP_COUNT");
  kgt::expect_read(bench, KG_IC_BASE(band) + KG_IC_REQ_SCALE, path.requantizer.scale(), "REQ_SCALE at the end");
  const kgm::NotchModel* notches[2] = {&path.notch0, &path.notch1};
  for (unsigned n = 0; n < 2; n++) {
    const uint32_t base = KG_IC_BASE(band) + KG_IC_NOTCH_BASE(n);
    kgt::expect_read(bench, base + KG_IC_NOTCH_STATUS, notches[n]->status(), "NOTCH_STATUS at the end");
    kgt::expect_read(bench, base + KG_IC_NOTCH_DEPTH, static_cast<uint32_t>(notches[n]->depth), "NOTCH_DEPTH at the end");
    kgt::expect_read(bench, base + KG_IC_NOTCH_FREQ, static_cast<uint32_t>(notches[n]->frequency()), "NOTCH_FREQ at the end");
  }

  // settling: the RTL's polled sample is at most one poll after the model's
  uint64_t rtl_first = std::min(rtl_settled[0], rtl_settled[1]), model_first = path.watch.first();
  bench.checks.expect(model_first != ~0ull && rtl_first != ~0ull && rtl_first >= model_first &&
                          rtl_first <= model_first + 400,
                      "settle sample %lld (RTL, polled) against %lld (model)", static_cast<long long>(rtl_first),
                      static_cast<long long>(model_first));

  // the gain word's delay from the model's window end to the port
  std::vector<uint64_t> model_changes;
  {
    kgm::FrontEndModel fe(trial_fe());
    unsigned gain = fe.gain_word();
    for (size_t n = 0; n < taken.size(); n++) {
      fe.sample(taken[n]);
      if (fe.gain_word() != gain) {
        gain = fe.gain_word();
        model_changes.push_back(n + 1);
      }
    }
  }
  // the port's log starts with the words it saw before the first sample
  std::vector<kg::GainChange> port_changes;
  for (const kg::GainChange& change : bench.fe[band].gain_log)
    if (change.sample > 0) port_changes.push_back(change);
  for (size_t k = 0; k < model_changes.size() && k < port_changes.size(); k++)
    std::printf("target4_top: gain change %zu to %u after sample %llu (model), first used on sample %llu "
                "(delay %lld)\n",
                k, port_changes[k].gain, static_cast<unsigned long long>(model_changes[k]),
                static_cast<unsigned long long>(port_changes[k].sample),
                static_cast<long long>(port_changes[k].sample - model_changes[k]));
  bench.checks.expect(!model_changes.empty() && model_changes.size() == port_changes.size(),
                      "%zu gain changes in the model, %zu at the port", model_changes.size(), port_changes.size());
  for (size_t k = 0; k < model_changes.size() && k < port_changes.size(); k++)
    bench.checks.expect(port_changes[k].sample == model_changes[k] + kGainDelay,
                        "gain change %zu used from sample %llu, model window end %llu plus %llu", k,
                        static_cast<unsigned long long>(port_changes[k].sample),
                        static_cast<unsigned long long>(model_changes[k]),
                        static_cast<unsigned long long>(kGainDelay));

  bool detected = record[0] & (1u << 19);
  unsigned phase = record[2] & 0xFFFF;
  std::printf("target4_top: trial %llu, detected %d, code phase %u, error %.1f, settle %.3f ms (RTL, polled), "
              "%.3f ms (model), REQ_SCALE %u, SCALE0 %u, %u cycles, model word 2 0x%08x, RTL 0x%08x\n",
              static_cast<unsigned long long>(bench.seed), detected ? 1 : 0, phase,
              phase_error(origin / 65536.0, phase, delay), settle_ms(rtl_first), settle_ms(model_first), req_scale,
              scale, record[9], expected[2], record[2]);
  bench.checks.expect(((record[0] >> 16) & 7) == KG_RES_DONE, "capture job done, word 0 0x%08x", record[0]);
}
