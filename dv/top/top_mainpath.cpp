#include <cmath>
#include <cstdlib>

#include "kg_top_util.h"

namespace {

constexpr uint32_t kResultRing = 0x00400000;
constexpr uint32_t kDumpRing = 0x00600000;
constexpr uint32_t kMeasRing = 0x00700000;
constexpr unsigned kRingLog2 = 6;
constexpr unsigned kDescriptor = 9;
constexpr unsigned kChannel = 3;
constexpr unsigned kSecondChannel = 4;
constexpr double kBandRate = 40.92e6;
constexpr uint32_t kEpochPeriod = 40920;

double truth_number(const std::string& json_path, const char* key) {
  std::vector<uint8_t> bytes = kgt::read_file(json_path);
  std::string text(bytes.begin(), bytes.end());
  size_t at = text.find(std::string("\"") + key + "\"");
  if (at == std::string::npos) return NAN;
  return std::strtod(text.c_str() + text.find(':', at) + 1, nullptr);
}

double circular(double value, double period) {
  double r = std::fmod(value, period);
  if (r < 0) r += period;
  return std::fmin(r, period - r);
}

uint32_t ring_index(kg::Bench& bench, unsigned ring) { return bench.read(KG_RING_BASE(ring) + KG_RING_WR_INDEX); }

}  // namespace

