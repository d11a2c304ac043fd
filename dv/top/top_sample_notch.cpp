#include "top_sample_util.h"

namespace {

constexpr uint32_t kResultRing = 0x00400000;
constexpr uint32_t kDumpRing = 0x00600000;
constexpr uint32_t kMeasRing = 0x00700000;
constexpr unsigned kRingLog2 = 6;
constexpr unsigned kFlatDescriptor = 20;
constexpr unsigned kToneChannel = 12;
constexpr unsigned kFloorChannel = 13;
constexpr double kTwoMs = 2.0e-3 * kgs::kBandRate;
// the floor channel sits 500 kHz above the tone, outside the notch and on a null of a 1 ms dump
constexpr double kFloorOffset = 500000.0;

uint32_t notch_status(kg::Bench& bench, int band, unsigned notch) {
  return bench.read(KG_IC_BASE(band) + KG_IC_NOTCH_BASE(notch) + KG_IC_NOTCH_STATUS);
}

// a notch counts as settled when it reads ENGAGED and no longer SETTLING
bool settled(uint32_t status) { return (status & 1u) && !(status & 2u); }

// a code of constant chips (output masks zero), so a channel on it measures the power of the
// ring at its carrier frequency over each code period
kgm::CodeDescriptor flat_code() {
  kgm::CodeDescriptor desc;
  desc.word[0] = (9u << 4) | (9u << 8) | (1023u << 16);
  desc.word[1] = (1u << 2) | (1u << 9);
  desc.word[2] = (1u << 1) | (1u << 2) | (1u << 5) | (1u << 7) | (1u << 8) | (1u << 9);
  desc.word[3] = 0x03FF03FFu;
  desc.word[4] = 0;
  return desc;
}

void start_probe(kg::Bench& bench, unsigned channel, double frequency) {
  kgm::ChannelStart start = kgs::ca_start(channel, 0, 4, 0.0, 1.023e6, frequency, 0.0);
  start.code_phase = 0;
  kgs::start_channel(bench, start, kFlatDescriptor);
}

// the two probes: tone channel on the tone, floor channel off it
void setup_probes(kg::Bench& bench, double tone_hz) {
  kgt::write_descriptor(bench, kFlatDescriptor, flat_code());
  start_probe(bench, kToneChannel, tone_hz);
  start_probe(bench, kFloorChannel, tone_hz + kFloorOffset);
}

struct ProbeDump {
  uint64_t opening = 0;
  uint64_t closing = 0;
  unsigned flags = 0;
  double tone = 0;
  double floor = 0;
};

double prompt_power(const kgm::Record& dump) {
  double i = static_cast<int32_t>(dump[8]), q = static_cast<int32_t>(dump[9]);
  return i * i + q * q;
}

// pairs the dumps of the two probes by their closing epoch
std::vector<ProbeDump> probe_dumps(kg::Bench& bench) {
  uint32_t count = bench.read(KG_RING_BASE(KG_RING_DUMP) + KG_RING_WR_INDEX);
  std::vector<kgm::Record> all =
      kgs::ring_records(bench, kDumpRing, kRingLog2, 0, std::min<uint32_t>(count, 1u << kRingLog2));
  std::vector<ProbeDump> pairs;
  uint64_t opening = 4 * kgs::kBlock;
  for (const kgm::Record& tone : all) {
    if (((tone[0] >> 8) & 0x3F) != kToneChannel) continue;
    for (const kgm::Record& other : all) {
      if (((other[0] >> 8) & 0x3F) != kFloorChannel || other[1] != tone[1]) continue;
      ProbeDump pair;
      pair.opening = opening;
      pair.closing = kgs::closing_sample(tone);
      pair.flags = ((tone[0] | other[0]) >> 24) & 0xF;
      pair.tone = prompt_power(tone);
      pair.floor = prompt_power(other);
      pairs.push_back(pair);
    }
    opening = kgs::closing_sample(tone);
  }
  return pairs;
}

double decibels(double ratio) { return 10.0 * std::log10(std::max(ratio, 1e-12)); }

// tone residue in every dump from a band sample on that carries no flag, against the floor
// probe's mean power; returns the worst ratio in dB, or NaN without such a dump
double worst_residue(const std::vector<ProbeDump>& dumps, uint64_t from, unsigned* count = nullptr) {
  double floor = 0;
  unsigned n = 0;
  for (const ProbeDump& d : dumps)
    if (d.opening >= from) {
      floor += d.floor;
      n++;
    }
  if (!n) return NAN;
  floor /= n;
  double worst = -1e9;
  unsigned clean = 0;
  for (const ProbeDump& d : dumps)
    if (d.opening >= from && !d.flags) {
      worst = std::max(worst, decibels(d.tone / std::max(floor, 1.0)));
      clean++;
    }
  if (count) *count = clean;
  return clean ? worst : NAN;
}

// both notches at the control word of the canceller section's figures: ENABLE, POLE 6, STEP 4
void enable_notches(kg::Bench& bench, int band) {
  for (unsigned notch = 0; notch < 2; notch++)
    kgt::write_ok(bench, KG_IC_BASE(band) + KG_IC_NOTCH_BASE(notch) + KG_IC_NOTCH_CTRL,
                  KG_IC_NOTCH_CTRL_ENABLE | KG_IC_NOTCH_CTRL_POLE(6) | KG_IC_NOTCH_CTRL_STEP(4), "NOTCH_CTRL");
}

// the AGC's faster set-up of the front-end section
void fast_agc(kg::Bench& bench, int band) {
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_AGC_LOOP, KG_FE_AGC_LOOP_GAIN(16) | KG_FE_AGC_LOOP_LEVEL(11), "AGC_LOOP");
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_AGC_SETPOINT, 18, "AGC_SETPOINT");
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_AGC_CTRL, KG_FE_AGC_CTRL_ENABLE | KG_FE_AGC_CTRL_WINDOW(13), "AGC_CTRL");
}

