#include <cmath>
#include <cstdio>
#include <map>

#include "top_track_util.h"

using namespace kgtrack;

namespace {

constexpr uint32_t kMeasRing = 0x00700000;
// a mark is held for three sample clocks, so that band 0's front end takes it as well
constexpr unsigned kMarkCycles = 33;
constexpr unsigned kMeasRingLog2 = 6;
constexpr uint64_t kEpochBlock = 12;
// the first epoch falls on sample 700 of block 12, the second on sample 1,400 of block 24
constexpr uint32_t kEpochPeriod = kEpochBlock * 2048 + 700;
constexpr unsigned kRunning[2] = {0, 1};
constexpr unsigned kStopped = 2;
constexpr unsigned kStarted = 3;

}  // namespace

// The epoch latch across a stop and a start around the epoch's block: channels 0 and 1 run
// throughout, channel 2 is stopped by a host command for the epoch's block and channel 3 is
// started by a host command for the block after it. The first epoch's record set is complete:
// records for 0 and 1 (latched, against the model) and for 2 (stopped before the epoch, zero
// phases and rates), none for 3. Every later epoch latches 0, 1 and 3, and none for 2. A time
// mark raised while the first collection is open is refused and counted, gives no record and
// no epoch, and its sample index is still stored in TM_LO.
KG_TEST(track_epochs) {
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  std::vector<Satellite> sats = read_truth(path + ".json");
  if (!bench.checks.expect(samples.size() >= 2 * kEpochPeriod + 12000 && sats.size() >= 2,
                           "band file '%s' with two satellites", path.c_str()))
    return;

  bench.power_on();
  if (kg::kBands == 2) bench.fe_reset(1, true);
  bench.mem.set_latency(1, 8);
  raw_ring_codes(bench, 0);
  kgt::setup_ring(bench, KG_RING_MEAS, kMeasRing, kMeasRingLog2, true);
  uint32_t timeline = bench.read(KG_FE_BASE(0) + KG_FE_TIMELINE) & 0xFF;

  std::vector<kgm::ChannelStart> starts(4);
  std::vector<kgm::CodeDescriptor> descs(4);
  for (unsigned c = 0; c < 4; c++) {
    if (c < 2) {
      starts[c] = start_from_truth(sats[c], c, 2 + c);
    } else {
      starts[c].channel = c;
      starts[c].block = c == kStarted ? kEpochBlock + 1 : 4;
      starts[c].code_phase = phase_word(211.0 * c + 0.6);
      starts[c].code_rate = rate_word(1.023e6 * (1.0 - 900.0 / kL1Hz));
      starts[c].carr_rate = rate_word(-900.0);
      starts[c].carr_phase = 0x40000000u;
    }
    descs[c] = kgm::CodeDescriptor::ca(c < 2 ? sats[c].prn : 11 + c);
    kgt::write_descriptor(bench, c, descs[c]);
    if (c == kStarted) continue;
    uint8_t resp = host_command(bench, starts[c], KG_CORR_OP_START, c, 0, timeline);
    bench.checks.expect(resp == kg::RESP_OKAY, "start of channel %u answered %u", c, resp);
  }

  // the stop for block 12 is pending once channel 2 has been applied at block 4; the start
  // of channel 3 for block 13 is taken while channel 3 is not scheduled
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_PERIOD, kEpochPeriod, "PERIOD");
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_CTRL, KG_MEAS_CTRL_PERIODIC | KG_MEAS_CTRL_TM_EPOCH, "MEAS CTRL");
  bench.fe_start(0, samples, false);
  bench.run_until([&] { return bench.fe[0].delivered >= 6 * 2048; }, 200000, "block 5");
  kgm::ChannelStart stop = starts[kStopped];
  stop.block = kEpochBlock;
  uint8_t resp = host_command(bench, stop, KG_CORR_OP_STOP, kStopped, 0, timeline);
  bench.checks.expect(resp == kg::RESP_OKAY, "stop of channel %u for block %llu answered %u", kStopped,
                      static_cast<unsigned long long>(kEpochBlock), resp);
  resp = host_command(bench, starts[kStarted], KG_CORR_OP_START, kStarted, 0, timeline);
  bench.checks.expect(resp == kg::RESP_OKAY, "start of channel %u for block %llu answered %u", kStarted,
                      static_cast<unsigned long long>(kEpochBlock + 1), resp);

  // a time mark while the first collection waits for block 12
  size_t pulses = bench.epoch_cycles.size();
  bench.run_until([&] { return bench.epoch_cycles.size() > pulses; }, 400000, "the first epoch pulse");
  bench.run(300);
  uint32_t meas_status = bench.read(KG_MEAS_BASE + KG_MEAS_STATUS);
  bench.checks.expect(meas_status & KG_MEAS_STATUS_OPEN, "collection open before the time mark: STATUS 0x%08x",
                      meas_status);
  uint64_t mark_sample = bench.fe[0].delivered;
  bench.top->time_mark = 1;
  bench.run(kMarkCycles);
  bench.top->time_mark = 0;
  bench.run(20);
  kgt::expect_read(bench, KG_MEAS_BASE + KG_MEAS_TM_COUNT, 1, "TM_COUNT after the time mark");
  kgt::expect_read(bench, KG_MEAS_BASE + KG_MEAS_REFUSED, 1, "REFUSED after the time mark");
  kgt::expect_read(bench, KG_MEAS_BASE + KG_MEAS_EPOCH_COUNT, 1, "EPOCH_COUNT after the time mark");
  uint32_t mark_index = bench.read(KG_MEAS_BASE + KG_MEAS_TM_LO(0));
  // the port is a few cycles ahead of the core's sample count
  bench.checks.expect(mark_index + 8 >= mark_sample && mark_index <= mark_sample + 1,
                      "TM_LO %u, band 0 had delivered %llu samples when the mark rose", mark_index,
                      static_cast<unsigned long long>(mark_sample));
  uint32_t irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect(irq & KG_IRQ_MEAS(1), "MEAS refused event in IRQ_STATUS 0x%08x", irq);

  bench.run_until([&] { return bench.fe[0].delivered >= samples.size(); }, 16 * samples.size(), "the band file");
  bench.run(40000);

  // record sets of the two epochs
  uint32_t count = ring_index(bench, KG_RING_MEAS);
  std::vector<kgm::Record> records = ring_records(bench, kMeasRing, kMeasRingLog2, count);
  // the refused mark still makes its time record, stamped on band 0's port near TM_LO
  std::vector<kgm::Record> marks = take_mark_records(bench, records);
  if (bench.checks.expect(marks.size() == 1, "one time record of the mark, %zu seen", marks.size()))
    bench.checks.expect(marks[0][2] + 8 >= mark_index && marks[0][2] <= mark_index + 8,
                        "mark timestamp %u against TM_LO %u", marks[0][2], mark_index);
  std::map<std::pair<uint32_t, unsigned>, kgm::Record> by_epoch;
  for (const kgm::Record& record : records) {
    bench.checks.expect(!(record[3] & (1u << 16)), "no record of a time-mark epoch: word 0 0x%08x, epoch %u",
                        record[0], record[1]);
    bench.checks.expect(!by_epoch.count({record[1], record_channel(record)}), "one record of channel %u at epoch %u",
                        record_channel(record), record[1]);
    by_epoch[{record[1], record_channel(record)}] = record;
  }
  // three records at every epoch after the first
  uint32_t epochs = bench.read(KG_MEAS_BASE + KG_MEAS_EPOCH_COUNT);
  uint32_t expected_epochs = static_cast<uint32_t>(samples.size() / kEpochPeriod);
  bench.checks.expect(epochs == expected_epochs && count == 3 * epochs + marks.size(),
                      "EPOCH_COUNT %u and %u records, expected %u epochs and %u records", epochs, count, expected_epochs,
                      3 * expected_epochs + 1);
  const unsigned lock = KG_LOCK_FLL | KG_LOCK_SLIP | KG_LOCK_TRACKING;
  for (uint32_t epoch = 1; epoch <= epochs; epoch++) {
    uint64_t n = static_cast<uint64_t>(kEpochPeriod) * epoch;
    for (unsigned c = 0; c < 4; c++) {
      bool owed = c == kRunning[0] || c == kRunning[1] || (c == kStopped && epoch == 1) || (c == kStarted && epoch >= 2);
      auto found = by_epoch.find({epoch, c});
      if (!bench.checks.expect(owed == (found != by_epoch.end()), "epoch %u: channel %u %s a record", epoch, c,
                               owed ? "has no" : "has"))
        continue;
      if (!owed) continue;
      const kgm::Record& record = found->second;
      char what[64];
      std::snprintf(what, sizeof what, "epoch %u channel %u", epoch, c);
      if (c == kStopped) {
        kgm::Record expected{};
        expected[0] = KG_REC_TYPE_MEAS | (c << 8) | (1u << 16) | (KG_LATCH_STOPPED << 24);
        expected[1] = epoch;
        expected[2] = static_cast<uint32_t>(n);
        // word 10 carries the tracking unit's flags of a stopped channel, and word 11 of a
        // not-latched report is not stated
        kgt::expect_record(bench, record, expected, 0xF3FF, what);
      } else {
        kgm::ChannelModel model(starts[c], kgm::code_chips(descs[c], {}));
        kgt::expect_record(bench, record, model.latch(n, epoch, false, 0, lock), 0xF7FF, what);
      }
    }
  }

  uint32_t status = bench.read(KG_CORR_BASE + KG_CORR_CHAN_STATUS(kStopped));
  bench.checks.expect(!(status & KG_CORR_ST_SCHEDULED) && ((status >> 16) & 0xFF) == 2,
                      "channel %u after its stop: CHAN_STATUS 0x%08x, expected not scheduled, generation 2", kStopped,
                      status);
  status = bench.read(KG_CORR_BASE + KG_CORR_CHAN_STATUS(kStarted));
  bench.checks.expect((status & 0x1F03) == (KG_CORR_ST_SCHEDULED | KG_CORR_ST_RUNNING) && ((status >> 16) & 0xFF) == 1,
                      "channel %u after its start: CHAN_STATUS 0x%08x", kStarted, status);
  kgt::expect_read(bench, KG_MEAS_BASE + KG_MEAS_REFUSED, 1, "REFUSED at the end");
  kgt::expect_read(bench, KG_MEAS_BASE + KG_MEAS_LATE, 0, "LATE");
  kgt::expect_read(bench, KG_MEAS_BASE + KG_MEAS_TIMEOUTS, 0, "TIMEOUTS");
  kgt::expect_read(bench, KG_CORR_BASE + KG_CORR_CNT_MISSED, 0, "CNT_MISSED");
  std::printf("track_epochs: %u records over %u epochs, time mark at sample %u refused\n", count, epochs, mark_index);
}
