#include <cmath>
#include <cstdlib>

#include "kg_top_util.h"

namespace {

constexpr uint32_t kDumpRing = 0x00600000;
constexpr uint32_t kMeasRing = 0x00700000;
constexpr unsigned kRingLog2 = 6;
constexpr unsigned kChannel = 5;
constexpr unsigned kDescriptor = 7;
constexpr uint64_t kStartBlock = 4;
constexpr uint32_t kEpochPeriod = 16384;
constexpr double kBandRate = 40.92e6;
// the band file carries a saturating pulse here, and blanking stays off
constexpr uint32_t kPulseSample = 60000;

// the first value of a key in the truth file, or NaN
double truth_number(const std::string& json_path, const char* key) {
  std::vector<uint8_t> bytes = kgt::read_file(json_path);
  std::string text(bytes.begin(), bytes.end());
  size_t at = text.find(std::string("\"") + key + "\"");
  if (at == std::string::npos) return NAN;
  return std::strtod(text.c_str() + text.find(':', at) + 1, nullptr);
}

struct Truth {
  double prn, delay, code_rate, doppler, phase;
  bool valid() const {
    return !std::isnan(prn) && !std::isnan(delay) && !std::isnan(code_rate) && !std::isnan(doppler) &&
           !std::isnan(phase);
  }
  // code phase in chips at band sample n, within the period
  double chips_at(double n) const {
    double chips = std::fmod((n - delay) / kBandRate * code_rate, 1023.0);
    return chips < 0 ? chips + 1023.0 : chips;
  }
};

std::vector<kgm::Record> ring_records(kg::Bench& bench, uint32_t base, uint32_t count) {
  std::vector<kgm::Record> records;
  for (uint32_t i = 0; i < count; i++) records.push_back(kgt::read_record(bench, base + 64u * (i & ((1u << kRingLog2) - 1))));
  return records;
}

double tap_power(const kgm::Record& dump, unsigned tap) {
  double i = static_cast<int32_t>(dump[4 + 2 * tap]), q = static_cast<int32_t>(dump[5 + 2 * tap]);
  return i * i + q * q;
}

}  // namespace

