#include <cmath>
#include <cstdio>

#include "top_track_util.h"

using namespace kgtrack;

namespace {

constexpr uint32_t kResultRing = 0x00400000;
constexpr uint32_t kDumpRing = 0x00600000;
constexpr uint32_t kMeasRing = 0x00700000;
constexpr unsigned kRingLog2 = 7;
constexpr unsigned kChannel = 5;
constexpr unsigned kOldDescriptor = 3;
constexpr unsigned kNewDescriptor = 17;
constexpr uint32_t kEpochPeriod = 40920;
constexpr unsigned kTrackedEpochs = 8;

}  // namespace

// A new satellite handed into a channel that has just been restarted. Channel 5 tracks the
// first satellite of the band file (PRN 3 at +2,750 Hz) with the loops closed, is restarted by
// a host start on the same satellite, and a capture job for the second satellite (PRN 17 at
// -1,500 Hz) hands off into it with the generation check set to the restarted generation.
// Every start increments the generation; the first dump of the handed-off generation runs at
// the handoff's own rates, so no update of the earlier generations was applied to it; the
// tracking unit starts from the new configuration, so every later dump and record stays at
// -1,500 Hz and the channel tracks PRN 17's code.
KG_TEST(track_restart) {
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  std::vector<Satellite> sats = read_truth(path + ".json");
  if (!bench.checks.expect(samples.size() >= 1600000 && sats.size() == 2 && sats[0].prn == kOldDescriptor &&
                               sats[1].prn == kNewDescriptor,
                           "band file '%s' with PRN 3 and PRN 17", path.c_str()))
    return;
  const Satellite& old_sat = sats[0];
  const Satellite& new_sat = sats[1];

  bench.power_on();
  if (kg::kBands == 2) bench.fe_reset(1, true);
  bench.mem.set_latency(1, 8);
  raw_ring_codes(bench, 0);
  kgt::setup_ring(bench, KG_RING_RESULT, kResultRing, 3, true);
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kRingLog2, true);
  kgt::setup_ring(bench, KG_RING_MEAS, kMeasRing, kRingLog2, true);
  setup_loops(bench, loop_words(15.0, 1.0));
  const uint32_t aiding = static_cast<uint32_t>(std::llround(kTwo32 / 1540.0));
  kgt::write_ok(bench, KG_CORR_BASE + KG_CORR_HO_AIDING(0), aiding, "HO_AIDING");
  kgt::write_descriptor(bench, kOldDescriptor, kgm::CodeDescriptor::ca(old_sat.prn));
  kgt::write_descriptor(bench, kNewDescriptor, kgm::CodeDescriptor::ca(new_sat.prn));
  uint32_t timeline = bench.read(KG_FE_BASE(0) + KG_FE_TIMELINE) & 0xFF;
  kgm::ChannelStart first = start_from_truth(old_sat, kChannel, 2);
  bench.checks.expect(host_command(bench, first, KG_CORR_OP_START, kOldDescriptor, aiding, timeline) == kg::RESP_OKAY,
                      "first start");
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_PERIOD, kEpochPeriod, "PERIOD");
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_CTRL, KG_MEAS_CTRL_PERIODIC, "MEAS CTRL");
  bench.fe_start(0, samples, false);

  // three milliseconds on PRN 3 and the capture job; the restart follows the end of the
  // capture, so that the handoff comes about a millisecond after it
  bench.run_until([&] { return bench.fe[0].delivered >= 3 * kEpochPeriod; }, 2000000, "three milliseconds");
  kgm::Job job = capture_job(0x71, kNewDescriptor, static_cast<int32_t>(std::lround(new_sat.doppler)), kChannel, true, 2);
  bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "capture job push");
  if (!bench.run_until([&] { return bench.read(KG_RS_BASE + KG_RS_CAP_DONE_COUNT) >= 1; }, 9000000, "the capture"))
    return;
  uint64_t restart_block = (bench.fe[0].delivered >> 11) + 2;
  kgm::ChannelStart second = start_from_truth(old_sat, kChannel, restart_block);
  bench.checks.expect(host_command(bench, second, KG_CORR_OP_START, kOldDescriptor, aiding, timeline) == kg::RESP_OKAY,
                      "restart for block %llu", static_cast<unsigned long long>(restart_block));
  if (!bench.run_until([&] { return ring_index(bench, KG_RING_RESULT) >= 1; }, 12000000, "the capture job's result"))
    return;
  kgm::Record result = kgt::read_record(bench, kResultRing);
  int32_t doppler = static_cast<int32_t>(result[3]);
  uint64_t handoff_block = result[15];
  std::printf("track_restart: restart at block %llu, result word 0 0x%08x, coarse Doppler %.1f Hz, handoff block %llu\n",
              static_cast<unsigned long long>(restart_block), result[0], doppler / 256.0,
              static_cast<unsigned long long>(handoff_block));
  bench.checks.expect(((result[0] >> 16) & 7) == KG_RES_DONE && (result[0] & (1u << 19)) &&
                          ((result[0] >> 24) & 7) == KG_HO_ACCEPTED,
                      "capture job done, detected and handed off: word 0 0x%08x", result[0]);
  bench.checks.expect(handoff_block > restart_block, "handoff block %llu after the restart block %llu",
                      static_cast<unsigned long long>(handoff_block), static_cast<unsigned long long>(restart_block));

  // track the new satellite for a while
  uint64_t until = (handoff_block << 11) + (kTrackedEpochs + 2) * kEpochPeriod;
  if (!bench.checks.expect(until + 20000 < samples.size(), "the band file covers %u ms after the handoff",
                           kTrackedEpochs + 2))
    return;
  bench.run_until([&] { return bench.fe[0].delivered >= until; }, 16 * (until - bench.fe[0].delivered), "the tracking");
  bench.run(20000);

  // dumps: generations in order, each at its own blocks
  uint32_t dump_count = ring_index(bench, KG_RING_DUMP);
  std::vector<kgm::Record> dumps = ring_records(bench, kDumpRing, kRingLog2, dump_count);
  bench.checks.expect(dump_count <= (1u << kRingLog2), "%u dumps fit the ring", dump_count);
  unsigned previous_gen = 1, new_dumps = 0;
  for (const kgm::Record& dump : dumps) {
    unsigned gen = record_generation(dump);
    uint64_t block = dump[2];
    bench.checks.expect(record_channel(dump) == kChannel && gen >= previous_gen && gen <= 3,
                        "dump at block %llu: word 0 0x%08x after generation %u", static_cast<unsigned long long>(block),
                        dump[0], previous_gen);
    previous_gen = gen;
    if (gen == 1)
      bench.checks.expect(block < restart_block, "generation 1 dump at block %llu", static_cast<unsigned long long>(block));
    if (gen == 2)
      bench.checks.expect(block >= restart_block && block < handoff_block, "generation 2 dump at block %llu",
                          static_cast<unsigned long long>(block));
    if (gen != 3) continue;
    bench.checks.expect(block >= handoff_block, "generation 3 dump at block %llu", static_cast<unsigned long long>(block));
    if (new_dumps == 0) {
      bench.checks.expect(dump[14] == handoff_code_rate(doppler) && dump[15] == handoff_carr_rate(doppler),
                          "first dump after the handoff runs at its rates: code 0x%08x carrier 0x%08x, expected 0x%08x "
                          "0x%08x",
                          dump[14], dump[15], handoff_code_rate(doppler), handoff_carr_rate(doppler));
    }
    bench.checks.expect(std::fabs(rate_hz(dump[15]) - new_sat.doppler) < 30.0,
                        "generation 3 dump %u: carrier rate %.1f Hz, PRN 17 at %.1f Hz", new_dumps, rate_hz(dump[15]),
                        new_sat.doppler);
    new_dumps++;
  }
  bench.checks.expect(new_dumps >= kTrackedEpochs, "%u dumps of generation 3", new_dumps);

  // measurement records of the new generation against PRN 17's truth
  uint32_t record_count = ring_index(bench, KG_RING_MEAS);
  std::vector<kgm::Record> records = ring_records(bench, kMeasRing, kRingLog2, record_count);
  unsigned new_records = 0;
  unsigned monitor_differing = 0;
  for (const kgm::Record& record : records) {
    // the monitor is disabled, so every record of every generation carries its quiet state
    const kgm::MonWords quiet = kgm::monitor_quiet();
    if (record[12] != quiet[0] || record[13] != quiet[1] || record[14] != quiet[2] || record[15] != 0) {
      if (monitor_differing++ < 4)
        kgt::expect_monitor_words(bench, record, quiet, "measurement record");
    }
    if (record_generation(record) != 3) continue;
    uint64_t n = record_epoch_index(record);
    double chip_error = std::fabs(record_chips(record) - new_sat.chips_at(static_cast<double>(n)));
    chip_error = std::fmin(chip_error, 1023.0 - chip_error);
    unsigned lock = (record[10] >> 16) & 0xFF;
    bench.checks.expect(record_status(record) == KG_LATCH_OK && chip_error < 0.25 &&
                            std::fabs(rate_hz(record[8]) - new_sat.doppler) < 30.0 && (lock & KG_LOCK_TRACKING) &&
                            !(lock & KG_LOCK_LOST),
                        "record at sample %llu: status %u, code %.3f chips from PRN 17, carrier rate %.1f Hz, lock "
                        "flags 0x%02x",
                        static_cast<unsigned long long>(n), record_status(record), chip_error, rate_hz(record[8]), lock);
    new_records++;
  }
  bench.checks.expect(monitor_differing == 0, "%u of %zu measurement records with monitor words other than the model's",
                      monitor_differing, records.size());
  bench.checks.expect(new_records >= kTrackedEpochs, "%u measurement records of generation 3", new_records);
  uint32_t status = bench.read(KG_CORR_BASE + KG_CORR_CHAN_STATUS(kChannel));
  bench.checks.expect((status & 3) == 3 && ((status >> 16) & 0xFF) == 3,
                      "CHAN_STATUS 0x%08x: scheduled, running, generation 3", status);
  kgt::expect_read(bench, KG_TRK_BASE + KG_TRK_LOSSES, 0, "LOSSES");
  std::printf("track_restart: %u dumps, %u of generation 3, %u records of generation 3, %u stale dumps\n", dump_count,
              new_dumps, new_records, bench.read(KG_TRK_BASE + KG_TRK_STALE));
}