// polls the notch status of a band while the port takes samples. A notch's settled sample is
// its first sample without the settle flag after an engage, when it then stays engaged, so a
// release clears the notch's mark; the poll puts the mark at most one interval late.
struct NotchWatch {
  uint64_t first_engaged = ~0ull;
  uint64_t settled_at[2] = {~0ull, ~0ull};
  bool engaged_now = false;
  unsigned releases_seen = 0;

  void poll(kg::Bench& bench, int band) {
    bool any = false;
    for (unsigned notch = 0; notch < 2; notch++) {
      uint32_t status = notch_status(bench, band, notch);
      bool engaged = status & KG_IC_NOTCH_STATUS_ENGAGED;
      any = any || engaged;
      if (engaged && first_engaged == ~0ull) first_engaged = bench.fe[band].delivered;
      if (!engaged && settled_at[notch] != ~0ull) {
        settled_at[notch] = ~0ull;
        releases_seen++;
      }
      if (settled(status) && settled_at[notch] == ~0ull) settled_at[notch] = bench.fe[band].delivered;
    }
    engaged_now = any;
  }

  uint64_t first_settled() const { return std::min(settled_at[0], settled_at[1]); }

  void run_to(kg::Bench& bench, int band, uint64_t samples, uint64_t poll_cycles = 2000) {
    while (bench.fe[band].delivered < samples && !bench.simulation_error()) {
      uint64_t before = bench.cycle();
      bench.run(poll_cycles);
      poll(bench, band);
      if (bench.cycle() == before) break;
    }
  }
};

// the tone's frequency from a settled notch, in Hz
int32_t notch_freq(kg::Bench& bench, int band, const NotchWatch& watch) {
  unsigned notch = watch.settled_at[0] <= watch.settled_at[1] ? 0 : 1;
  return static_cast<int32_t>(bench.read(KG_IC_BASE(band) + KG_IC_NOTCH_BASE(notch) + KG_IC_NOTCH_FREQ));
}

bool load_analog(kg::Bench& bench, int band, const char* option, size_t minimum) {
  std::string path = kgt::option(option);
  bench.fe[band].analog = kgs::read_analog(path);
  bench.fe[band].loop = false;
  return bench.checks.expect(bench.fe[band].analog.size() >= 2 * minimum, "analog file '%s' of %zu samples or more",
                             path.c_str(), minimum);
}