// A channel started by a host command on live L1 samples from the generator: its dumps in the
// dump ring and its measurement records at periodic epochs, word by word against the
// correlator model, and the latched code phase against the truth. The DC removal is off and
// the requantizer frozen at its reset scale, so the ring holds the port's own codes. With
// hold_l5 the L5 port stays in reset throughout.
void run_records(kg::Bench& bench, bool hold_l5) {
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  Truth truth{truth_number(path + ".json", "prn"), truth_number(path + ".json", "delay_samples"),
              truth_number(path + ".json", "code_rate_chips_per_s"), truth_number(path + ".json", "doppler_hz"),
              truth_number(path + ".json", "carrier_phase_rad")};
  if (!bench.checks.expect(samples.size() >= 90000 && truth.valid(), "band file '%s' with its truth", path.c_str()))
    return;

  bench.power_on();
  if (hold_l5) bench.fe_reset(1, true);
  bench.mem.set_latency(2, 20);
  bench.mem.set_backpressure(0.8);
  kgt::write_ok(bench, KG_FE_BASE(0) + KG_FE_DC_CTRL, 0, "DC_CTRL");
  kgt::write_ok(bench, KG_IC_BASE(0) + KG_IC_REQ_CTRL, KG_IC_REQ_CTRL_FREEZE | KG_IC_REQ_CTRL_SHIFT(8), "REQ_CTRL");
  kgt::write_ok(bench, KG_IC_BASE(0) + KG_IC_REQ_SCALE, 32, "REQ_SCALE");
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(static_cast<unsigned>(truth.prn));
  kgt::write_descriptor(bench, kDescriptor, desc);
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kRingLog2, true);
  kgt::setup_ring(bench, KG_RING_MEAS, kMeasRing, kRingLog2, true);

  // start command for the first sample of block 4, with the phases and rates of the truth
  kgm::ChannelStart start;
  start.channel = kChannel;
  start.block = kStartBlock;
  double start_sample = static_cast<double>(kStartBlock << 11);
  double chips = truth.chips_at(start_sample);
  start.code_phase = (static_cast<uint64_t>(chips) << 32) |
                     static_cast<uint64_t>(std::floor((chips - std::floor(chips)) * 4294967296.0));
  start.code_rate = static_cast<uint32_t>(std::llround(truth.code_rate / kBandRate * 4294967296.0));
  start.carr_rate = static_cast<uint32_t>(static_cast<int32_t>(std::llround(truth.doppler / kBandRate * 4294967296.0)));
  double cycles = truth.doppler * start_sample / kBandRate + truth.phase / (2.0 * M_PI);
  start.carr_phase = static_cast<uint32_t>(std::llround((cycles - std::floor(cycles)) * 4294967296.0));
  uint32_t timeline = bench.read(KG_FE_BASE(0) + KG_FE_TIMELINE) & 0xFF;
  const uint32_t corr = KG_CORR_BASE;
  kgt::write_ok(bench, corr + KG_CORR_CMD_CODE_FRAC, static_cast<uint32_t>(start.code_phase), "CMD_CODE_FRAC");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CODE_CHIP, static_cast<uint32_t>(start.code_phase >> 32), "CMD_CODE_CHIP");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CODE_RATE, start.code_rate, "CMD_CODE_RATE");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CARR_PHASE, start.carr_phase, "CMD_CARR_PHASE");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CARR_RATE, start.carr_rate, "CMD_CARR_RATE");
  kgt::write_ok(bench, corr + KG_CORR_CMD_AIDING, 0, "CMD_AIDING");
  kgt::write_ok(bench, corr + KG_CORR_CMD_BLOCK_LO, static_cast<uint32_t>(kStartBlock), "CMD_BLOCK_LO");
  kgt::write_ok(bench, corr + KG_CORR_CMD_BLOCK_HI, 0, "CMD_BLOCK_HI");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CONFIG, kDescriptor | (start.early << 16) | (start.very_early << 24), "CMD_CONFIG");
  kgt::write_ok(bench, corr + KG_CORR_CMD_TIMELINE, timeline, "CMD_TIMELINE");
  kgt::write_ok(bench, corr + KG_CORR_CMD, kChannel | (KG_CORR_OP_START << 8), "CMD start");
  uint32_t status = bench.read(corr + KG_CORR_CHAN_STATUS(kChannel));
  bench.checks.expect((status & KG_CORR_ST_SCHEDULED) && (status & KG_CORR_ST_CMD_PENDING),
                      "CHAN_STATUS after the start command: 0x%08x, expected SCHEDULED and CMD_PENDING", status);

  // periodic epochs every eight blocks of band 0, armed before the first sample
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

  // dumps: every epoch in a complete block, word by word
  kgm::ChannelModel model(start, kgm::code_chips(desc, {}));
  std::vector<kgm::Record> expected = model.dumps(samples, complete_end);
  uint32_t dumps = bench.read(KG_RING_BASE(KG_RING_DUMP) + KG_RING_WR_INDEX);
  bench.checks.expect(dumps == expected.size() && !expected.empty(), "dump ring WR_INDEX %u, model %zu", dumps,
                      expected.size());
  std::vector<kgm::Record> seen = ring_records(bench, kDumpRing, std::min<uint32_t>(dumps, 1u << kRingLog2));
  for (size_t i = 0; i < seen.size() && i < expected.size(); i++) {
    char what[48];
    std::snprintf(what, sizeof what, "dump %zu against the model", i);
    kgt::expect_record(bench, seen[i], expected[i], 0xFFFF, what);
    bool prompt_strongest = true;
    for (unsigned tap = 0; tap < 5; tap++)
      if (tap != 2 && tap_power(seen[i], tap) >= tap_power(seen[i], 2)) prompt_strongest = false;
    // the first dump holds 920 samples only
    if (i > 0) bench.checks.expect(prompt_strongest, "dump %zu: prompt is the strongest tap", i);
    uint32_t closing = seen[i][2] * 2048 + seen[i][3];
    uint32_t opening = i == 0 ? kStartBlock << 11 : seen[i - 1][2] * 2048 + seen[i - 1][3];
    if (opening <= kPulseSample && kPulseSample < closing)
      bench.checks.expect(seen[i][0] & (kgm::FLAG_SAT << 24), "dump %zu over the saturating pulse: flags in word 0 0x%08x",
                          i, seen[i][0]);
  }
  kgt::expect_read(bench, KG_RING_BASE(KG_RING_DUMP) + KG_RING_DROPS, 0, "dump ring DROPS");

  // measurement records: one per epoch, against the model and the truth
  uint32_t epochs = bench.read(KG_MEAS_BASE + KG_MEAS_EPOCH_COUNT);
  uint32_t expected_epochs = static_cast<uint32_t>(delivered / kEpochPeriod);
  uint32_t measurements = bench.read(KG_RING_BASE(KG_RING_MEAS) + KG_RING_WR_INDEX);
  bench.checks.expect(epochs == expected_epochs && measurements == epochs,
                      "EPOCH_COUNT %u and measurement records %u, expected %u each", epochs, measurements,
                      expected_epochs);
  std::vector<kgm::Record> records =
      ring_records(bench, kMeasRing, std::min<uint32_t>(measurements, 1u << kRingLog2));
  const unsigned lock = KG_LOCK_FLL | KG_LOCK_SLIP | KG_LOCK_TRACKING;
  for (size_t i = 0; i < records.size(); i++) {
    uint64_t epoch = static_cast<uint64_t>(kEpochPeriod) * (i + 1);
    char what[48];
    std::snprintf(what, sizeof what, "measurement %zu against the model", i);
    // word 11, the code period count, is compared with the count of code epochs in track_word11
    kgt::expect_record(bench, records[i], model.latch(epoch, static_cast<uint32_t>(i + 1), false, 0, lock), 0xF7FF,
                       what);
    double latched = (records[i][5] & 0xFFFF) + records[i][4] / 4294967296.0;
    double error = std::fabs(latched - truth.chips_at(static_cast<double>(epoch)));
    error = std::fmin(error, 1023.0 - error);
    bench.checks.expect(error < 0.01, "measurement %zu: code phase %.5f chips, truth %.5f", i, latched,
                        truth.chips_at(static_cast<double>(epoch)));
  }
  kgt::expect_read(bench, KG_MEAS_BASE + KG_MEAS_REFUSED, 0, "MEAS REFUSED");
  kgt::expect_read(bench, KG_MEAS_BASE + KG_MEAS_LATE, 0, "MEAS LATE");

  status = bench.read(corr + KG_CORR_CHAN_STATUS(kChannel));
  bench.checks.expect((status & 0x1F03) == (KG_CORR_ST_SCHEDULED | KG_CORR_ST_RUNNING) && ((status >> 16) & 0xFF) == 1,
                      "CHAN_STATUS at the end: 0x%08x, expected scheduled, running, generation 1, no sticky bit",
                      status);
  uint32_t irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect(!(irq & (KG_IRQ_CORR(KG_CORR_EVT_DEADLINE) | KG_IRQ_CORR(KG_CORR_EVT_LATE_UPDATE) |
                               KG_IRQ_CORR(KG_CORR_EVT_MISSED_CMD) | KG_IRQ_DUMP_DROP | KG_IRQ_MEAS_DROP)),
                      "IRQ_STATUS 0x%08x has a deadline, late update, missed command or drop", irq);
  std::printf("records: %u dumps, %u measurement records, %llu samples\n", dumps, measurements,
              static_cast<unsigned long long>(delivered));
}

KG_TEST(records) { run_records(bench, false); }

KG_TEST(records_l5) {
  if (!bench.checks.expect(kg::kBands == 2, "the L5 port exists in this build")) return;
  run_records(bench, true);
}
