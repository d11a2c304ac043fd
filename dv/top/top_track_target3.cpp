#include <cmath>
#include <cstdio>
#include <map>
#include <sstream>

#include "top_track_util.h"

using namespace kgtrack;

namespace {

constexpr uint32_t kDumpRing = 0x00600000;
constexpr uint32_t kMeasRing = 0x00800000;
constexpr unsigned kRingLog2 = 13;
constexpr uint32_t kEpochPeriod = 40920;
constexpr uint64_t kFirstStartBlock = 4;
constexpr double kLoopBandwidth = 15.0;
constexpr double kDllBandwidth = 1.0;
constexpr double kDumpTime = 1e-3;
// epochs before this one hold the loops' settling from the start and are not counted
constexpr uint32_t kFirstCountedEpoch = 40;

std::vector<Satellite> read_table(const std::string& path) {
  std::vector<Satellite> table;
  std::vector<uint8_t> bytes = kgt::read_file(path);
  std::istringstream text(std::string(bytes.begin(), bytes.end()));
  std::string line;
  while (std::getline(text, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    Satellite sat;
    if (fields >> sat.prn >> sat.cn0 >> sat.doppler >> sat.delay >> sat.code_rate >> sat.phase) table.push_back(sat);
    else return {};
  }
  return table;
}

double formula_degrees(double cn0_dbhz) {
  double cn0 = std::pow(10.0, cn0_dbhz / 10.0);
  return 180.0 / M_PI * std::sqrt(kLoopBandwidth / cn0 * (1.0 + 1.0 / (2.0 * kDumpTime * cn0)));
}

struct Level {
  double sum_square = 0;
  unsigned count = 0;
  unsigned channels = 0;
};

}  // namespace

// Target 3 through the top level: every satellite of the band file gets a channel, started by
// the host one block apart with the truth's phases and rates, and the 15 Hz PLL, the 1 Hz DLL
// and 1 ms dumps close the loops through the tracking unit. The jitter is the RMS difference
// between the accumulated carrier phase of the measurement records (an epoch every
// millisecond) and the truth, with the half-cycle ambiguity resolved once at the first
// counted epoch, pooled over the channels of each C/N0 level.
KG_TEST(track_target3) {
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  std::vector<Satellite> sats = read_table(path + ".sats");
  uint32_t epochs_expected = static_cast<uint32_t>(samples.size() / kEpochPeriod);
  bool usable = !sats.empty() && sats.size() <= kgt::build().channels && epochs_expected > kFirstCountedEpoch + 100;
  if (!bench.checks.expect(usable, "band file '%s' with %zu satellites and %zu samples", path.c_str(), sats.size(),
                           samples.size()))
    return;

  bench.power_on();
  bench.mem.set_latency(1, 6);
  raw_ring_codes(bench, 0);
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kRingLog2, true);
  kgt::setup_ring(bench, KG_RING_MEAS, kMeasRing, kRingLog2, true);

  // loops: PLL with its poles at -w0 for a sampled noise bandwidth of 15 Hz, first-order DLL,
  // no FLL terms, Costas discriminators and PLL mode after the first dump
  LoopWords loops = loop_words(kLoopBandwidth, kDllBandwidth);
  std::printf("track_target3: w0 %.3f rad/s, sampled bandwidth %.3f Hz, K1 0x%08x K2 0x%08x K3 0x%08x KD1 0x%08x\n",
              loops.w0, sampled_bandwidth(loops.w0), loops.k1, loops.k2, loops.k3, loops.kd1);
  setup_loops(bench, loops);

  // one channel per satellite, started one block apart so that no two LFSR start-ups share a
  // block; the code rate is aided by 1/1540 of the carrier rate change
  const uint32_t aiding = static_cast<uint32_t>(std::llround(kTwo32 / 1540.0));
  uint32_t timeline = bench.read(KG_FE_BASE(0) + KG_FE_TIMELINE) & 0xFF;
  std::vector<kgm::ChannelStart> starts;
  for (size_t c = 0; c < sats.size(); c++) {
    kgm::ChannelStart start = start_from_truth(sats[c], static_cast<unsigned>(c), kFirstStartBlock + c);
    kgt::write_descriptor(bench, static_cast<unsigned>(c), kgm::CodeDescriptor::ca(sats[c].prn));
    bench.checks.expect(host_command(bench, start, KG_CORR_OP_START, static_cast<unsigned>(c), aiding, timeline) ==
                            kg::RESP_OKAY,
                        "start of channel %zu", c);
    starts.push_back(start);
  }