double analog_truth(const char* key) { return kgs::truth_number(kgt::option("--analog") + ".json", key); }

}  // namespace

// One trial of target 4: the worked case of target 1 (satellite 1 at 40 dB-Hz, 3,200 Hz, code
// phase near 1,000 snapshot samples) with a CW tone 40 dB above the band noise, live through
// the port, the AGC at its reset values, the notches at the canceller section's control word
// and a capture job pushed 2.5 ms after the tone. The notch must read settled within 2 ms of the tone, and the job must detect the
// satellite with its code phase within one sample. The summary of make target4 counts trials.
KG_TEST(target4) {
  const int band = 0;
  const uint64_t push_sample = 102300;
  if (!load_analog(bench, band, "--analog", 770000)) return;
  double delay = analog_truth("delay_samples"), tone_hz = analog_truth("freq_hz");
  if (!bench.checks.expect(!std::isnan(delay) && !std::isnan(tone_hz), "truth of the trial"))
    return;

  bench.power_on();
  enable_notches(bench, band);
  bench.mem.set_latency(2, 30);
  bench.mem.set_backpressure(0.8);
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_AGC_CTRL, 0x1000u | KG_FE_AGC_CTRL_ENABLE, "AGC_CTRL");
  // a short requantizer time constant (about 0.2 ms), so that its scale measures the level
  // left by the notch before the capture
  kgt::write_ok(bench, KG_IC_BASE(band) + KG_IC_REQ_CTRL, KG_IC_REQ_CTRL_SHIFT(4), "REQ_CTRL");
  kgt::setup_ring(bench, KG_RING_RESULT, kResultRing, 3, true);
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kRingLog2, true);
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(1);
  kgt::write_descriptor(bench, 3, desc);
  setup_probes(bench, tone_hz);
  bench.fe[band].enabled = true;

  NotchWatch watch;
  watch.run_to(bench, band, push_sample);

  // the requantizer holds Gaussian noise at 5 levels, which is 1,280 / S in 8-bit units; the
  // snapshot scale then puts that level where the reset scale puts 32
  uint32_t req_scale = bench.read(KG_IC_BASE(band) + KG_IC_REQ_SCALE) & 0xFFF;
  double level = 1280.0 / std::max(req_scale, 1u);
  uint32_t scale = static_cast<uint32_t>(std::min(std::lround(0x220 * 32.0 / level), 0xFFFFl));
  kgt::write_ok(bench, KG_RS_BASE + KG_RS_SCALE0, scale, "SCALE0");
  const unsigned bins = 77, spacing = 263, ms = 4;
  kgm::Job job = kgm::Job::make(0x41, band, 0, KG_JOB_SRC_CAPTURE, 3, ms, bins, spacing, 0);
  job.word[0] |= 1u << 22;
  job.word[1] = (job.word[1] & 0x00FFFFFFu) | (0x60u << 24);
  bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "job push");
  // the notch must stay engaged through the capture for its settle to count
  uint64_t limit = bench.cycle() + 10000000;
  while (bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX) < 1 && bench.cycle() < limit && !bench.simulation_error()) {
    bench.run(20000);
    watch.poll(bench, band);
  }
  bench.checks.expect(bench.cycle() < limit, "the result within ten million cycles");
  bench.run(2000);
  int other = bench.checks.failed;
  kgm::Record record = kgt::read_record(bench, kResultRing);

  uint64_t whole = record[10] | (static_cast<uint64_t>(record[11] & 0xFFFF) << 32);
  double origin = static_cast<double>(whole) + (record[11] >> 16) / 65536.0;
  bool detected = record[0] & (1u << 19);
  unsigned phase = record[2] & 0xFFFF;
  const double step = 10230.0 / 1024.0;
  double offset = std::fmod(origin + phase * step - delay, 40920.0);
  if (offset < 0) offset += 40920.0;
  double error = std::fmin(offset, 40920.0 - offset) / step;
  double truth_phase = std::fmod(delay - origin + 40920.0 * 4, 40920.0) / step;
  double settle_ms = watch.first_settled() == ~0ull ? -1.0 : watch.first_settled() / kgs::kBandRate * 1e3;
  unsigned clean = 0;
  double residue_db = worst_residue(probe_dumps(bench), static_cast<uint64_t>(kTwoMs), &clean);
  int32_t freq = notch_freq(bench, band, watch);
  uint32_t clipped = bench.read(KG_RS_BASE + KG_RS_CLIP_COUNT);
  std::printf("target4: trial %llu, detected %d, code phase %u, truth %.1f, error %.1f, settle %.3f ms, residue %.1f dB "
              "over %u dumps, notch at %d Hz, %u cycles, other failures %d, REQ_SCALE %u, SCALE0 %u, %u parts "
              "clipped\n",
              static_cast<unsigned long long>(bench.seed), detected ? 1 : 0, phase, truth_phase, error, settle_ms,
              residue_db, clean, freq, record[9], other, req_scale, scale, clipped);
  bench.checks.expect(((record[0] >> 16) & 7) == KG_RES_DONE, "capture job done, word 0 0x%08x", record[0]);
  bench.checks.expect(watch.first_settled() != ~0ull && watch.first_settled() <= kTwoMs,
                      "a notch reads settled within 2 ms of the tone (first settled at sample %lld)",
                      static_cast<long long>(watch.first_settled()));
  bench.checks.expect(detected, "detected with the tone present");
  bench.checks.expect(!detected || error <= 1.0, "code phase within one sample: %u, truth %.1f", phase, truth_phase);
}

