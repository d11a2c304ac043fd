#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>

#include "top_track_util.h"
#include "track_doppler.h"

namespace {

constexpr uint32_t kDumpRing = 0x00600000;
constexpr uint32_t kMeasRing = 0x00800000;
constexpr unsigned kRingLog2 = 13;
// a record latched this close after a dump may precede that dump's write-back, so its lock
// flags and C/N0 are not compared with the model's
constexpr uint64_t kTrackingSettle = 1024;

void write_trk(kg::Bench& bench, const kgm::TrkSettings& settings) {
  const uint32_t trk = KG_TRK_BASE;
  kgt::write_ok(bench, trk + KG_TRK_CTRL, settings.ctrl, "TRK CTRL");
  kgt::write_ok(bench, trk + KG_TRK_MODE, settings.mode, "TRK MODE");
  kgt::write_ok(bench, trk + KG_TRK_PLI_CTRL, settings.pli_shift, "TRK PLI_CTRL");
  kgt::write_ok(bench, trk + KG_TRK_PLI_ON, static_cast<uint32_t>(settings.pli_on) & 0xFFFFFF, "TRK PLI_ON");
  kgt::write_ok(bench, trk + KG_TRK_PLI_OFF, static_cast<uint32_t>(settings.pli_off) & 0xFFFFFF, "TRK PLI_OFF");
  kgt::write_ok(bench, trk + KG_TRK_CN0_CTRL, settings.cn0_ctrl, "TRK CN0_CTRL");
  kgt::write_ok(bench, trk + KG_TRK_CN0_OFFSET, static_cast<uint32_t>(settings.cn0_offset) & 0xFFFF, "TRK CN0_OFFSET");
  kgt::write_ok(bench, trk + KG_TRK_CN0_THRESH, settings.cn0_thresh, "TRK CN0_THRESH");
  kgt::write_ok(bench, trk + KG_TRK_BITSYNC, settings.bitsync, "TRK BITSYNC");
  const uint32_t coef_addr[7] = {KG_TRK_K1, KG_TRK_K2, KG_TRK_K3, KG_TRK_KF1, KG_TRK_KF2, KG_TRK_KD1, KG_TRK_KD2};
  for (int c = 0; c < 7; c++) kgt::write_ok(bench, trk + coef_addr[c], settings.coef[c], "TRK coefficient");
}

bool has_flag(const char* name) {
  for (const std::string& arg : kg::command_line())
    if (arg == name) return true;
  return false;
}

}  // namespace

