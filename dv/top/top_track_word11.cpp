#include <cmath>
#include <cstdio>

#include "top_track_util.h"

using namespace kgtrack;

namespace {

constexpr uint32_t kMeasRing = 0x00700000;
// a mark is held for three sample clocks, so that band 0's front end takes it as well
constexpr unsigned kMarkCycles = 33;
constexpr unsigned kMeasRingLog2 = 8;
constexpr unsigned kChannels = 6;
constexpr uint64_t kFirstStartBlock = 2;
constexpr uint32_t kBoundaryPeriod = 16384;
constexpr uint32_t kLastSamplePeriod = 16383;
constexpr unsigned kTimeMarks = 4;
constexpr unsigned kSwitchMarks = 10;
constexpr unsigned kSwitchStep = 8;

// code period count after the epoch sample n of a channel with constant rates: every code
// epoch from the start up to and including sample n
uint32_t period_count(const kgm::ChannelStart& start, uint64_t n) {
  unsigned __int128 travelled = static_cast<unsigned __int128>(start.code_phase) +
                                static_cast<unsigned __int128>(n - (start.block << 11)) * (start.code_rate & 0x7FFFFFFFu);
  return static_cast<uint32_t>(travelled / (static_cast<unsigned __int128>(start.period) << 32));
}

bool on_code_epoch(const kgm::ChannelStart& start, uint64_t n) {
  return n > (start.block << 11) && period_count(start, n) != period_count(start, n - 1);
}

}  // namespace