// Noise and four satellites at 50 dB-Hz with the AGC's faster set-up: no notch engages.
KG_TEST(notch_quiet) {
  const int band = 0;
  if (!load_analog(bench, band, "--analog", 250000)) return;
  bench.power_on();
  enable_notches(bench, band);
  fast_agc(bench, band);
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);
  bench.fe[band].enabled = true;
  NotchWatch watch;
  uint64_t ever = ~0ull;
  while (bench.fe[band].delivered < 245000 && !bench.simulation_error()) {
    watch.run_to(bench, band, bench.fe[band].delivered + 2000, 5000);
    for (int b = 0; b < kg::kBands; b++) {
      watch.poll(bench, b);
      if (watch.engaged_now && ever == ~0ull) ever = bench.fe[band].delivered;
    }
  }
  bench.checks.expect(ever == ~0ull, "no notch engages without a tone (engaged at sample %lld)",
                      static_cast<long long>(ever));
  uint32_t irq = bench.read(KG_IRQ_STATUS);
  for (int b = 0; b < kg::kBands; b++)
    bench.checks.expect(!(irq & KG_IRQ_IC(b, KG_IC_EVT_ENGAGE)), "band %d ENGAGE event without a tone, IRQ_STATUS 0x%08x",
                        b, irq);
  std::printf("notch_quiet: %llu samples, gain word %u, IRQ_STATUS 0x%08x\n",
              static_cast<unsigned long long>(bench.fe[band].delivered), bench.fe[band].gain, irq);
}

