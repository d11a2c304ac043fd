#include <cmath>
#include <cstdlib>
#include <map>

#include "kg_top_util.h"

namespace {

constexpr uint32_t kDumpBase = 0x00A00000;
constexpr uint32_t kMeasBase = 0x00B00000;
constexpr unsigned kChannels = 8;
constexpr unsigned kDescriptor = 9;
constexpr uint64_t kStartBlock = 4;
constexpr uint32_t kEpochPeriod = KG_MEAS_PERIOD_MIN;
constexpr double kBandRate = 40.92e6;

double truth_number(const std::string& json_path, const char* key) {
  std::vector<uint8_t> bytes = kgt::read_file(json_path);
  std::string text(bytes.begin(), bytes.end());
  size_t at = text.find(std::string("\"") + key + "\"");
  if (at == std::string::npos) return NAN;
  return std::strtod(text.c_str() + text.find(':', at) + 1, nullptr);
}

// what the host sees of one ring: visible records checked against the expected set, DROPS
// summed over its reads, and the ring's own state as the host set it
struct LiveRing {
  kg::Bench& bench;
  unsigned id;
  uint32_t base;
  unsigned size_log2 = 6;
  uint32_t rd_index = 0;
  uint32_t checked = 0;
  uint64_t drops = 0;
  unsigned stops = 0;
  // expected records by (channel, word 1), and the last word 1 seen per channel
  std::map<std::pair<unsigned, uint32_t>, kgm::Record> expected;
  std::map<unsigned, uint32_t> last;
  unsigned matched = 0;

  LiveRing(kg::Bench& b, unsigned ring, uint32_t addr) : bench(b), id(ring), base(addr) {}
  uint32_t reg(uint32_t offset) const { return KG_RING_BASE(id) + offset; }

  void read_drops() { drops += bench.read(reg(KG_RING_DROPS)); }

  // reads every newly visible record, then consumes some of them
  void poll(bool consume) {
    uint32_t wr_index = bench.read(reg(KG_RING_WR_INDEX));
    bench.checks.expect(wr_index - rd_index <= (1u << size_log2), "ring %u: WR_INDEX %u past RD_INDEX %u + %u", id,
                        wr_index, rd_index, 1u << size_log2);
    for (; checked != wr_index; checked++) {
      kgm::Record seen = kgt::read_record(bench, base + 64ull * (checked & ((1u << size_log2) - 1)));
      unsigned channel = (seen[0] >> 8) & 0x3F;
      auto it = expected.find({channel, seen[1]});
      if (!bench.checks.expect(it != expected.end(), "ring %u record %u: channel %u word 1 %u is no record of the model",
                               id, checked, channel, seen[1]))
        continue;
      char what[48];
      std::snprintf(what, sizeof what, "ring %u record %u", id, checked);
      kgt::expect_record(bench, seen, it->second, 0xFFFF, what);
      auto previous = last.find(channel);
      bench.checks.expect(previous == last.end() || seen[1] > previous->second,
                          "ring %u record %u: channel %u word 1 %u after %u", id, checked, channel, seen[1],
                          previous == last.end() ? 0 : previous->second);
      last[channel] = seen[1];
      expected.erase(it);
      matched++;
    }
    if (consume && wr_index != rd_index) {
      rd_index += static_cast<uint32_t>(bench.random.range(1, static_cast<int>(wr_index - rd_index)));
      kgt::write_ok(bench, reg(KG_RING_RD_INDEX), rd_index, "RD_INDEX");
    }
  }

  // disables the ring, lets the records in flight finish, and sets a new size
  void resize(unsigned log2) {
    kgt::write_ok(bench, reg(KG_RING_CTRL), 0, "ring disable");
    bench.run(600);
    poll(false);
    size_log2 = log2;
    kgt::write_ok(bench, reg(KG_RING_SIZE), log2, "ring SIZE");
    rd_index = checked;
    kgt::write_ok(bench, reg(KG_RING_RD_INDEX), rd_index, "RD_INDEX");
    kgt::write_ok(bench, reg(KG_RING_CTRL), KG_RING_CTRL_ENABLE, "ring enable");
  }
};

}  // namespace

