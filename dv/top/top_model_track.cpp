#include <cmath>
#include <cstdlib>

#include "top_model_common.h"

namespace {

constexpr uint32_t kDumpRing = 0x00600000;
constexpr uint32_t kMeasRing = 0x00700000;
constexpr unsigned kRingLog2 = 6;
constexpr unsigned kChannel = 9;
constexpr unsigned kDescriptor = 4;
constexpr uint64_t kStartBlock = 4;
constexpr uint32_t kEpochPeriod = 40000;
constexpr double kBandRate = 40.92e6;
constexpr uint32_t kAiding = 2788983;
// a dump closed this close before an epoch may still be in the tracking unit when the epoch
// is latched, so the lock flags and C/N0 of that record are not predicted
constexpr uint64_t kTrackingSettle = 1024;

double truth_number(const std::string& json_path, const char* key) {
  std::vector<uint8_t> bytes = kgt::read_file(json_path);
  std::string text(bytes.begin(), bytes.end());
  size_t at = text.find(std::string("\"") + key + "\"");
  if (at == std::string::npos) return NAN;
  return std::strtod(text.c_str() + text.find(':', at) + 1, nullptr);
}

// tracking registers for loops that move the rates at every dump: three FLL dumps, then a
// PLL with FLL assistance, a DLL with carrier aiding, and C/N0 windows of four dumps
kgm::TrkSettings trk_settings() {
  kgm::TrkSettings s;
  s.ctrl = KG_TRK_CTRL_FLL_ASSIST;
  s.mode = (1000u << 16) | 3u;
  s.pli_shift = 2;
  s.cn0_ctrl = (255u << 8) | 2u;
  s.coef[0] = KG_TRK_COEF(4095, 0);
  s.coef[1] = KG_TRK_COEF(13568, 8);
  s.coef[2] = KG_TRK_COEF(15073, 16);
  s.coef[3] = KG_TRK_COEF(26240, 2);
  s.coef[4] = KG_TRK_COEF(3000, 6);
  s.coef[5] = KG_TRK_COEF(100, 0);
  s.coef[6] = KG_TRK_COEF(1, 0);
  return s;
}

void write_trk(kg::Bench& bench, const kgm::TrkSettings& s) {
  const uint32_t trk = KG_TRK_BASE;
  kgt::write_ok(bench, trk + KG_TRK_CTRL, s.ctrl, "TRK CTRL");
  kgt::write_ok(bench, trk + KG_TRK_MODE, s.mode, "TRK MODE");
  kgt::write_ok(bench, trk + KG_TRK_PLI_CTRL, s.pli_shift, "TRK PLI_CTRL");
  kgt::write_ok(bench, trk + KG_TRK_CN0_CTRL, s.cn0_ctrl, "TRK CN0_CTRL");
  const uint32_t coef_addr[7] = {KG_TRK_K1, KG_TRK_K2, KG_TRK_K3, KG_TRK_KF1, KG_TRK_KF2, KG_TRK_KD1, KG_TRK_KD2};
  for (int c = 0; c < 7; c++) kgt::write_ok(bench, trk + coef_addr[c], s.coef[c], "TRK coefficient");
}

std::vector<kgm::Record> ring_records(kg::Bench& bench, uint32_t base, uint32_t count) {
  std::vector<kgm::Record> records;
  for (uint32_t i = 0; i < count; i++) records.push_back(kgt::read_record(bench, base + 64u * (i & ((1u << kRingLog2) - 1))));
  return records;
}

}  // namespace