// A tone 40 dB above the noise from 0.5 ms on and a settled notch, then blanking bursts (design
// review finding 5): in every dump without a flag from 2 ms after the tone on, the tone stays
// removed. The gain word stays at 32, so that the bursts do not move the AGC.
KG_TEST(notch_blank) {
  const int band = 0;
  if (!load_analog(bench, band, "--analog", 290000)) return;
  double tone_hz = analog_truth("freq_hz"), onset = analog_truth("start");
  if (!bench.checks.expect(!std::isnan(onset), "tone onset in the truth")) return;
  bench.power_on();
  enable_notches(bench, band);
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_BLANK_CTRL, KG_FE_BLANK_CTRL_ENABLE | KG_FE_BLANK_CTRL_THRESHOLD(26),
                "BLANK_CTRL");
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_BLANK_HOLDOFF, 20, "BLANK_HOLDOFF");
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kRingLog2, true);
  setup_probes(bench, tone_hz);
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);
  bench.fe[band].enabled = true;
  NotchWatch watch;
  watch.run_to(bench, band, 286000);
  bench.run(40000);

  std::vector<ProbeDump> dumps = probe_dumps(bench);
  unsigned blanked = 0;
  for (const ProbeDump& d : dumps) blanked += (d.flags & kgm::FLAG_BLANK) != 0;
  unsigned clean = 0;
  double worst = worst_residue(dumps, static_cast<uint64_t>(onset + kTwoMs), &clean);
  for (const ProbeDump& d : dumps)
    std::printf("notch_blank: dump %llu to %llu, flags 0x%x, tone %.1f dB over the floor\n",
                static_cast<unsigned long long>(d.opening), static_cast<unsigned long long>(d.closing), d.flags,
                decibels(d.tone / std::max(d.floor, 1.0)));
  unsigned settling = 0;
  for (const ProbeDump& d : dumps) settling += (d.flags & kgm::FLAG_SETTLE) != 0;
  bench.checks.expect(blanked >= 1 && clean >= 2, "the bursts are blanked (%u dumps) and %u dumps carry no flag", blanked,
                      clean);
  bench.checks.expect(settling >= 1, "the samples after the engage carry the settle flag (%u dumps)", settling);
  bench.checks.expect(watch.first_settled() != ~0ull && watch.first_settled() <= onset + kTwoMs,
                      "a notch reads settled within 2 ms of the tone (first at sample %lld)",
                      static_cast<long long>(watch.first_settled()));
  bench.checks.expect(!std::isnan(worst) && worst <= 10.0,
                      "tone residue in dumps without a flag from 2 ms on: worst %.1f dB over the floor, at most 10 dB",
                      worst);
  int32_t freq = notch_freq(bench, band, watch);
  bench.checks.expect(std::fabs(freq - tone_hz) <= 5000.0, "notch FREQ %d Hz, tone %.0f Hz", freq, tone_hz);
}

// A tone 40 dB above the noise that appears after 5 ms of noise alone (design review finding
// 6): a notch engages and settles within 2 ms of its start, and the tone is removed after.
KG_TEST(notch_late) {
  const int band = 0;
  if (!load_analog(bench, band, "--analog", 500000)) return;
  double tone_hz = analog_truth("freq_hz"), onset = analog_truth("start");
  if (!bench.checks.expect(!std::isnan(onset) && onset > 0, "tone onset in the truth")) return;
  bench.power_on();
  enable_notches(bench, band);
  fast_agc(bench, band);
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kRingLog2, true);
  setup_probes(bench, tone_hz);
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);
  bench.fe[band].enabled = true;
  NotchWatch watch;
  watch.run_to(bench, band, static_cast<uint64_t>(onset));
  bool early = watch.first_engaged != ~0ull;
  uint32_t irq_before = bench.read(KG_IRQ_STATUS);
  watch.run_to(bench, band, 495000);
  bench.run(40000);

  uint32_t irq = bench.read(KG_IRQ_STATUS);
  unsigned clean = 0, settling = 0;
  std::vector<ProbeDump> dumps = probe_dumps(bench);
  for (const ProbeDump& d : dumps) {
    bool flagged = d.flags & kgm::FLAG_SETTLE;
    settling += flagged;
    bench.checks.expect(!flagged || d.closing > onset, "settle flag before the tone, in samples %llu to %llu",
                        static_cast<unsigned long long>(d.opening), static_cast<unsigned long long>(d.closing));
  }
  bench.checks.expect(settling >= 1, "the samples after the engage carry the settle flag (%u dumps)", settling);
  double worst = worst_residue(dumps, static_cast<uint64_t>(onset + kTwoMs), &clean);
  std::printf("notch_late: tone at %.0f, first engaged %lld, first settled %lld, residue %.1f dB over %u dumps\n", onset,
              static_cast<long long>(watch.first_engaged), static_cast<long long>(watch.first_settled()), worst, clean);
  bench.checks.expect(!early && !(irq_before & KG_IRQ_IC(band, KG_IC_EVT_ENGAGE)), "no notch engaged on noise alone");
  bench.checks.expect(irq & KG_IRQ_IC(band, KG_IC_EVT_ENGAGE), "ENGAGE event after the tone, IRQ_STATUS 0x%08x", irq);
  bench.checks.expect(watch.first_settled() != ~0ull && watch.first_settled() <= onset + kTwoMs,
                      "a notch reads settled within 2 ms of the tone's start (first at sample %lld)",
                      static_cast<long long>(watch.first_settled()));
  bench.checks.expect(clean >= 1 && !std::isnan(worst) && worst <= 10.0,
                      "tone residue from 2 ms after the start: worst %.1f dB over the floor, at most 10 dB", worst);
  int32_t freq = notch_freq(bench, band, watch);
  bench.checks.expect(std::fabs(freq - tone_hz) <= 5000.0, "notch FREQ %d Hz, tone %.0f Hz", freq, tone_hz);
}