// Eight channels started by host commands on live L1 samples, with periodic epochs at the
// shortest period, fill the dump and measurement rings faster than a four-entry ring is
// consumed. The host lets both rings fill, consumes them with random RD_INDEX steps, meets a
// SLVERR on the dump ring and a DECERR on the measurement ring with several records in flight,
// restarts them, disables the dump ring for a while, and then meets the other error kind on
// each ring. Every visible record must be one the correlator model predicts, in order per
// channel, and every record must be either visible or counted in DROPS.
KG_TEST(host_live) {
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  double prn = truth_number(path + ".json", "prn"), delay = truth_number(path + ".json", "delay_samples");
  double code_rate = truth_number(path + ".json", "code_rate_chips_per_s");
  double doppler = truth_number(path + ".json", "doppler_hz");
  if (!bench.checks.expect(samples.size() >= 200000 && !std::isnan(prn) && !std::isnan(delay) && !std::isnan(code_rate) &&
                               !std::isnan(doppler),
                           "band file '%s' with its truth", path.c_str()))
    return;

  bench.power_on();
  bench.mem.set_latency(2, 30);
  bench.mem.set_backpressure(0.8);
  bench.mem.reorder_ids = true;
  kgt::write_ok(bench, KG_FE_BASE(0) + KG_FE_DC_CTRL, 0, "DC_CTRL");
  kgt::write_ok(bench, KG_IC_BASE(0) + KG_IC_REQ_CTRL, KG_IC_REQ_CTRL_FREEZE | KG_IC_REQ_CTRL_SHIFT(8), "REQ_CTRL");
  kgt::write_ok(bench, KG_IC_BASE(0) + KG_IC_REQ_SCALE, 32, "REQ_SCALE");
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(static_cast<unsigned>(prn));
  kgt::write_descriptor(bench, kDescriptor, desc);
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpBase, 6, true);
  kgt::setup_ring(bench, KG_RING_MEAS, kMeasBase, 6, true);

  // every channel starts at block 4 with the truth's rates, a few chips apart
  std::vector<kgm::ChannelStart> starts;
  uint32_t timeline = bench.read(KG_FE_BASE(0) + KG_FE_TIMELINE) & 0xFF;
  const uint32_t corr = KG_CORR_BASE;
  for (unsigned c = 0; c < kChannels; c++) {
    kgm::ChannelStart start;
    start.channel = c;
    start.block = kStartBlock;
    double chips = std::fmod((static_cast<double>(kStartBlock << 11) - delay) / kBandRate * code_rate + 37.0 * c, 1023.0);
    if (chips < 0) chips += 1023.0;
    start.code_phase = (static_cast<uint64_t>(chips) << 32) |
                       static_cast<uint64_t>(std::floor((chips - std::floor(chips)) * 4294967296.0));
    start.code_rate = static_cast<uint32_t>(std::llround(code_rate / kBandRate * 4294967296.0));
    start.carr_rate = static_cast<uint32_t>(static_cast<int32_t>(std::llround(doppler / kBandRate * 4294967296.0)));
    start.carr_phase = 0x10000000u * c;
    kgt::write_ok(bench, corr + KG_CORR_CMD_CODE_FRAC, static_cast<uint32_t>(start.code_phase), "CMD_CODE_FRAC");
    kgt::write_ok(bench, corr + KG_CORR_CMD_CODE_CHIP, static_cast<uint32_t>(start.code_phase >> 32), "CMD_CODE_CHIP");
    kgt::write_ok(bench, corr + KG_CORR_CMD_CODE_RATE, start.code_rate, "CMD_CODE_RATE");
    kgt::write_ok(bench, corr + KG_CORR_CMD_CARR_PHASE, start.carr_phase, "CMD_CARR_PHASE");
    kgt::write_ok(bench, corr + KG_CORR_CMD_CARR_RATE, start.carr_rate, "CMD_CARR_RATE");
    kgt::write_ok(bench, corr + KG_CORR_CMD_AIDING, 0, "CMD_AIDING");
    kgt::write_ok(bench, corr + KG_CORR_CMD_BLOCK_LO, static_cast<uint32_t>(kStartBlock), "CMD_BLOCK_LO");
    kgt::write_ok(bench, corr + KG_CORR_CMD_BLOCK_HI, 0, "CMD_BLOCK_HI");
    kgt::write_ok(bench, corr + KG_CORR_CMD_CONFIG, kDescriptor | (start.early << 16) | (start.very_early << 24),
                  "CMD_CONFIG");
    kgt::write_ok(bench, corr + KG_CORR_CMD_TIMELINE, timeline, "CMD_TIMELINE");
    kgt::write_ok(bench, corr + KG_CORR_CMD, c | (KG_CORR_OP_START << 8), "CMD start");
    starts.push_back(start);
  }
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_PERIOD, kEpochPeriod, "PERIOD");
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_CTRL, KG_MEAS_CTRL_PERIODIC, "CTRL");
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);

  // the records the model predicts for the whole file
  LiveRing dumps(bench, KG_RING_DUMP, kDumpBase), meas(bench, KG_RING_MEAS, kMeasBase);
  uint64_t complete_end = (samples.size() >> 11) << 11;
  uint32_t epochs_expected = static_cast<uint32_t>((complete_end - 1) / kEpochPeriod);
  const unsigned lock = KG_LOCK_FLL | KG_LOCK_SLIP | KG_LOCK_TRACKING;
  for (const kgm::ChannelStart& start : starts) {
    kgm::ChannelModel model(start, kgm::code_chips(desc, {}));
    for (const kgm::Record& record : model.dumps(samples, complete_end)) dumps.expected[{start.channel, record[1]}] = record;
    for (uint32_t e = 1; e <= epochs_expected; e++)
      meas.expected[{start.channel, e}] = model.latch(static_cast<uint64_t>(kEpochPeriod) * e, e, false, 0, lock);
  }
  size_t dumps_total = dumps.expected.size(), meas_total = meas.expected.size();

  bench.fe_start(0, samples, false);
  auto delivered = [&] { return bench.fe[0].delivered; };
  auto run_to = [&](uint64_t sample, bool consume) {
    while (delivered() < sample && !bench.simulation_error() && bench.checks.failed < 40) {
      dumps.poll(consume);
      meas.poll(consume);
      bench.run(bench.random.range(50, 400));
    }
  };

  // every channel's first dump visible, then four-entry rings left to fill
  run_to(60000, true);
  dumps.resize(2);
  meas.resize(2);
  run_to(110000, false);
  uint32_t irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect((irq & KG_IRQ_DUMP_DROP) && (irq & KG_IRQ_MEAS_DROP), "DUMP_DROP and MEAS_DROP with full rings: 0x%08x",
                      irq);
  for (LiveRing* ring : {&dumps, &meas}) {
    uint32_t status = bench.read(ring->reg(KG_RING_STATUS));
    bench.checks.expect(status == KG_RING_STATUS_FULL, "ring %u STATUS 0x%08x, expected FULL", ring->id, status);
    uint64_t before = ring->drops;
    ring->read_drops();
    bench.checks.expect(ring->drops > before, "ring %u counted drops while full", ring->id);
  }
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);

  // consumed with random steps, so both rings wrap
  run_to(140000, true);

  // An error round arms one error response on each ring with several records in flight. A
  // ring that stops must show its error in STATUS and IRQ_STATUS, keep WR_INDEX while it
  // counts what arrives in DROPS for at least stopped_samples, and after a restart write its
  // next record at the failed record's entry for at least restart_samples.
  auto error_round = [&](uint8_t dump_error, uint8_t meas_error, uint64_t stopped_samples, uint64_t restart_samples) {
    enum Phase { kArmed, kStopped, kRestarted, kDone };
    struct RoundState {
      Phase phase = kArmed;
      uint8_t error = 0;
      uint32_t error_bit = 0;
      uint32_t failed_index = 0;
      uint64_t since = 0;
      uint64_t drops_before = 0;
      size_t writes_before = 0;
    };
    RoundState state[3];
    state[KG_RING_DUMP].error = dump_error;
    state[KG_RING_DUMP].error_bit = KG_IRQ_DUMP_RING_ERR;
    state[KG_RING_MEAS].error = meas_error;
    state[KG_RING_MEAS].error_bit = KG_IRQ_MEAS_RING_ERR;
    bench.write(KG_IRQ_STATUS, KG_IRQ_DUMP_RING_ERR | KG_IRQ_MEAS_RING_ERR);
    bench.mem.set_latency(40, 120);
    for (LiveRing* ring : {&dumps, &meas})
      bench.mem.faults.push_back(
          {ring->base, ring->base + (64u << ring->size_log2), state[ring->id].error, true, false, 1});

    uint64_t limit = bench.cycle() + 2000000;
    auto done = [&] { return state[KG_RING_DUMP].phase == kDone && state[KG_RING_MEAS].phase == kDone; };
    while (!done() && bench.cycle() < limit && bench.checks.failed < 40 && !bench.simulation_error()) {
      for (LiveRing* ring : {&dumps, &meas}) {
        RoundState& ours = state[ring->id];
        if (ours.phase == kArmed) {
          ring->poll(true);
          uint32_t status = bench.read(ring->reg(KG_RING_STATUS));
          if (!(status & KG_RING_STATUS_STOPPED)) continue;
          ring->stops++;
          bench.checks.expect(KG_RING_STATUS_RESP(status) == ours.error, "ring %u STATUS 0x%08x, error %u expected",
                              ring->id, status, ours.error);
          uint32_t irq_status = bench.read(KG_IRQ_STATUS);
          bench.checks.expect(irq_status & ours.error_bit, "ring %u error bit in IRQ_STATUS 0x%08x", ring->id,
                              irq_status);
          ring->poll(false);
          ours.failed_index = bench.read(ring->reg(KG_RING_WR_INDEX));
          ring->read_drops();
          ours.drops_before = ring->drops;
          ours.since = delivered();
          ours.phase = kStopped;
          if (state[KG_RING_DUMP].phase != kArmed && state[KG_RING_MEAS].phase != kArmed) bench.mem.set_latency(2, 30);
        } else if (ours.phase == kStopped) {
          // a stopped ring takes nothing and counts what arrives
          ring->poll(false);
          if (delivered() < ours.since + stopped_samples) continue;
          ring->read_drops();
          if (ring->drops == ours.drops_before) continue;
          kgt::expect_read(bench, ring->reg(KG_RING_WR_INDEX), ours.failed_index, "a stopped ring's WR_INDEX");
          kgt::write_ok(bench, ring->reg(KG_RING_CTRL), KG_RING_CTRL_ENABLE | KG_RING_CTRL_RESTART, "restart");
          ours.writes_before = bench.mem.writes.size();
          ours.since = delivered();
          ours.phase = kRestarted;
        } else if (ours.phase == kRestarted) {
          // after the restart the next record goes to the failed record's entry
          ring->poll(true);
          const kg::WriteRecord* next = nullptr;
          for (size_t i = ours.writes_before; i < bench.mem.writes.size() && !next; i++)
            if (bench.mem.writes[i].id == ring->id) next = &bench.mem.writes[i];
          if (!next || delivered() < ours.since + restart_samples) continue;
          uint64_t entry = ring->base + 64ull * (ours.failed_index & ((1u << ring->size_log2) - 1));
          bench.checks.expect(next->addr == entry, "ring %u: first record after the restart at 0x%llx, expected 0x%llx",
                              ring->id, static_cast<unsigned long long>(next->addr),
                              static_cast<unsigned long long>(entry));
          uint32_t status = bench.read(ring->reg(KG_RING_STATUS));
          bench.checks.expect(!(status & KG_RING_STATUS_STOPPED), "ring %u STATUS 0x%08x after the restart", ring->id,
                              status);
          ours.phase = kDone;
        }
      }
      bench.run(bench.random.range(20, 200));
    }
    bench.mem.set_latency(2, 30);
    for (LiveRing* ring : {&dumps, &meas})
      bench.checks.expect(state[ring->id].phase == kDone,
                          "ring %u: error %u round ended in phase %d (0 armed, 1 stopped, 2 restarted) at sample %llu",
                          ring->id, state[ring->id].error, state[ring->id].phase,
                          static_cast<unsigned long long>(delivered()));
    std::printf("host_live: error round (dump %u, measurement %u) ended at sample %llu\n", dump_error, meas_error,
                static_cast<unsigned long long>(delivered()));
  };

  // SLVERR on the dump ring and DECERR on the measurement ring, four-entry rings
  error_round(kg::RESP_SLVERR, kg::RESP_DECERR, 25000, 20000);

  // a disabled dump ring drops
  kgt::write_ok(bench, dumps.reg(KG_RING_CTRL), 0, "dump ring disable");
  bench.write(KG_IRQ_STATUS, KG_IRQ_DUMP_DROP);
  run_to(delivered() + 30000, true);
  irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect(irq & KG_IRQ_DUMP_DROP, "DUMP_DROP with the dump ring disabled: 0x%08x", irq);
  dumps.resize(6);
  meas.resize(6);

  // the kinds swapped on 64-entry rings; the dump ring stops on the first dump of a channel
  // cluster, and the next one arrives within 3,000 samples
  error_round(kg::RESP_DECERR, kg::RESP_SLVERR, 3000, 0);

  // the rest of the file, then every record is visible or dropped
  run_to(samples.size(), true);
  bench.run(40000);
  bench.checks.expect(delivered() == samples.size(), "band 0 took %llu of %zu samples",
                      static_cast<unsigned long long>(delivered()), samples.size());
  for (LiveRing* ring : {&dumps, &meas}) {
    ring->poll(true);
    ring->read_drops();
    size_t total = ring->id == KG_RING_DUMP ? dumps_total : meas_total;
    bench.checks.expect(ring->matched + ring->drops == total,
                        "ring %u: %u records visible and %llu dropped, the model made %zu", ring->id, ring->matched,
                        static_cast<unsigned long long>(ring->drops), total);
    bench.checks.expect(ring->stops == 2, "ring %u stopped %u times, expected 2", ring->id, ring->stops);
  }
  kgt::expect_read(bench, KG_MEAS_BASE + KG_MEAS_EPOCH_COUNT, epochs_expected, "EPOCH_COUNT");
  std::printf("host_live: dumps %u visible and %llu dropped of %zu, measurement records %u visible and %llu dropped of %zu\n",
              dumps.matched, static_cast<unsigned long long>(dumps.drops), dumps_total, meas.matched,
              static_cast<unsigned long long>(meas.drops), meas_total);
}