// A channel started by a host command on live L1 samples with the front end's DC removal,
// blanking and AGC on, the requantizer adapting and the tracking loops closed: every dump
// and every measurement record against the model of the front end, the requantizer, the
// correlator lane and the tracking arithmetic, with each update applied at the epoch after
// its dump. The front end's and the canceller's registers and the tracking unit's channel
// status are compared at the end. With notches, both canceller notches run at control word
// 0x461 on a band with two tones.
void run_model_track(kg::Bench& bench, bool notches) {
  const char* name = notches ? "model_notch" : "model_track";
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  double prn = truth_number(path + ".json", "prn"), delay = truth_number(path + ".json", "delay_samples");
  double code_hz = truth_number(path + ".json", "code_rate_chips_per_s");
  double doppler = truth_number(path + ".json", "doppler_hz"), phase = truth_number(path + ".json", "carrier_phase_rad");
  if (!bench.checks.expect(samples.size() >= 200000 && !std::isnan(prn) && !std::isnan(delay) && !std::isnan(code_hz) &&
                               !std::isnan(doppler) && !std::isnan(phase),
                           "band file '%s' with its truth", path.c_str()))
    return;

  bench.power_on();
  bench.mem.set_latency(2, 20);
  bench.mem.set_backpressure(0.8);
  kgm::FeSettings fe_settings = kgt::fe_settings();
  kgt::write_fe(bench, fe_settings);
  kgm::ReqSettings req_settings;
  req_settings.shift = 6;
  kgt::write_ok(bench, KG_IC_BASE(0) + KG_IC_REQ_CTRL, KG_IC_REQ_CTRL_SHIFT(req_settings.shift), "REQ_CTRL");
  kgm::TrkSettings trk = trk_settings();
  write_trk(bench, trk);
  const uint32_t notch_ctrl = KG_IC_NOTCH_CTRL_ENABLE | KG_IC_NOTCH_CTRL_POLE(6) | KG_IC_NOTCH_CTRL_STEP(4);
  kgm::NotchShared shared;
  if (notches)
    for (unsigned n = 0; n < 2; n++)
      kgt::write_ok(bench, KG_IC_BASE(0) + KG_IC_NOTCH_BASE(n) + KG_IC_NOTCH_CTRL, notch_ctrl, "NOTCH_CTRL");
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(static_cast<unsigned>(prn));
  kgt::write_descriptor(bench, kDescriptor, desc);
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kRingLog2, true);
  kgt::setup_ring(bench, KG_RING_MEAS, kMeasRing, kRingLog2, true);

  // start at the first sample of block 4 with the truth's phases and rates
  kgm::LaneStart start;
  start.channel = kChannel;
  start.block = kStartBlock;
  start.early = 6;
  start.very_early = 14;
  double start_sample = static_cast<double>(kStartBlock << 11);
  double chips = std::fmod((start_sample - delay) / kBandRate * code_hz, 1023.0);
  if (chips < 0) chips += 1023.0;
  start.code_phase = (static_cast<uint64_t>(chips) << 32) |
                     static_cast<uint64_t>(std::floor((chips - std::floor(chips)) * 4294967296.0));
  start.code_rate = static_cast<uint32_t>(std::llround(code_hz / kBandRate * 4294967296.0));
  start.carr_rate = static_cast<uint32_t>(static_cast<int32_t>(std::llround(doppler / kBandRate * 4294967296.0)));
  double cycles = doppler * start_sample / kBandRate + phase / (2.0 * M_PI);
  start.carr_phase = static_cast<uint32_t>(std::llround((cycles - std::floor(cycles)) * 4294967296.0));
  uint32_t timeline = bench.read(KG_FE_BASE(0) + KG_FE_TIMELINE) & 0xFF;
  const uint32_t corr = KG_CORR_BASE;
  kgt::write_ok(bench, corr + KG_CORR_CMD_CODE_FRAC, static_cast<uint32_t>(start.code_phase), "CMD_CODE_FRAC");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CODE_CHIP, static_cast<uint32_t>(start.code_phase >> 32), "CMD_CODE_CHIP");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CODE_RATE, start.code_rate, "CMD_CODE_RATE");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CARR_PHASE, start.carr_phase, "CMD_CARR_PHASE");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CARR_RATE, start.carr_rate, "CMD_CARR_RATE");
  kgt::write_ok(bench, corr + KG_CORR_CMD_AIDING, kAiding, "CMD_AIDING");
  kgt::write_ok(bench, corr + KG_CORR_CMD_BLOCK_LO, static_cast<uint32_t>(kStartBlock), "CMD_BLOCK_LO");
  kgt::write_ok(bench, corr + KG_CORR_CMD_BLOCK_HI, 0, "CMD_BLOCK_HI");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CONFIG, kDescriptor | (start.early << 16) | (start.very_early << 24),
                "CMD_CONFIG");
  kgt::write_ok(bench, corr + KG_CORR_CMD_TIMELINE, timeline, "CMD_TIMELINE");
  kgt::write_ok(bench, corr + KG_CORR_CMD, kChannel | (KG_CORR_OP_START << 8), "CMD start");

  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_PERIOD, kEpochPeriod, "PERIOD");
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_CTRL, KG_MEAS_CTRL_PERIODIC, "CTRL");
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);

  bench.fe_start(0, samples, false);
  bench.run_until([&] { return bench.fe[0].delivered >= samples.size(); }, 40 * samples.size(), "the band file");
  bench.run(40000);
  uint64_t delivered = bench.fe[0].delivered;
  bench.checks.expect(delivered == samples.size(), "band 0 took %llu of %zu samples",
                      static_cast<unsigned long long>(delivered), samples.size());
  uint64_t complete_end = (delivered >> 11) << 11;

  // the model from the port's codes to the dumps
  kgm::FrontEndModel fe(fe_settings);
  fe.start_histogram();
  kgm::RequantizerModel requantizer(req_settings);
  kgm::NotchModel notch0(notches ? notch_ctrl : 0, shared), notch1(notches ? notch_ctrl : 0, shared);
  kgm::BandStream band = kgm::band_stream(samples, fe, requantizer, &notch0, &notch1);
  std::vector<uint64_t> epochs;
  for (uint64_t e = kEpochPeriod; e < complete_end; e += kEpochPeriod) epochs.push_back(e);
  kgm::TrkConfig config;
  config.band = 0;
  config.code_rate = start.code_rate;
  config.carr_rate = start.carr_rate;
  config.aiding = kAiding;
  kgm::TrackingChannel tracking(trk, config);
  kgm::TrackingLog log;
  kgm::LaneRun run =
      kgm::lane_run(start, desc, {}, band.codes, band.flags, complete_end, epochs, kgm::tracking_handler(tracking, log));

  // dumps, word by word
  uint32_t dumps = bench.read(KG_RING_BASE(KG_RING_DUMP) + KG_RING_WR_INDEX);
  bench.checks.expect(dumps == run.dumps.size() && run.dumps.size() >= 4, "dump ring WR_INDEX %u, model %zu", dumps,
                      run.dumps.size());
  std::vector<kgm::Record> seen = ring_records(bench, kDumpRing, std::min<uint32_t>(dumps, 1u << kRingLog2));
  unsigned rates_changed = 0;
  for (size_t i = 0; i < seen.size() && i < run.dumps.size(); i++) {
    char what[48];
    std::snprintf(what, sizeof what, "dump %zu against the model", i);
    kgt::expect_record(bench, seen[i], run.dumps[i], 0xFFFF, what);
    if (run.dumps[i][14] != start.code_rate || run.dumps[i][15] != start.carr_rate) rates_changed++;
  }
  bench.checks.expect(rates_changed >= 2, "the model's loops moved the rates of %u dumps", rates_changed);
  kgt::expect_read(bench, KG_RING_BASE(KG_RING_DUMP) + KG_RING_DROPS, 0, "dump ring DROPS");

  // measurement records at every epoch
  uint32_t measurements = bench.read(KG_RING_BASE(KG_RING_MEAS) + KG_RING_WR_INDEX);
  bench.checks.expect(measurements == epochs.size() && run.latches.size() == epochs.size(),
                      "measurement records %u, model latches %zu, epochs %zu", measurements, run.latches.size(),
                      epochs.size());
  std::vector<kgm::Record> records = ring_records(bench, kMeasRing, std::min<uint32_t>(measurements, 1u << kRingLog2));
  unsigned predicted_status = 0;
  for (size_t i = 0; i < records.size() && i < run.latches.size(); i++) {
    const kgm::Latch& latch = run.latches[i];
    bool settled = latch.dumps_before == 0 || latch.sample - latch.last_dump_sample >= kTrackingSettle;
    unsigned cn0 = latch.dumps_before ? log.cn0_after[latch.dumps_before - 1] : 0;
    unsigned lock = latch.dumps_before ? log.lock_after[latch.dumps_before - 1]
                                       : (KG_LOCK_FLL | KG_LOCK_SLIP | KG_LOCK_TRACKING);
    char what[56];
    std::snprintf(what, sizeof what, "measurement %zu against the model", i);
    uint16_t mask = settled ? 0xFFFF : static_cast<uint16_t>(0xFFFF & ~(1u << 10));
    predicted_status += settled ? 1 : 0;
    kgt::expect_record(bench, records[i], kgm::measurement(start, latch, static_cast<uint32_t>(i + 1), false, cn0, lock),
                       mask, what);
  }
  bench.checks.expect(predicted_status * 2 >= records.size(),
                      "lock flags and C/N0 predicted for %u of %zu measurement records", predicted_status,
                      records.size());

  // registers at the end
  kgt::check_fe_registers(bench, fe, "after the band file");
  kgt::expect_read(bench, KG_IC_BASE(0) + KG_IC_REQ_SCALE, requantizer.scale(), "REQ_SCALE");
  const kgm::NotchModel* notch_models[2] = {&notch0, &notch1};
  for (unsigned n = 0; n < 2; n++) {
    const uint32_t base = KG_IC_BASE(0) + KG_IC_NOTCH_BASE(n);
    kgt::expect_read(bench, base + KG_IC_NOTCH_DEPTH, static_cast<uint32_t>(notch_models[n]->depth), "NOTCH_DEPTH");
    kgt::expect_read(bench, base + KG_IC_NOTCH_STATUS, notch_models[n]->status(), "NOTCH_STATUS");
    kgt::expect_read(bench, base + KG_IC_NOTCH_FREQ, static_cast<uint32_t>(notch_models[n]->frequency()), "NOTCH_FREQ");
  }
  if (notches)
    bench.checks.expect(notch0.engages > 0 && notch1.engages > 0, "the model's notches engaged (%u and %u times)",
                        notch0.engages, notch1.engages);
  kgt::write_ok(bench, KG_TRK_BASE + KG_TRK_CHAN_SEL, kChannel, "TRK CHAN_SEL");
  kgt::expect_read(bench, KG_TRK_BASE + KG_TRK_CHAN_STATUS, tracking.cn0() | (tracking.lock_flags() << 16),
                   "TRK CHAN_STATUS");
  kgt::expect_read(bench, KG_TRK_BASE + KG_TRK_STALE, 0, "TRK STALE");
  kgt::expect_read(bench, KG_TRK_BASE + KG_TRK_LOSSES, 0, "TRK LOSSES");
  uint32_t irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect(!(irq & (KG_IRQ_CORR(KG_CORR_EVT_DEADLINE) | KG_IRQ_CORR(KG_CORR_EVT_LATE_UPDATE) |
                               KG_IRQ_CORR(KG_CORR_EVT_MISSED_CMD) | KG_IRQ_DUMP_DROP | KG_IRQ_MEAS_DROP)),
                      "IRQ_STATUS 0x%08x has a deadline, late update, missed command or drop", irq);

  unsigned blanked = 0, settling = 0;
  for (uint8_t f : band.flags) {
    blanked += (f & kgm::FLAG_BLANK) ? 1 : 0;
    settling += (f & kgm::FLAG_SETTLE) ? 1 : 0;
  }
  std::printf("%s: %u dumps, %u measurement records, %llu samples, %u blanked, %u settling, scale %u, final C/N0 %u "
              "lock 0x%02x, notch FREQ %d %d\n",
              name, dumps, measurements, static_cast<unsigned long long>(delivered), blanked, settling,
              requantizer.scale(), tracking.cn0(), tracking.lock_flags(), notch0.frequency(), notch1.frequency());
  for (size_t i = 0; i < run.dumps.size(); i++)
    std::printf("%s: model dump %zu k %u flags %x rates %08x %08x, lock 0x%02x C/N0 %u\n", name, i, run.dumps[i][1],
                (run.dumps[i][0] >> 24) & 0xF, run.dumps[i][14], run.dumps[i][15], log.lock_after[i], log.cn0_after[i]);
}

KG_TEST(model_track) { run_model_track(bench, false); }

KG_TEST(model_notch) { run_model_track(bench, true); }