// Six channels at -5,000, 0 and +5,000 Hz, at 35 and 45 dB-Hz, started by the host from the
// truth with the target 3 loops and a 1 Hz DLL aided by 1/1540 of the carrier rate change.
// Every dump and every measurement record is compared with the model's lane and tracking
// arithmetic on the same samples, and every few milliseconds each channel's code phase, code
// and carrier rates, C/N0 and lock flags are logged against the truth. At the end every
// channel must read a C/N0 within 3 dB of its level with CODE_LOCK and PHASE_LOCK set, and
// its mean code phase error must stay within four sigmas of the DLL's thermal noise.
KG_TEST(track_doppler) {
  using namespace kgdop;
  const char* name = "track_doppler";
  std::string path = kgt::option("--band");
  std::string window_text = kgt::option("--cn0-log2");
  unsigned log2_window = window_text.empty() ? 7u : static_cast<unsigned>(std::atoi(window_text.c_str()));
  bool short_run = has_flag("--short");
  std::vector<uint8_t> samples = kgt::read_file(path);
  std::vector<Satellite> sats = read_sats(path + ".sats");
  uint32_t last_epoch = static_cast<uint32_t>(samples.size() / kEpochPeriod);
  bool usable = !sats.empty() && sats.size() <= kgt::build().channels && last_epoch > kFirstCountedEpoch + 10;
  if (!bench.checks.expect(usable, "band file '%s' with %zu satellites and %zu samples", path.c_str(), sats.size(),
                           samples.size()))
    return;

  bench.power_on();
  bench.mem.set_latency(1, 6);
  kgtrack::raw_ring_codes(bench, 0);
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kRingLog2, true);
  kgt::setup_ring(bench, KG_RING_MEAS, kMeasRing, kRingLog2, true);
  kgm::TrkSettings settings = trk_settings(log2_window);
  write_trk(bench, settings);
  std::printf("%s: K1 0x%08x K2 0x%08x K3 0x%08x KD1 0x%08x, C/N0 window 2^%u dumps%s\n", name, settings.coef[0],
              settings.coef[1], settings.coef[2], settings.coef[5], log2_window, short_run ? ", short run" : "");

  // one channel per satellite, one block apart
  uint32_t timeline = bench.read(KG_FE_BASE(0) + KG_FE_TIMELINE) & 0xFF;
  std::vector<kgm::LaneStart> starts;
  for (size_t c = 0; c < sats.size(); c++) {
    kgm::LaneStart lane = start_from_truth(sats[c], static_cast<unsigned>(c));
    kgm::ChannelStart start;
    start.channel = lane.channel;
    start.block = lane.block;
    start.code_phase = lane.code_phase;
    start.code_rate = lane.code_rate;
    start.carr_phase = lane.carr_phase;
    start.carr_rate = lane.carr_rate;
    start.early = lane.early;
    start.very_early = lane.very_early;
    kgt::write_descriptor(bench, static_cast<unsigned>(c), kgm::CodeDescriptor::ca(sats[c].prn));
    bench.checks.expect(kgtrack::host_command(bench, start, KG_CORR_OP_START, static_cast<unsigned>(c), aiding_ratio(),
                                              timeline) == kg::RESP_OKAY,
                        "start of channel %zu", c);
    starts.push_back(lane);
  }

  // an epoch every millisecond of band 0
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_PERIOD, kEpochPeriod, "PERIOD");
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_CTRL, KG_MEAS_CTRL_PERIODIC, "MEAS CTRL");
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);

  bench.fe_start(0, samples, false);
  const uint64_t chunk = 10 * kEpochPeriod;
  for (uint64_t mark = chunk; mark <= samples.size(); mark += chunk) {
    if (!bench.run_until([&] { return bench.fe[0].delivered >= mark; }, 16 * chunk, "ten milliseconds of samples"))
      return;
    std::printf("%s: %llu ms, cycle %llu\n", name, static_cast<unsigned long long>(mark / kEpochPeriod),
                static_cast<unsigned long long>(bench.cycle()));
    std::fflush(stdout);
  }
  if (!bench.run_until([&] { return bench.fe[0].delivered >= samples.size(); }, 16 * chunk, "the band file")) return;
  bench.run(60000);

  // dumps and records of the design by channel
  uint32_t dump_count = bench.read(KG_RING_BASE(KG_RING_DUMP) + KG_RING_WR_INDEX);
  uint32_t record_count = bench.read(KG_RING_BASE(KG_RING_MEAS) + KG_RING_WR_INDEX);
  bench.checks.expect(dump_count < (1u << kRingLog2) && record_count < (1u << kRingLog2),
                      "%u dumps and %u measurement records fit their rings", dump_count, record_count);
  std::vector<std::vector<kgm::Record>> dumps(sats.size());
  for (const kgm::Record& dump : kgtrack::ring_records(bench, kDumpRing, kRingLog2, dump_count)) {
    unsigned channel = kgtrack::record_channel(dump);
    if (channel < sats.size()) dumps[channel].push_back(dump);
  }
  std::vector<std::map<uint32_t, kgm::Record>> records(sats.size());
  unsigned bad_records = 0;
  for (const kgm::Record& record : kgtrack::ring_records(bench, kMeasRing, kRingLog2, record_count)) {
    unsigned channel = kgtrack::record_channel(record);
    bool ok = (record[0] & 0xF) == KG_REC_TYPE_MEAS && kgtrack::record_status(record) == KG_LATCH_OK &&
              channel < sats.size() && kgtrack::record_generation(record) == 1 &&
              kgtrack::record_epoch_index(record) == static_cast<uint64_t>(kEpochPeriod) * record[1];
    if (!ok) {
      if (bad_records++ < 8) bench.checks.fail("measurement record word 0 0x%08x, epoch %u", record[0], record[1]);
      continue;
    }
    records[channel][record[1]] = record;
  }
  bench.checks.expect(bad_records == 0, "%u measurement records not latched or with wrong fields", bad_records);

  // the model on the same ring codes, one lane per channel
  std::vector<uint64_t> epochs;
  for (uint64_t e = 1; e <= last_epoch; e++) epochs.push_back(e * kEpochPeriod);
  uint64_t complete_end = (static_cast<uint64_t>(samples.size()) >> 11) << 11;
  kgm::BandStream stream = ring_stream(samples);
  for (size_t c = 0; c < sats.size(); c++) {
    kgm::TrkConfig config;
    config.code_rate = starts[c].code_rate;
    config.carr_rate = starts[c].carr_rate;
    config.aiding = aiding_ratio();
    kgm::TrackingChannel tracking(settings, config);
    kgm::TrackingLog log;
    kgm::LaneRun run = kgm::lane_run(starts[c], kgm::CodeDescriptor::ca(sats[c].prn), {}, stream.codes, stream.flags, complete_end,
                                     epochs, kgm::tracking_handler(tracking, log));

    // dumps word by word, the first difference in full
    size_t compared = std::min(dumps[c].size(), run.dumps.size()), differing = 0;
    for (size_t i = 0; i < compared; i++) {
      if (dumps[c][i] == run.dumps[i]) continue;
      if (differing++ == 0)
        for (unsigned w = 0; w < 16; w++)
          if (dumps[c][i][w] != run.dumps[i][w])
            std::printf("%s: ch %zu dump %zu (k %u) word %u: model 0x%08x, design 0x%08x\n", name, c, i,
                        run.dumps[i][1], w, run.dumps[i][w], dumps[c][i][w]);
    }
    bench.checks.expect(differing == 0 && dumps[c].size() + 1 >= run.dumps.size() && dumps[c].size() <= run.dumps.size(),
                        "channel %zu: %zu dumps, model %zu, %zu of %zu differ", c, dumps[c].size(), run.dumps.size(),
                        differing, compared);
    unsigned marked = 0;
    for (const kgm::Record& dump : dumps[c]) marked += (dump[0] >> 28) & 3 ? 1 : 0;
    bench.checks.expect(marked == 0, "channel %zu: %u dumps with a deadline miss or a late update", c, marked);

    // records: phases, rates and period count always, C/N0 and lock flags once settled
    unsigned record_differing = 0, status_compared = 0;
    for (const kgm::Latch& latch : run.latches) {
      uint32_t epoch = static_cast<uint32_t>(latch.sample / kEpochPeriod);
      auto found = records[c].find(epoch);
      if (found == records[c].end()) continue;
      unsigned cn0 = latch.dumps_before ? log.cn0_after[latch.dumps_before - 1] : 0;
      unsigned lock = latch.dumps_before ? log.lock_after[latch.dumps_before - 1]
                                         : (KG_LOCK_FLL | KG_LOCK_SLIP | KG_LOCK_TRACKING);
      kgm::Record expected = kgm::measurement(starts[c], latch, epoch, false, cn0, lock);
      bool settled = latch.dumps_before == 0 || latch.sample - latch.last_dump_sample >= kTrackingSettle;
      status_compared += settled ? 1 : 0;
      for (unsigned w = 4; w <= 15; w++) {
        if (w == 10 && !settled) continue;
        if (found->second[w] == expected[w]) continue;
        if (record_differing++ == 0)
          std::printf("%s: ch %zu epoch %u record word %u: model 0x%08x, design 0x%08x\n", name, c, epoch, w,
                      expected[w], found->second[w]);
      }
    }
    bench.checks.expect(record_differing == 0, "channel %zu: %u record words differ from the model, C/N0 and lock "
                        "flags compared at %u epochs", c, record_differing, status_compared);
    std::printf("%s: ch %zu against the model: %zu of %zu dumps differ, %u record words differ over %zu records, "
                "C/N0 and lock flags compared at %u epochs\n",
                name, c, differing, compared, record_differing, records[c].size(), status_compared);

    kgdop::ChannelResult result =
        judge_channel(name, static_cast<unsigned>(c), sats[c], starts[c], records[c], last_epoch, short_run);
    std::printf("%s: ch %zu model at the last epoch: C/N0 %.2f dB-Hz, lock 0x%02x\n", name, c,
                tracking.cn0() / 256.0, tracking.lock_flags());
    for (const std::string& failure : result.failures) bench.checks.fail("%s", failure.c_str());
  }

  kgt::expect_read(bench, KG_CORR_BASE + KG_CORR_CNT_DEADLINE, 0, "CNT_DEADLINE");
  kgt::expect_read(bench, KG_CORR_BASE + KG_CORR_CNT_LATE, 0, "CNT_LATE");
  kgt::expect_read(bench, KG_CORR_BASE + KG_CORR_CNT_MISSED, 0, "CNT_MISSED");
  kgt::expect_read(bench, KG_TRK_BASE + KG_TRK_LOSSES, 0, "LOSSES");
  kgt::expect_read(bench, KG_RING_BASE(KG_RING_DUMP) + KG_RING_DROPS, 0, "dump ring DROPS");
  kgt::expect_read(bench, KG_RING_BASE(KG_RING_MEAS) + KG_RING_DROPS, 0, "measurement ring DROPS");
}