// The main path on live L1 samples: a capture job with the dwell and a handoff, the channel it
// starts, its dumps and its measurement records with code lock, then a reuse job after a band
// reset, whose handoff is refused for the changed timeline. The DC removal is off and the
// requantizer frozen, so the ring and the resampler see the port's own codes. The loop
// coefficients stay at zero, so the carrier loop holds the handoff's rate and only code lock
// is expected.
KG_TEST(mainpath) {
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  double prn = truth_number(path + ".json", "prn");
  double delay = truth_number(path + ".json", "delay_samples");
  double code_rate = truth_number(path + ".json", "code_rate_chips_per_s");
  double doppler = truth_number(path + ".json", "doppler_hz");
  double cn0 = truth_number(path + ".json", "cn0_dbhz");
  if (!bench.checks.expect(samples.size() >= 900000 && !std::isnan(prn) && !std::isnan(delay) &&
                               !std::isnan(code_rate) && !std::isnan(doppler) && !std::isnan(cn0),
                           "band file '%s' with its truth", path.c_str()))
    return;
  auto truth_chips = [&](double n) {
    double chips = std::fmod((n - delay) / kBandRate * code_rate, 1023.0);
    return chips < 0 ? chips + 1023.0 : chips;
  };

  bench.power_on();
  bench.mem.set_latency(2, 20);
  bench.mem.set_backpressure(0.8);
  kgt::write_ok(bench, KG_FE_BASE(0) + KG_FE_DC_CTRL, 0, "DC_CTRL");
  kgt::write_ok(bench, KG_IC_BASE(0) + KG_IC_REQ_CTRL, KG_IC_REQ_CTRL_FREEZE | KG_IC_REQ_CTRL_SHIFT(8), "REQ_CTRL");
  kgt::write_ok(bench, KG_IC_BASE(0) + KG_IC_REQ_SCALE, 32, "REQ_SCALE");
  kgt::write_ok(bench, KG_TRK_BASE + KG_TRK_CN0_CTRL, 0x00000302, "CN0_CTRL, windows of four dumps");
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(static_cast<unsigned>(prn));
  kgt::write_descriptor(bench, kDescriptor, desc);
  kgt::setup_ring(bench, KG_RING_RESULT, kResultRing, 3, true);
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kRingLog2, true);
  kgt::setup_ring(bench, KG_RING_MEAS, kMeasRing, kRingLog2, true);
  bench.fe_start(0, samples, false);
  bench.run(20000);

  // capture, nine bins of 500 Hz about zero, four milliseconds, dwell, handoff to channel 3
  const unsigned bins = 9, spacing = 500;
  kgm::Job job = kgm::Job::make(0x61, 0, 0, KG_JOB_SRC_CAPTURE, kDescriptor, 4, bins, spacing, 0);
  job.word[0] |= (1u << 22) | (kChannel << 24) | (1u << 31);
  job.word[1] = (job.word[1] & 0x00FFFFFFu) | (0x60u << 24);
  bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "capture job push");
  if (!bench.run_until([&] { return ring_index(bench, KG_RING_RESULT) >= 1; }, 12000000, "the capture job's result"))
    return;
  kgm::Record result = kgt::read_record(bench, kResultRing);
  unsigned status = (result[0] >> 16) & 7, handoff = (result[0] >> 24) & 7;
  bool detected = result[0] & (1u << 19);
  unsigned phase = result[2] & 0xFFFF;
  uint64_t origin_whole = result[10] | (static_cast<uint64_t>(result[11] & 0xFFFF) << 32);
  double origin = static_cast<double>(origin_whole) + (result[11] >> 16) / 65536.0;
  double error = circular(origin + phase * 10230.0 / 1024.0 - delay, 40920.0) / (10230.0 / 1024.0);
  int32_t coarse = static_cast<int32_t>(result[3]);
  std::printf("mainpath: capture job status %u, detected %d, code phase %u (%.2f samples from the truth), coarse "
              "Doppler %.1f Hz, handoff %u, origin %.4f, %u cycles\n",
              status, detected ? 1 : 0, phase, error, coarse / 256.0, handoff, origin, result[9]);
  bench.checks.expect(status == KG_RES_DONE && detected, "capture job done and detected, word 0 0x%08x", result[0]);
  bench.checks.expect((result[1] & 0x7FF) == (kDescriptor | (KG_JOB_SRC_CAPTURE << 9)) &&
                          ((result[1] >> 16) & 0x3F) == kChannel,
                      "result word 1 0x%08x", result[1]);
  bench.checks.expect(error <= 1.5, "peak within 1.5 snapshot samples of the truth: %.2f", error);
  bench.checks.expect(std::fabs(coarse / 256.0 - doppler) <= spacing / 2.0, "coarse Doppler %.1f Hz, truth %.1f Hz",
                      coarse / 256.0, doppler);
  bench.checks.expect(handoff == KG_HO_ACCEPTED, "handoff status %u, expected accepted", handoff);
  bench.checks.expect(origin_whole > 0 && result[9] < 800000 + 16 * 450120, "origin and job cycles");

  // the channel runs; periodic epochs every millisecond of band 0 from here
  uint32_t chan = bench.read(KG_CORR_BASE + KG_CORR_CHAN_STATUS(kChannel));
  bench.checks.expect((chan & KG_CORR_ST_SCHEDULED) && ((chan >> 16) & 0xFF) <= 1,
                      "channel %u after the handoff: CHAN_STATUS 0x%08x", kChannel, chan);
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_PERIOD, kEpochPeriod, "PERIOD");
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_CTRL, KG_MEAS_CTRL_PERIODIC, "CTRL");
  bench.run_until([&] { return ring_index(bench, KG_RING_MEAS) >= 6; }, 4000000, "six measurement records");

  uint32_t dumps = ring_index(bench, KG_RING_DUMP);
  bench.checks.expect(dumps >= 5, "%u dumps of the channel", dumps);
  for (uint32_t i = 1; i < dumps && i < (1u << kRingLog2); i++) {
    kgm::Record dump = kgt::read_record(bench, kDumpRing + 64u * i);
    double power[5];
    for (unsigned tap = 0; tap < 5; tap++) {
      double re = static_cast<int32_t>(dump[4 + 2 * tap]), im = static_cast<int32_t>(dump[5 + 2 * tap]);
      power[tap] = re * re + im * im;
    }
    bench.checks.expect((dump[0] & 0xF) == KG_REC_TYPE_DUMP && ((dump[0] >> 8) & 0x3F) == kChannel && dump[1] == i + 1,
                        "dump %u: word 0 0x%08x, K %u", i, dump[0], dump[1]);
    bench.checks.expect(power[2] > power[0] && power[2] > power[4], "dump %u: prompt above the very early and very late taps",
                        i);
  }

  uint32_t records = ring_index(bench, KG_RING_MEAS);
  // the monitor is disabled, so every record carries its quiet state
  for (uint32_t i = 0; i < records && i < (1u << kRingLog2); i++) {
    char what[48];
    std::snprintf(what, sizeof what, "measurement record %u", i);
    kgt::expect_monitor_words(bench, kgt::read_record(bench, kMeasRing + 64u * i), kgm::monitor_quiet(), what);
  }
  kgm::Record last = kgt::read_record(bench, kMeasRing + 64u * ((records - 1) & ((1u << kRingLog2) - 1)));
  uint64_t epoch = last[2] | (static_cast<uint64_t>(last[3] & 0xFFFF) << 32);
  double latched = (last[5] & 0xFFFF) + last[4] / 4294967296.0;
  double chip_error = circular(latched - truth_chips(static_cast<double>(epoch)), 1023.0);
  unsigned lock = (last[10] >> 16) & 0xFF;
  double measured_cn0 = (last[10] & 0xFFFF) / 256.0;
  std::printf("mainpath: %u dumps, %u measurement records, last: status %u, code phase %.4f chips (%.4f from the "
              "truth), C/N0 %.1f dB-Hz, lock flags 0x%02x\n",
              dumps, records, (last[0] >> 24) & 7, latched, chip_error, measured_cn0, lock);
  bench.checks.expect(((last[0] >> 24) & 7) == KG_LATCH_OK && ((last[0] >> 8) & 0x3F) == kChannel,
                      "last measurement record latched channel %u: word 0 0x%08x", kChannel, last[0]);
  bench.checks.expect(chip_error < 0.5, "latched code phase within half a chip of the truth: %.4f", chip_error);
  bench.checks.expect((lock & (KG_LOCK_CODE | KG_LOCK_TRACKING | KG_LOCK_CN0_VALID)) ==
                          (KG_LOCK_CODE | KG_LOCK_TRACKING | KG_LOCK_CN0_VALID),
                      "code lock, tracking and a valid C/N0 in the lock flags 0x%02x", lock);
  // a window of four dumps gives a coarse estimate, so the bound is wide
  bench.checks.expect(std::fabs(measured_cn0 - cn0) <= 8.0, "C/N0 %.1f dB-Hz, truth %.1f dB-Hz", measured_cn0, cn0);

  // a band reset between the capture and a reuse job's handoff: the handoff is refused
  bench.fe_reset(0, true);
  bench.run(300);
  bench.fe_reset(0, false);
  bench.run(300);
  chan = bench.read(KG_CORR_BASE + KG_CORR_CHAN_STATUS(kChannel));
  bench.checks.expect(!(chan & KG_CORR_ST_SCHEDULED) && (chan & KG_CORR_ST_BAND_RESET) && (chan & KG_CORR_ST_SLIP),
                      "channel %u after the band reset: CHAN_STATUS 0x%08x, expected stopped with BAND_RESET and SLIP",
                      kChannel, chan);
  kgm::Job reuse = kgm::Job::make(0x62, 0, 0, KG_JOB_SRC_REUSE, kDescriptor, 4, bins, spacing, 0);
  reuse.word[0] |= (1u << 22) | (kSecondChannel << 24) | (1u << 31);
  reuse.word[1] = (reuse.word[1] & 0xFF00FFFFu & 0x00FFFFFFu) | (0x61u << 16) | (0x60u << 24);
  bench.checks.expect(kgt::push_job(bench, reuse) == kg::RESP_OKAY, "reuse job push");
  bench.run_until([&] { return ring_index(bench, KG_RING_RESULT) >= 2; }, 2000000, "the reuse job's result");
  kgm::Record second = kgt::read_record(bench, kResultRing + 64);
  std::printf("mainpath: reuse job after a band reset: word 0 0x%08x, code phase %u\n", second[0], second[2] & 0xFFFF);
  bench.checks.expect(((second[0] >> 16) & 7) == KG_RES_DONE && (second[0] & (1u << 19)),
                      "reuse job done and detected: word 0 0x%08x", second[0]);
  bench.checks.expect(((second[0] >> 24) & 7) == KG_HO_REFUSED_TIMELINE, "reuse handoff status %u, expected 3 (timeline)",
                      (second[0] >> 24) & 7);
  bench.checks.expect((second[2] & 0xFFFF) == phase && second[10] == result[10] && second[11] == result[11],
                      "reuse job: same peak and origin as the capture");
  chan = bench.read(KG_CORR_BASE + KG_CORR_CHAN_STATUS(kSecondChannel));
  bench.checks.expect(!(chan & KG_CORR_ST_SCHEDULED), "channel %u not started: CHAN_STATUS 0x%08x", kSecondChannel, chan);
  uint32_t irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect(irq & KG_IRQ_ACQ(KG_ACQ_EVT_HANDOFF_REFUSED), "HANDOFF_REFUSED event in IRQ_STATUS 0x%08x", irq);
}