  // an epoch every millisecond of band 0, armed before the first sample
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_PERIOD, kEpochPeriod, "PERIOD");
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_CTRL, KG_MEAS_CTRL_PERIODIC, "MEAS CTRL");
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);

  bench.fe_start(0, samples, false);
  const uint64_t chunk = 10 * kEpochPeriod;
  for (uint64_t mark = chunk; mark <= samples.size(); mark += chunk) {
    if (!bench.run_until([&] { return bench.fe[0].delivered >= mark; }, 16 * chunk, "ten milliseconds of samples"))
      return;
    std::printf("track_target3: %llu ms, cycle %llu, %u measurement records\n",
                static_cast<unsigned long long>(mark / kEpochPeriod), static_cast<unsigned long long>(bench.cycle()),
                bench.read(KG_RING_BASE(KG_RING_MEAS) + KG_RING_WR_INDEX));
    std::fflush(stdout);
  }
  bench.run_until([&] { return bench.fe[0].delivered >= samples.size(); }, 16 * chunk, "the band file");
  bench.run(60000);

  // dumps: no deadline miss and no late update in any of them
  uint32_t dumps = bench.read(KG_RING_BASE(KG_RING_DUMP) + KG_RING_WR_INDEX);
  unsigned marked = 0, late = 0;
  for (uint32_t i = 0; i < dumps && i < (1u << kRingLog2); i++) {
    uint32_t word0 = bench.mem.peek32(kDumpRing + 64ull * i);
    if (word0 & (1u << 28)) marked++;
    if (word0 & (1u << 29)) late++;
  }
  bench.checks.expect(dumps >= sats.size() * (epochs_expected - 2) && dumps < (1u << kRingLog2),
                      "%u dumps for %zu channels over %u ms", dumps, sats.size(), epochs_expected);
  bench.checks.expect(marked == 0 && late == 0, "%u dumps with a deadline miss, %u with a late update", marked, late);

  // measurement records by channel and epoch
  uint32_t records = bench.read(KG_RING_BASE(KG_RING_MEAS) + KG_RING_WR_INDEX);
  bench.checks.expect(records < (1u << kRingLog2), "%u measurement records fit the ring", records);
  std::map<std::pair<unsigned, uint32_t>, kgm::Record> by_epoch;
  unsigned bad_status = 0, monitor_differing = 0;
  const kgm::MonWords quiet = kgm::monitor_quiet();
  for (uint32_t i = 0; i < records && i < (1u << kRingLog2); i++) {
    kgm::Record record = kgt::read_record(bench, kMeasRing + 64ull * i);
    // the monitor is disabled, so every record carries its quiet state
    if (record[12] != quiet[0] || record[13] != quiet[1] || record[14] != quiet[2] || record[15] != 0) {
      if (monitor_differing++ < 4) kgt::expect_monitor_words(bench, record, quiet, "measurement record");
    }
    unsigned channel = (record[0] >> 8) & 0x3F;
    bool ok = (record[0] & 0xF) == KG_REC_TYPE_MEAS && ((record[0] >> 24) & 7) == KG_LATCH_OK &&
              ((record[0] >> 14) & 3) == 0 && ((record[0] >> 16) & 0xFF) == 1 && channel < sats.size() &&
              record[2] == static_cast<uint32_t>(static_cast<uint64_t>(kEpochPeriod) * record[1]);
    if (!ok) {
      if (bad_status++ < 8)
        bench.checks.fail("measurement record %u: word 0 0x%08x, epoch %u at sample %u", i, record[0], record[1],
                          record[2]);
      continue;
    }
    by_epoch[{channel, record[1]}] = record;
  }

  // the latched words of every record, so that the figures can be recomputed from the log
  for (const auto& entry : by_epoch) {
    const kgm::Record& record = entry.second;
    std::printf("track_target3: record %u %u %08x %08x %08x %08x %08x %08x %08x\n", entry.first.first,
                entry.first.second, record[4], record[5], record[6], record[7], record[8], record[9], record[10]);
  }
  bench.checks.expect(bad_status == 0, "%u measurement records not latched or with wrong fields", bad_status);
  bench.checks.expect(monitor_differing == 0, "%u measurement records with monitor words other than the model's",
                      monitor_differing);

  // jitter against the truth, pooled per level
  std::map<int, Level> levels;
  for (size_t c = 0; c < sats.size(); c++) {
    const Satellite& sat = sats[c];
    double start_cycles = std::floor(sat.cycles_at(static_cast<double>(starts[c].block << 11)));
    double anchor = 0, sum_square = 0, worst_chips = 0;
    unsigned count = 0, missing = 0;
    for (uint32_t epoch = kFirstCountedEpoch; epoch <= epochs_expected; epoch++) {
      auto found = by_epoch.find({static_cast<unsigned>(c), epoch});
      if (found == by_epoch.end()) {
        missing++;
        continue;
      }
      const kgm::Record& record = found->second;
      double n = static_cast<double>(epoch) * kEpochPeriod;
      int64_t carrier = static_cast<int64_t>(static_cast<uint64_t>(record[6]) | (static_cast<uint64_t>(record[7]) << 32));
      double error = static_cast<double>(carrier) / kTwo32 - (sat.cycles_at(n) - start_cycles);
      if (count == 0) anchor = 0.5 * std::round(2.0 * error);
      error -= anchor;
      sum_square += error * error;
      count++;
      double chips = (record[5] & 0xFFFF) + record[4] / kTwo32;
      double chip_error = std::fabs(chips - sat.chips_at(n));
      worst_chips = std::fmax(worst_chips, std::fmin(chip_error, 1023.0 - chip_error));
    }
    kgm::Record last = by_epoch.count({static_cast<unsigned>(c), epochs_expected})
                           ? by_epoch[{static_cast<unsigned>(c), epochs_expected}]
                           : kgm::Record{};
    double cn0 = (last[10] & 0xFFFF) / 256.0;
    unsigned lock = (last[10] >> 16) & 0xFF;
    double jitter = count ? 360.0 * std::sqrt(sum_square / count) : NAN;
    std::printf("track_target3: channel %2zu prn %2u %.0f dB-Hz: %.3f deg over %u epochs (formula %.3f), code %.4f "
                "chips worst, C/N0 estimate %.1f dB-Hz, lock flags 0x%02x\n",
                c, sat.prn, sat.cn0, jitter, count, formula_degrees(sat.cn0), worst_chips, cn0, lock);
    bench.checks.expect(missing == 0, "channel %zu: %u epochs without a latched record", c, missing);
    bench.checks.expect(worst_chips < 0.1, "channel %zu: code phase within 0.1 chip of the truth (%.4f)", c,
                        worst_chips);
    bench.checks.expect((lock & (KG_LOCK_PHASE | KG_LOCK_TRACKING | KG_LOCK_FLL)) == (KG_LOCK_PHASE | KG_LOCK_TRACKING),
                        "channel %zu: phase lock and tracking in PLL mode at the last epoch, lock flags 0x%02x", c,
                        lock);
    bench.checks.expect(std::fabs(cn0 - sat.cn0) <= 3.0, "channel %zu: C/N0 estimate %.1f dB-Hz, level %.0f", c, cn0,
                        sat.cn0);
    Level& level = levels[static_cast<int>(std::lround(sat.cn0))];
    level.sum_square += sum_square;
    level.count += count;
    level.channels++;
  }
  for (const auto& entry : levels) {
    const Level& level = entry.second;
    double jitter = 360.0 * std::sqrt(level.sum_square / level.count);
    double formula = formula_degrees(entry.first);
    std::printf("track_target3: %d dB-Hz, %u channels, %u epochs: jitter %.3f deg, formula %.3f deg, ratio %.3f\n",
                entry.first, level.channels, level.count, jitter, formula, jitter / formula);
    bench.checks.expect(jitter >= 0.75 * formula && jitter <= 1.25 * formula,
                        "jitter at %d dB-Hz within 25%% of the formula: ratio %.3f", entry.first, jitter / formula);
  }

  kgt::expect_read(bench, KG_CORR_BASE + KG_CORR_CNT_DEADLINE, 0, "CNT_DEADLINE");
  kgt::expect_read(bench, KG_CORR_BASE + KG_CORR_CNT_LATE, 0, "CNT_LATE");
  kgt::expect_read(bench, KG_CORR_BASE + KG_CORR_CNT_MISSED, 0, "CNT_MISSED");
  kgt::expect_read(bench, KG_TRK_BASE + KG_TRK_LOSSES, 0, "LOSSES");
  kgt::expect_read(bench, KG_RING_BASE(KG_RING_DUMP) + KG_RING_DROPS, 0, "dump ring DROPS");
  kgt::expect_read(bench, KG_RING_BASE(KG_RING_MEAS) + KG_RING_DROPS, 0, "measurement ring DROPS");
  kgt::expect_read(bench, KG_MEAS_BASE + KG_MEAS_REFUSED, 0, "MEAS REFUSED");
}