// A jammer 30 dB above the noise sweeps through the band over the first 7 ms while a channel
// tracks satellite 2 at 50 dB-Hz, then vanishes: every measurement that claims code lock is on the satellite (the
// others are marked by the lock flags), no notch stays engaged, every engage is followed by a
// release, and the channel is locked on the satellite at the end.
KG_TEST(notch_sweep) {
  const int band = 0;
  if (!load_analog(bench, band, "--analog", 500000)) return;
  std::string json = kgt::option("--analog") + ".json";
  double delay = kgs::truth_number(json, "delay_samples"), code_rate = kgs::truth_number(json, "code_rate_chips_per_s");
  double doppler = kgs::truth_number(json, "doppler_hz"), phase = kgs::truth_number(json, "carrier_phase_rad");
  double onset = kgs::truth_number(json, "start"), stop = kgs::truth_number(json, "stop");
  if (!bench.checks.expect(!std::isnan(delay) && !std::isnan(code_rate) && !std::isnan(onset) && !std::isnan(stop),
                           "truth of the run"))
    return;

  bench.power_on();
  enable_notches(bench, band);
  bench.mem.set_latency(2, 20);
  bench.mem.set_backpressure(0.8);
  // the loop moves one step per window, so it starts at the jammer's gain word
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_AGC_MANUAL, 9, "AGC_MANUAL");
  fast_agc(bench, band);
  kgt::write_ok(bench, KG_TRK_BASE + KG_TRK_CN0_CTRL, 0x00000302, "CN0_CTRL, windows of four dumps");
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(2);
  kgt::write_descriptor(bench, 7, desc);
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kRingLog2, true);
  kgt::setup_ring(bench, KG_RING_MEAS, kMeasRing, kRingLog2, true);
  kgm::ChannelStart start = kgs::ca_start(5, band, 4, delay, code_rate, doppler, phase);
  kgs::start_channel(bench, start, 7);
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_PERIOD, 40920, "PERIOD");
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_CTRL, KG_MEAS_CTRL_PERIODIC, "CTRL");
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);
  bench.fe[band].enabled = true;
  NotchWatch watch;
  watch.run_to(bench, band, 495000);
  bench.run(40000);
  watch.poll(bench, band);

  uint32_t irq = bench.read(KG_IRQ_STATUS);
  bool engaged = irq & KG_IRQ_IC(band, KG_IC_EVT_ENGAGE), released = irq & KG_IRQ_IC(band, KG_IC_EVT_RELEASE);
  bench.checks.expect(!watch.engaged_now, "no notch engaged after the jammer vanished");
  bench.checks.expect(!engaged || released, "every engage is followed by a release: IRQ_STATUS 0x%08x", irq);

  uint32_t dumps = bench.read(KG_RING_BASE(KG_RING_DUMP) + KG_RING_WR_INDEX);
  std::vector<kgm::Record> seen = kgs::ring_records(bench, kDumpRing, kRingLog2, 0, std::min<uint32_t>(dumps, 64));
  uint32_t records = bench.read(KG_RING_BASE(KG_RING_MEAS) + KG_RING_WR_INDEX);
  std::vector<kgm::Record> meas = kgs::ring_records(bench, kMeasRing, kRingLog2, 0, std::min<uint32_t>(records, 64));
  bench.checks.expect(dumps >= 6 && records >= 6, "%u dumps and %u measurement records", dumps, records);
  // a record that claims code lock must be on the satellite; one that is not carries no lock
  auto chip_error = [&](const kgm::Record& m, uint64_t epoch) {
    double latched = (m[5] & 0xFFFF) + m[4] / 4294967296.0;
    double truth = std::fmod((static_cast<double>(epoch) - delay) / kgs::kBandRate * code_rate, 1023.0);
    if (truth < 0) truth += 1023.0;
    double error = std::fabs(latched - truth);
    return std::fmin(error, 1023.0 - error);
  };
  unsigned flagged = 0;
  for (const kgm::Record& d : seen) flagged += (d[0] >> 24) & 0xF ? 1 : 0;
  unsigned unlocked = 0;
  for (const kgm::Record& m : meas) {
    uint64_t epoch = m[2] | (static_cast<uint64_t>(m[3] & 0xFFFF) << 32);
    // the monitor is disabled, so every record carries its quiet state
    kgt::expect_monitor_words(bench, m, kgm::monitor_quiet(), "measurement record");
    bool locked = ((m[10] >> 16) & 0xFF) & KG_LOCK_CODE;
    if (!locked && epoch >= onset) unlocked++;
    double error = chip_error(m, epoch);
    bench.checks.expect(!locked || error < 0.5, "measurement at %llu claims code lock %.4f chips from the truth",
                        static_cast<unsigned long long>(epoch), error);
  }
  if (!meas.empty()) {
    const kgm::Record& last = meas.back();
    uint64_t epoch = last[2] | (static_cast<uint64_t>(last[3] & 0xFFFF) << 32);
    double error = chip_error(last, epoch);
    std::printf("notch_sweep: %u dumps (%u with flags), %u records (%u without code lock from the jammer on), last "
                "at %llu: %.4f chips from the truth, lock 0x%02x, IRQ_STATUS 0x%08x, first engaged %lld\n",
                dumps, flagged, records, unlocked, static_cast<unsigned long long>(epoch), error, (last[10] >> 16) & 0xFF, irq,
                static_cast<long long>(watch.first_engaged));
    bench.checks.expect(epoch > stop && error < 0.5 && ((last[10] >> 16) & KG_LOCK_CODE),
                        "after the jammer: code lock and the code phase within half a chip (%.4f)", error);
  }
}

