#include <cmath>
#include <cstdlib>
#include <map>

#include "kg_top_util.h"
#include "top_sample_util.h"

namespace {

constexpr uint32_t kResultRing = 0x00400000;
constexpr uint32_t kDumpRing = 0x00600000;
constexpr uint32_t kMeasRing = 0x00700000;
constexpr unsigned kRingLog2 = 6;
constexpr unsigned kDescriptor = 9;
constexpr unsigned kChannel = 3;
constexpr double kBandRate = 40.92e6;
constexpr uint32_t kEpochPeriod = 40920;

using kgs::truth_number;

double circular_distance(double value, double period) {
  double r = std::fmod(value, period);
  if (r < 0) r += period;
  return std::fmin(r, period - r);
}

uint32_t ring_write_index(kg::Bench& bench, unsigned ring) {
  return bench.read(KG_RING_BASE(ring) + KG_RING_WR_INDEX);
}

}  // namespace

// The main path cut for a netlist run: one capture job of three bins about the true Doppler
// with the dwell and a handoff, then the tracked channel's dumps and nine measurement records.
// The set-up is that of mainpath. The capture still fills the whole snapshot (16 ms of band on
// the small build), which is most of the run. The C/N0 of a start is valid from its second
// window, so the nine records reach past the second window of four dumps, and the band file
// must hold the 28 ms that takes.
KG_TEST(mainpath_short) {
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  double prn = truth_number(path + ".json", "prn");
  double delay = truth_number(path + ".json", "delay_samples");
  double code_rate = truth_number(path + ".json", "code_rate_chips_per_s");
  double doppler = truth_number(path + ".json", "doppler_hz");
  double cn0 = truth_number(path + ".json", "cn0_dbhz");
  if (!bench.checks.expect(samples.size() >= 1150000 && !std::isnan(prn) && !std::isnan(delay) &&
                               !std::isnan(code_rate) && !std::isnan(doppler) && !std::isnan(cn0),
                           "band file '%s' with its truth", path.c_str()))
    return;
  // nine records reach past the second C/N0 window; more can be asked for
  std::string records_option = kgt::option("--records");
  const unsigned wanted = records_option.empty() ? 9u : static_cast<unsigned>(std::stoul(records_option));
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

  // capture, three bins of 500 Hz about the bin nearest the truth, two milliseconds, dwell,
  // handoff to channel 3
  const unsigned bins = 3, spacing = 500;
  int32_t centre = static_cast<int32_t>(std::lround(doppler / spacing)) * static_cast<int32_t>(spacing);
  kgm::Job job = kgm::Job::make(0x71, 0, 0, KG_JOB_SRC_CAPTURE, kDescriptor, 2, bins, spacing, centre);
  job.word[0] |= (1u << 22) | (kChannel << 24) | (1u << 31);
  job.word[1] = (job.word[1] & 0x00FFFFFFu) | (0x60u << 24);
  bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "capture job push");
  if (!bench.run_until([&] { return ring_write_index(bench, KG_RING_RESULT) >= 1; }, 9000000, "the capture job's result"))
    return;
  uint64_t job_end = bench.cycle();
  kgm::Record result = kgt::read_record(bench, kResultRing);
  unsigned status = (result[0] >> 16) & 7, handoff = (result[0] >> 24) & 7;
  bool detected = result[0] & (1u << 19);
  unsigned phase = result[2] & 0xFFFF;
  uint64_t origin_whole = result[10] | (static_cast<uint64_t>(result[11] & 0xFFFF) << 32);
  double origin = static_cast<double>(origin_whole) + (result[11] >> 16) / 65536.0;
  double error = circular_distance(origin + phase * 10230.0 / 1024.0 - delay, 40920.0) / (10230.0 / 1024.0);
  int32_t coarse = static_cast<int32_t>(result[3]);
  std::printf("mainpath_short: capture job status %u, detected %d, code phase %u (%.2f samples from the truth), "
              "coarse Doppler %.1f Hz about %d Hz, handoff %u, origin %.4f, %u job cycles, result at cycle %llu\n",
              status, detected ? 1 : 0, phase, error, coarse / 256.0, centre, handoff, origin, result[9],
              static_cast<unsigned long long>(job_end));
  bench.checks.expect(status == KG_RES_DONE && detected, "capture job done and detected, word 0 0x%08x", result[0]);
  bench.checks.expect((result[1] & 0x7FF) == (kDescriptor | (KG_JOB_SRC_CAPTURE << 9)) &&
                          ((result[1] >> 16) & 0x3F) == kChannel,
                      "result word 1 0x%08x", result[1]);
  bench.checks.expect(error <= 1.5, "peak within 1.5 snapshot samples of the truth: %.2f", error);
  bench.checks.expect(std::fabs(coarse / 256.0 - doppler) <= spacing / 2.0, "coarse Doppler %.1f Hz, truth %.1f Hz",
                      coarse / 256.0, doppler);
  bench.checks.expect(handoff == KG_HO_ACCEPTED, "handoff status %u, expected accepted", handoff);
  bench.checks.expect(origin_whole > 0 && result[9] < 800000 + 16 * 450120, "origin and job cycles");

  // the tracked channel, with periodic epochs every millisecond of band 0 from here
  uint32_t chan = bench.read(KG_CORR_BASE + KG_CORR_CHAN_STATUS(kChannel));
  bench.checks.expect((chan & KG_CORR_ST_SCHEDULED) && ((chan >> 16) & 0xFF) <= 1,
                      "channel %u after the handoff: CHAN_STATUS 0x%08x", kChannel, chan);
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_PERIOD, kEpochPeriod, "PERIOD");
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_CTRL, KG_MEAS_CTRL_PERIODIC, "CTRL");
  bench.run_until([&] { return ring_write_index(bench, KG_RING_MEAS) >= wanted; }, 1000000 + 500000ull * wanted,
                  "the measurement records");

  uint32_t dumps = ring_write_index(bench, KG_RING_DUMP);
  bench.checks.expect(dumps >= wanted - 1 && dumps < (1u << kRingLog2), "%u dumps of the channel", dumps);

  // C/N0 windows of four dumps, by the model's step 13 on the dumps in the ring. The first dump
  // spans only the samples from the start to the first code epoch. A second model leaves it
  // out, to show its share in the first window.
  kgm::TrkSettings cn0_settings;
  cn0_settings.cn0_ctrl = 0x302;
  kgm::TrackingChannel cn0_model(cn0_settings, kgm::TrkConfig{});
  kgm::TrackingChannel cn0_without_first(cn0_settings, kgm::TrkConfig{});
  std::map<uint32_t, unsigned> cn0_after;  // the model's C/N0 after the dump of count K
  std::vector<unsigned> windows;
  for (uint32_t i = 0; i < dumps && i < (1u << kRingLog2); i++) {
    kgm::Record dump = kgt::read_record(bench, kDumpRing + 64u * i);
    cn0_model.dump(dump);
    cn0_after[dump[1]] = cn0_model.cn0();
    std::printf("mainpath_short: dump K %u: prompt magnitude %lld at shift %u%s\n", dump[1],
                static_cast<long long>(cn0_model.trace.mag_p), cn0_model.trace.shift,
                cn0_model.trace.window_end ? ", a window ends" : "");
    if (cn0_model.trace.window_end) {
      windows.push_back(cn0_model.cn0());
      std::printf("mainpath_short: C/N0 window %zu ending at dump K %u: %.2f dB-Hz by the model\n", windows.size(),
                  dump[1], cn0_model.cn0() / 256.0);
    }
    if (i == 0) continue;
    cn0_without_first.dump(dump);
    if (cn0_without_first.trace.window_end)
      std::printf("mainpath_short: the window ending at dump K %u, from dump K 2 on: %.2f dB-Hz by the model\n",
                  dump[1], cn0_without_first.cn0() / 256.0);
  }
  bench.checks.expect(windows.size() >= 2, "%zu C/N0 windows in the dumps", windows.size());

  for (uint32_t i = 1; i < dumps && i < (1u << kRingLog2); i++) {
    kgm::Record dump = kgt::read_record(bench, kDumpRing + 64u * i);
    double power[5];
    for (unsigned tap = 0; tap < 5; tap++) {
      double re = static_cast<int32_t>(dump[4 + 2 * tap]), im = static_cast<int32_t>(dump[5 + 2 * tap]);
      power[tap] = re * re + im * im;
    }
    bench.checks.expect((dump[0] & 0xF) == KG_REC_TYPE_DUMP && ((dump[0] >> 8) & 0x3F) == kChannel && dump[1] == i + 1,
                        "dump %u: word 0 0x%08x, K %u", i, dump[0], dump[1]);
    bench.checks.expect(power[2] > power[0] && power[2] > power[4],
                        "dump %u: prompt above the very early and very late taps", i);
  }

  // every measurement record latched the channel within half a chip of the truth
  uint32_t records = ring_write_index(bench, KG_RING_MEAS);
  for (uint32_t i = 0; i < records && i < (1u << kRingLog2); i++) {
    kgm::Record meas = kgt::read_record(bench, kMeasRing + 64u * i);
    char what[48];
    std::snprintf(what, sizeof what, "measurement record %u", i);
    kgt::expect_monitor_words(bench, meas, kgm::monitor_quiet(), what);
    uint64_t epoch = meas[2] | (static_cast<uint64_t>(meas[3] & 0xFFFF) << 32);
    double latched = (meas[5] & 0xFFFF) + meas[4] / 4294967296.0;
    double chip_error = circular_distance(latched - truth_chips(static_cast<double>(epoch)), 1023.0);
    std::printf("mainpath_short: measurement record %u at band sample %llu: status %u, code phase %.4f chips "
                "(%.4f from the truth), C/N0 %.1f dB-Hz, lock flags 0x%02x\n",
                i, static_cast<unsigned long long>(epoch), (meas[0] >> 24) & 7, latched, chip_error,
                (meas[10] & 0xFFFF) / 256.0, (meas[10] >> 16) & 0xFF);
    bench.checks.expect(((meas[0] >> 24) & 7) == KG_LATCH_OK && ((meas[0] >> 8) & 0x3F) == kChannel,
                        "measurement record %u latched channel %u: word 0 0x%08x", i, kChannel, meas[0]);
    bench.checks.expect(chip_error < 0.5, "record %u: latched code phase within half a chip of the truth: %.4f", i,
                        chip_error);
    // the C/N0 of the windows ended by the epoch: the dump of count K closes at the epoch
    // sample, and the one before may still be in the tracking pipeline
    uint32_t periods = meas[11];
    unsigned seen = meas[10] & 0xFFFF;
    unsigned by_epoch = 0, one_behind = 0;
    for (const auto& entry : cn0_after) {
      if (entry.first <= periods) by_epoch = entry.second;
      if (entry.first + 1 <= periods) one_behind = entry.second;
    }
    bench.checks.expect(periods <= cn0_after.rbegin()->first && (seen == by_epoch || seen == one_behind),
                        "record %u at K %u: C/N0 %.2f dB-Hz, the model %.2f or %.2f", i, periods, seen / 256.0,
                        by_epoch / 256.0, one_behind / 256.0);
  }

  kgm::Record last = kgt::read_record(bench, kMeasRing + 64u * ((records - 1) & ((1u << kRingLog2) - 1)));
  unsigned lock = (last[10] >> 16) & 0xFF;
  double measured_cn0 = (last[10] & 0xFFFF) / 256.0;
  std::printf("mainpath_short: %u dumps, %u measurement records, last C/N0 %.1f dB-Hz, lock flags 0x%02x, "
              "%llu core cycles\n",
              dumps, records, measured_cn0, lock, static_cast<unsigned long long>(bench.cycle()));
  bench.checks.expect((lock & (KG_LOCK_CODE | KG_LOCK_TRACKING | KG_LOCK_CN0_VALID)) ==
                          (KG_LOCK_CODE | KG_LOCK_TRACKING | KG_LOCK_CN0_VALID),
                      "code lock, tracking and a valid C/N0 in the lock flags 0x%02x", lock);
  // the first window takes the short first dump and reads low, so the estimate is judged from
  // the second window on; a window of four dumps is coarse, so the bound is wide
  bench.checks.expect(last[11] >= 9, "the last record at K %u, after the second window's last dump (K 8)", last[11]);
  bench.checks.expect(std::fabs(measured_cn0 - cn0) <= 8.0, "C/N0 %.1f dB-Hz, truth %.1f dB-Hz", measured_cn0, cn0);
}