// Measurement record word 11 is the code period count at the epoch: the channel's K after the
// epoch sample, as dump word 1 counts it. Six channels on live L1 samples (the first two on
// the satellites of the band file) are latched at periodic epochs on the first sample of a
// block (period 16,384), then on the last sample of a block and the ones before it (period
// 16,383), then at time-mark epochs raised in the cycles in which a lane has just released
// channel 0, and last at time marks swept over the first cycles after a block boundary, so that
// epochs reach the correlator during a context switch. The second
// epoch falls on a code epoch of channel 5, whose count includes it. Every latched
// record is compared with the correlator model, and word 11 with the count of code epochs
// since the start. The loop coefficients stay zero, so the rates stay those of the start.
KG_TEST(track_word11) {
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  std::vector<Satellite> sats = read_truth(path + ".json");
  if (!bench.checks.expect(samples.size() >= 150000 && sats.size() >= 2, "band file '%s' with two satellites",
                           path.c_str()))
    return;

  bench.power_on();
  if (kg::kBands == 2) bench.fe_reset(1, true);
  bench.mem.set_latency(1, 8);
  raw_ring_codes(bench, 0);
  kgt::setup_ring(bench, KG_RING_MEAS, kMeasRing, kMeasRingLog2, true);
  uint32_t timeline = bench.read(KG_FE_BASE(0) + KG_FE_TIMELINE) & 0xFF;
  std::vector<kgm::ChannelStart> starts;
  std::vector<kgm::CodeDescriptor> descs;
  for (unsigned c = 0; c < kChannels; c++) {
    kgm::ChannelStart start;
    if (c < 2) {
      start = start_from_truth(sats[c], c, kFirstStartBlock + c);
    } else {
      start.channel = c;
      start.block = kFirstStartBlock + c;
      start.code_phase = phase_word(100.0 * c + 0.3);
      start.code_rate = rate_word(1.023e6 * (1.0 + 300.0 * c / kL1Hz));
      start.carr_rate = rate_word(300.0 * c);
    }
    // the last channel runs 32 samples a chip from chip 447 of block 7, so that its code epoch
    // falls on sample 32,768, the second epoch
    if (c == kChannels - 1) {
      start.code_phase = static_cast<uint64_t>(447) << 32;
      start.code_rate = 1u << 27;
    }
    kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(c < 2 ? sats[c].prn : 20 + c);
    kgt::write_descriptor(bench, c, desc);
    uint8_t resp = host_command(bench, start, KG_CORR_OP_START, c, 0, timeline);
    bench.checks.expect(resp == kg::RESP_OKAY, "start of channel %u answered %u", c, resp);
    starts.push_back(start);
    descs.push_back(desc);
  }

  // periodic epochs on the first sample of blocks 8 and 16, then on the last sample of block
  // 23 and one sample earlier in each block after it
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_PERIOD, kBoundaryPeriod, "PERIOD");
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_CTRL, KG_MEAS_CTRL_PERIODIC, "MEAS CTRL");
  bench.fe_start(0, samples, false);
  bench.run_until([&] { return bench.read(KG_MEAS_BASE + KG_MEAS_EPOCH_COUNT) >= 1; }, 400000, "the first epoch");
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_PERIOD, kLastSamplePeriod, "PERIOD");
  bench.run_until([&] { return bench.read(KG_MEAS_BASE + KG_MEAS_EPOCH_COUNT) >= 5; }, 1200000, "five epochs");
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_CTRL, KG_MEAS_CTRL_TM_EPOCH, "MEAS CTRL, time marks only");

  // time marks as soon as a lane has released channel 0
  const uint32_t channel0 = KG_CORR_BASE + KG_CORR_CHAN_STATUS(0);
  for (unsigned mark = 0; mark < kTimeMarks; mark++) {
    bench.run(50000 + 7919 * mark);
    bool released = bench.run_until([&] { return bench.read(channel0) & KG_CORR_ST_IN_LANE; }, 40000, "channel 0 in a lane") &&
                    bench.run_until([&] { return !(bench.read(channel0) & KG_CORR_ST_IN_LANE); }, 4000, "channel 0 released");
    if (!released) break;
    uint32_t before = bench.read(KG_MEAS_BASE + KG_MEAS_EPOCH_COUNT);
    bench.top->time_mark = 1;
    bench.run(kMarkCycles);
    bench.top->time_mark = 0;
    bench.run_until([&] { return bench.read(KG_MEAS_BASE + KG_MEAS_EPOCH_COUNT) > before; }, 2000, "the time-mark epoch");
  }

  // time marks at 0 to 72 cycles after a block boundary, two blocks apart: the lanes take the
  // block's channels one a cycle once its hold ends and restore their contexts, so some of
  // these epochs reach the correlator during a context switch
  unsigned switch_marks = 0;
  for (unsigned mark = 0; mark < kSwitchMarks; mark++) {
    uint64_t boundary = ((bench.fe[0].delivered >> 11) + 2) << 11;
    if (boundary + 4096 > samples.size()) break;
    uint32_t before = bench.read(KG_MEAS_BASE + KG_MEAS_EPOCH_COUNT);
    if (!bench.run_until([&] { return bench.fe[0].delivered >= boundary; }, 60000, "a block boundary")) break;
    bench.run(kSwitchStep * mark);
    bench.top->time_mark = 1;
    bench.run(kMarkCycles);
    bench.top->time_mark = 0;
    if (!bench.run_until([&] { return bench.read(KG_MEAS_BASE + KG_MEAS_EPOCH_COUNT) > before; }, 2000,
                         "the time-mark epoch"))
      break;
    switch_marks++;
  }
  bench.run_until([&] { return bench.fe[0].delivered >= samples.size(); }, 16 * samples.size(), "the band file");
  bench.run(40000);

  uint32_t epochs = bench.read(KG_MEAS_BASE + KG_MEAS_EPOCH_COUNT);
  uint32_t count = ring_index(bench, KG_RING_MEAS);
  std::vector<kgm::Record> records = ring_records(bench, kMeasRing, kMeasRingLog2, count);
  std::vector<kgm::Record> marks = take_mark_records(bench, records);
  bench.checks.expect(marks.size() == kTimeMarks + switch_marks, "%zu time records of the marks, expected %u", marks.size(),
                      kTimeMarks + switch_marks);
  bench.checks.expect(switch_marks == kSwitchMarks, "time marks after a block boundary: %u of %u", switch_marks,
                      kSwitchMarks);
  bench.checks.expect(epochs == 5 + kTimeMarks + switch_marks, "EPOCH_COUNT %u, expected %u", epochs,
                      5 + kTimeMarks + switch_marks);
  unsigned checked = 0, boundary = 0, last_sample = 0, marked = 0, on_epoch = 0;
  const unsigned lock = KG_LOCK_FLL | KG_LOCK_SLIP | KG_LOCK_TRACKING;
  for (const kgm::Record& record : records) {
    unsigned c = record_channel(record);
    uint64_t n = record_epoch_index(record);
    if (!bench.checks.expect(c < kChannels && record_status(record) == KG_LATCH_OK,
                             "record of channel %u at epoch %u: word 0 0x%08x", c, record[1], record[0]))
      continue;
    bool time_mark = record[3] & (1u << 16);
    kgm::ChannelModel model(starts[c], kgm::code_chips(descs[c], {}));
    char what[64];
    std::snprintf(what, sizeof what, "channel %u epoch %u against the model", c, record[1]);
    kgt::expect_record(bench, record, model.latch(n, record[1], time_mark, 0, lock), 0xF7FF, what);
    if (on_code_epoch(starts[c], n)) on_epoch++;
    uint32_t expected = period_count(starts[c], n);
    bench.checks.expect(record[11] == expected,
                        "channel %u epoch %u at sample %llu (block offset %llu%s): word 11 %u, code period count %u", c,
                        record[1], static_cast<unsigned long long>(n), static_cast<unsigned long long>(n & 2047),
                        time_mark ? ", time mark" : "", record[11], expected);
    if (c < 2) {
      double truth_periods = (static_cast<double>(n) - sats[c].delay) / kBandRate * sats[c].code_rate / 1023.0;
      double start_periods = (static_cast<double>(starts[c].block << 11) - sats[c].delay) / kBandRate *
                             sats[c].code_rate / 1023.0;
      uint32_t truth_count = static_cast<uint32_t>(std::floor(truth_periods) - std::floor(start_periods));
      bench.checks.expect(expected == truth_count, "channel %u epoch %u: model count %u, truth %u", c, record[1],
                          expected, truth_count);
    }
    checked++;
    if (time_mark) marked++;
    else if ((n & 2047) == 0) boundary++;
    else if ((n & 2047) >= 2045) last_sample++;
  }
  std::printf("track_word11: %zu records, %u latched and checked: %u on a block's first sample, %u on one of its last three, %u "
              "at time marks, %u on a code epoch sample\n",
              records.size(), checked, boundary, last_sample, marked, on_epoch);
  bench.checks.expect(on_epoch == 1, "one record on a code epoch sample (%u)", on_epoch);
  bench.checks.expect(boundary >= 2 * kChannels && last_sample >= 3 * kChannels && marked >= kChannels * (kTimeMarks - 1),
                      "records at block boundaries (%u), last samples (%u) and time marks (%u)", boundary, last_sample,
                      marked);
  kgt::expect_read(bench, KG_MEAS_BASE + KG_MEAS_REFUSED, 0, "MEAS REFUSED");
  kgt::expect_read(bench, KG_MEAS_BASE + KG_MEAS_LATE, 0, "MEAS LATE");
}
