#include <cstdio>

#include "top_track_util.h"

using namespace kgtrack;

namespace {

constexpr unsigned kAhead = 50;
constexpr uint32_t kStatusState = KG_CORR_ST_SCHEDULED | KG_CORR_ST_RUNNING | KG_CORR_ST_CMD_PENDING;

uint32_t channel_status(kg::Bench& bench, unsigned channel) {
  return bench.read(KG_CORR_BASE + KG_CORR_CHAN_STATUS(channel));
}

uint64_t band_block(kg::Bench& bench, unsigned band) { return bench.read(KG_CORR_BASE + KG_CORR_BAND_BLOCK(band)); }

kgm::ChannelStart c_a_start(unsigned channel, unsigned band, uint64_t block) {
  kgm::ChannelStart start;
  start.channel = channel;
  start.band = band;
  start.block = block;
  start.period = 1023;
  start.code_phase = phase_word(17.25 + channel);
  start.code_rate = rate_word(1.023e6);
  start.carr_rate = rate_word(1200.0 + 100.0 * channel);
  start.carr_phase = 0x9E3779B9u * (channel + 1);
  return start;
}

// Two channels of the band start for the block being written, so that they run from its end.
void start_running(kg::Bench& bench, unsigned band, unsigned first_channel) {
  uint32_t timeline = bench.read(KG_FE_BASE(band) + KG_FE_TIMELINE) & 0xFF;
  uint64_t now = band_block(bench, band);
  for (unsigned channel : {first_channel, first_channel + 1}) {
    kgm::ChannelStart start = c_a_start(channel, band, now);
    uint8_t resp = host_command(bench, start, KG_CORR_OP_START, 0, 0, timeline);
    bench.checks.expect(resp == kg::RESP_OKAY, "band %u: start of channel %u answered %u", band, channel, resp);
  }
}

// One band: its two running channels and one channel that is not scheduled each get a
// command for a block about 50 blocks ahead, a reconfigure and a stop for the running ones
// and a start for the idle one, and the band's front-end reset is pulsed for one to four
// sample clocks. Every pending command of the band is cleared as missed: each channel has
// MISSED set and its slot cleared, CNT_MISSED counts three and IRQ_STATUS has MISSED_CMD. The
// running channels also stop with BAND_RESET and SLIP and a new generation.
void band_case(kg::Bench& bench, unsigned band, unsigned first_channel) {
  const unsigned reconfigured = first_channel, stopped = first_channel + 1, started = first_channel + 2;
  uint32_t timeline = bench.read(KG_FE_BASE(band) + KG_FE_TIMELINE) & 0xFF;

  // the three commands pending for a block 50 ahead
  uint64_t target = band_block(bench, band) + kAhead;
  struct Pending {
    unsigned channel;
    unsigned operation;
    uint32_t state;
    const char* name;
  };
  const Pending pending[] = {
      {started, KG_CORR_OP_START, KG_CORR_ST_SCHEDULED | KG_CORR_ST_CMD_PENDING, "start"},
      {reconfigured, KG_CORR_OP_RECONFIG, kStatusState, "reconfigure"},
      {stopped, KG_CORR_OP_STOP, kStatusState, "stop"},
  };
  uint32_t generation[3];
  for (unsigned i = 0; i < 3; i++) {
    kgm::ChannelStart command = c_a_start(pending[i].channel, band, target);
    if (pending[i].operation == KG_CORR_OP_RECONFIG) command.carr_rate += 4096;
    uint8_t resp = host_command(bench, command, pending[i].operation, 0, 0, timeline);
    bench.checks.expect(resp == kg::RESP_OKAY, "band %u: %s of channel %u for block %llu answered %u", band,
                        pending[i].name, pending[i].channel, static_cast<unsigned long long>(target), resp);
    uint32_t status = channel_status(bench, pending[i].channel);
    generation[i] = (status >> 16) & 0xFF;
    bench.checks.expect((status & 0x1F07) == pending[i].state && ((status >> 24) & 3) == band,
                        "band %u: channel %u with a %s pending: CHAN_STATUS 0x%08x, expected state 0x%x on band %u",
                        band, pending[i].channel, pending[i].name, status, pending[i].state, band);
  }

  uint32_t missed_before = bench.read(KG_CORR_BASE + KG_CORR_CNT_MISSED);
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);
  int clocks = bench.random.range(1, 4);
  bench.fe_reset(static_cast<int>(band), true);
  bench.run_fe(static_cast<int>(band), static_cast<uint64_t>(clocks));
  bench.fe_reset(static_cast<int>(band), false);
  bench.run(200);

  for (unsigned i = 0; i < 3; i++) {
    uint32_t status = channel_status(bench, pending[i].channel);
    bool running = pending[i].operation != KG_CORR_OP_START;
    uint32_t expected = KG_CORR_ST_MISSED;
    uint32_t mask = KG_CORR_ST_MISSED | kStatusState;
    if (running) {
      expected |= KG_CORR_ST_BAND_RESET | KG_CORR_ST_SLIP | (((generation[i] + 1) & 0xFF) << 16);
      mask |= KG_CORR_ST_BAND_RESET | KG_CORR_ST_SLIP | 0x00FF0000;
    }
    bool ok = (status & mask) == expected;
    if (!ok) std::printf("resets_missed failed: band %u %s\n", band, pending[i].name);
    bench.checks.expect(ok,
                        "band %u reset for %d sample clocks with a %s pending for channel %u: CHAN_STATUS 0x%08x, "
                        "expected 0x%08x under 0x%08x",
                        band, clocks, pending[i].name, pending[i].channel, status, expected, mask);
  }
  uint32_t missed = bench.read(KG_CORR_BASE + KG_CORR_CNT_MISSED);
  bench.checks.expect(missed == missed_before + 3, "band %u: CNT_MISSED %u after the reset, expected %u", band, missed,
                      missed_before + 3);
  uint32_t irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect((irq & KG_IRQ_CORR(KG_CORR_EVT_MISSED_CMD)) && (irq & KG_IRQ_CORR(KG_CORR_EVT_BAND_BROKEN)),
                      "band %u: IRQ_STATUS 0x%08x after the reset, MISSED_CMD and BAND_BROKEN expected", band, irq);
  std::printf("resets_missed: band %u reset for %d sample clocks, commands for block %llu, CNT_MISSED %u to %u\n", band,
              clocks, static_cast<unsigned long long>(target), missed_before, missed);
}

}  // namespace

KG_TEST(resets_missed) {
  bench.power_on();
  std::vector<uint8_t> samples(50000);
  for (uint8_t& s : samples) {
    unsigned i = static_cast<unsigned>(bench.random.range(-7, 6)) & 0xF;
    unsigned q = static_cast<unsigned>(bench.random.range(-7, 6)) & 0xF;
    s = static_cast<uint8_t>(i | (q << 4));
  }
  kgt::write_descriptor(bench, 0, kgm::CodeDescriptor::ca(1));
  for (int band = 0; band < kg::kBands; band++) bench.fe_start(band, samples);
  for (int band = 0; band < kg::kBands; band++) start_running(bench, static_cast<unsigned>(band), 3 * band + 1);
  bench.run_until(
      [&] {
        for (unsigned channel = 1; channel < 3 * kg::kBands + 1; channel++)
          if (channel % 3 != 0 && !(channel_status(bench, channel) & KG_CORR_ST_RUNNING)) return false;
        return true;
      },
      3 * 22528, "the running channels");
  for (int band = 0; band < kg::kBands; band++) band_case(bench, static_cast<unsigned>(band), 3 * band + 1);
}