namespace {

// Two CW tones of equal power, together 40 dB above the band noise, from --onset on, with the
// AGC's faster set-up and both notches at the canceller section's control word: each notch
// must take one tone (FREQ within --pull Hz of its own tone) and read settled within 2 ms of
// the onset. The port's samples are recorded and run through the model of the front end and
// the notch cascade: each notch's settled sample must lie within one poll interval before the
// one seen, and DEPTH, STATUS and FREQ of both notches must equal the model's at the end.
void run_equal_tones(kg::Bench& bench, const char* name) {
  const int band = 0;
  if (!load_analog(bench, band, "--analog", 240000)) return;
  double tone_a = std::atof(kgt::option("--tone-a").c_str()), tone_b = std::atof(kgt::option("--tone-b").c_str());
  double onset = std::atof(kgt::option("--onset").c_str()), pull = std::atof(kgt::option("--pull").c_str());
  if (!bench.checks.expect(tone_a != tone_b && onset > 0 && pull > 0, "tones, onset and pull on the command line"))
    return;

  bench.power_on();
  enable_notches(bench, band);
  fast_agc(bench, band);
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);
  bench.fe[band].record = true;
  bench.fe[band].enabled = true;
  NotchWatch watch;
  const uint64_t poll_cycles = 1000;
  watch.run_to(bench, band, static_cast<uint64_t>(onset), poll_cycles);
  bool early = watch.first_engaged != ~0ull;
  watch.run_to(bench, band, bench.fe[band].analog.size() / 2, poll_cycles);
  bench.run(40000);
  uint32_t irq = bench.read(KG_IRQ_STATUS);

  // the model on the samples the port took
  std::vector<uint8_t>& taken = bench.fe[band].taken;
  kgm::FrontEndModel fe(kgm::FeSettings{});
  kgm::NotchShared shared;
  const uint32_t ctrl = KG_IC_NOTCH_CTRL_ENABLE | KG_IC_NOTCH_CTRL_POLE(6) | KG_IC_NOTCH_CTRL_STEP(4);
  kgm::NotchModel notch0(ctrl, shared), notch1(ctrl, shared);
  kgm::NotchModel* models[2] = {&notch0, &notch1};
  uint32_t floor = 0;
  uint64_t model_settled[2] = {~0ull, ~0ull};
  for (size_t n = 0; n < taken.size(); n++) {
    kgm::notch_cascade(notch0, notch1, floor, fe.sample(taken[n]));
    for (unsigned k = 0; k < 2; k++) {
      if (!models[k]->engaged) model_settled[k] = ~0ull;
      else if (models[k]->settle == 0 && model_settled[k] == ~0ull) model_settled[k] = n + 1;
    }
  }

  double settle_ms[2];
  int32_t freq[2];
  for (unsigned k = 0; k < 2; k++) {
    const uint32_t base = KG_IC_BASE(band) + KG_IC_NOTCH_BASE(k);
    uint32_t status = bench.read(base + KG_IC_NOTCH_STATUS);
    freq[k] = static_cast<int32_t>(bench.read(base + KG_IC_NOTCH_FREQ));
    settle_ms[k] = watch.settled_at[k] == ~0ull ? -1.0 : (watch.settled_at[k] - onset) / kgs::kBandRate * 1e3;
    double model_ms = model_settled[k] == ~0ull ? -1.0 : (model_settled[k] - onset) / kgs::kBandRate * 1e3;
    std::printf("%s: notch %u: FREQ %d Hz, settled %.3f ms after the onset (model %.3f ms), DEPTH %d, "
                "STATUS 0x%08x\n",
                name, k, freq[k], settle_ms[k], model_ms, static_cast<int32_t>(bench.read(base + KG_IC_NOTCH_DEPTH)), status);
    bench.checks.expect(status & KG_IC_NOTCH_STATUS_ENGAGED, "notch %u engaged at the end, STATUS 0x%08x", k, status);
    bench.checks.expect(watch.settled_at[k] != ~0ull && watch.settled_at[k] <= onset + kTwoMs,
                        "notch %u settled within 2 ms of the onset: %.3f ms", k, settle_ms[k]);
    bench.checks.expect(model_settled[k] != ~0ull && watch.settled_at[k] != ~0ull &&
                            watch.settled_at[k] >= model_settled[k] && watch.settled_at[k] <= model_settled[k] + 300,
                        "notch %u settled at sample %lld, the model at %lld", k,
                        static_cast<long long>(watch.settled_at[k]), static_cast<long long>(model_settled[k]));
    kgt::expect_read(bench, base + KG_IC_NOTCH_DEPTH, static_cast<uint32_t>(models[k]->depth), "NOTCH_DEPTH");
    kgt::expect_read(bench, base + KG_IC_NOTCH_STATUS, models[k]->status(), "NOTCH_STATUS");
    kgt::expect_read(bench, base + KG_IC_NOTCH_FREQ, static_cast<uint32_t>(models[k]->frequency()), "NOTCH_FREQ");
  }

  // one tone each
  bool straight = std::fabs(freq[0] - tone_a) <= pull && std::fabs(freq[1] - tone_b) <= pull;
  bool crossed = std::fabs(freq[0] - tone_b) <= pull && std::fabs(freq[1] - tone_a) <= pull;
  bench.checks.expect(straight || crossed, "one notch on each tone: FREQ %d and %d Hz, tones %.0f and %.0f Hz, %.0f Hz "
                      "allowed", freq[0], freq[1], tone_a, tone_b, pull);
  bench.checks.expect(!early, "no notch engaged before the onset");
  bench.checks.expect(irq & KG_IRQ_IC(band, KG_IC_EVT_ENGAGE), "ENGAGE event, IRQ_STATUS 0x%08x", irq);
  bench.checks.expect(taken.size() == bench.fe[band].delivered, "%zu samples recorded, %llu delivered", taken.size(),
                      static_cast<unsigned long long>(bench.fe[band].delivered));
}

}  // namespace

KG_TEST(notch_tones_1m) { run_equal_tones(bench, "notch_tones_1m"); }

KG_TEST(notch_tones_200k) { run_equal_tones(bench, "notch_tones_200k"); }
