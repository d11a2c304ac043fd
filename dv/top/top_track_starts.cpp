#include <cmath>
#include <cstdio>

#include "top_track_util.h"

using namespace kgtrack;

namespace {

constexpr uint32_t kDumpRing = 0x00600000;
constexpr unsigned kDumpRingLog2 = 9;
constexpr uint64_t kStartBlock = 8;
constexpr unsigned kLongPeriod = 10230;

// a 10,230-chip LFSR pair with a short-cycled G1, as the L5 codes are built
kgm::CodeDescriptor long_code(unsigned g2_state) {
  kgm::CodeDescriptor desc;
  desc.word[0] = (12u << 4) | (12u << 8) | (kLongPeriod << 16);
  desc.word[1] = 0x1B00u | (8190u << 16);
  desc.word[2] = 0x18EDu;
  desc.word[3] = 0x1FFFu | ((g2_state & 0x1FFFu) << 16);
  desc.word[4] = 0x1000u | (0x1000u << 16);
  return desc;
}

}  // namespace

// Every channel of the build is started by the host for the same block, with start chips in
// the last 32 chips of the code period: on the large build 32 C/A channels on L1 and 32
// channels of a 10,230-chip code on L5, on the small build 8 of each on L1. The rate check of
// the requirements serves 64 channels, so every block is served with its samples: no dump
// carries the deadline bit, CNT_DEADLINE stays zero, and every dump of every channel matches
// the correlator model word by word, the first dump included.
KG_TEST(track_starts) {
  const kgm::Build build = kgt::build();
  std::vector<std::vector<uint8_t>> samples(kg::kBands);
  for (int band = 0; band < kg::kBands; band++) {
    std::string path = kgt::option(band == 0 ? "--band" : "--band5");
    samples[band] = kgt::read_file(path);
    if (!bench.checks.expect(samples[band].size() >= 100000, "band %d file '%s'", band, path.c_str())) return;
  }

  bench.power_on();
  bench.mem.set_latency(1, 8);
  for (int band = 0; band < kg::kBands; band++) raw_ring_codes(bench, static_cast<unsigned>(band));
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kDumpRingLog2, true);

  // half of the channels on each band of the large build; on the small build the second half
  // runs the long code on L1
  std::vector<kgm::ChannelStart> starts;
  std::vector<kgm::CodeDescriptor> descs;
  std::vector<uint32_t> timeline(kg::kBands);
  for (int band = 0; band < kg::kBands; band++) timeline[band] = bench.read(KG_FE_BASE(band) + KG_FE_TIMELINE) & 0xFF;
  const unsigned half = build.channels / 2;
  for (unsigned c = 0; c < build.channels; c++) {
    bool long_period = c >= half;
    kgm::ChannelStart start;
    start.channel = c;
    start.band = long_period && kg::kBands == 2 ? 1 : 0;
    start.block = kStartBlock;
    double doppler = -4000.0 + 125.0 * c + 0.37;
    double carrier_hz = start.band ? kL5Hz : kL1Hz;
    kgm::CodeDescriptor desc = long_period ? long_code(0x0155u + 97u * c) : kgm::CodeDescriptor::ca(c % 32 + 1);
    unsigned period = long_period ? kLongPeriod : 1023;
    double chip_rate = (long_period ? 10.23e6 : 1.023e6) * (1.0 + doppler / carrier_hz);
    start.period = period;
    start.code_phase = phase_word(period - 1 - (c % 32) + 0.25 + 0.0123 * c);
    start.code_rate = rate_word(chip_rate);
    start.carr_rate = rate_word(doppler);
    start.carr_phase = 0x9E3779B9u * (c + 1);
    kgt::write_descriptor(bench, c, desc);
    starts.push_back(start);
    descs.push_back(desc);
  }
  for (const kgm::ChannelStart& start : starts) {
    uint8_t resp = host_command(bench, start, KG_CORR_OP_START, start.channel, 0, timeline[start.band]);
    bench.checks.expect(resp == kg::RESP_OKAY, "start of channel %u answered %u", start.channel, resp);
  }
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);

  for (int band = 0; band < kg::kBands; band++) bench.fe_start(band, samples[band], false);
  bench.run_until(
      [&] {
        for (int band = 0; band < kg::kBands; band++)
          if (bench.fe[band].delivered < samples[band].size()) return false;
        return true;
      },
      16 * samples[0].size(), "the band files");
  bench.run(40000);

  // every dump of every channel against the model, in order
  uint32_t dumps = ring_index(bench, KG_RING_DUMP);
  bench.checks.expect(dumps < (1u << kDumpRingLog2), "%u dumps fit the ring", dumps);
  std::vector<kgm::Record> seen = ring_records(bench, kDumpRing, kDumpRingLog2, dumps);
  std::vector<std::vector<kgm::Record>> by_channel(build.channels);
  unsigned marked = 0;
  for (const kgm::Record& dump : seen) {
    if (dump[0] & (1u << 28)) marked++;
    if (record_channel(dump) < build.channels) by_channel[record_channel(dump)].push_back(dump);
  }
  bench.checks.expect(marked == 0, "%u dumps carry the deadline bit", marked);
  unsigned first_dumps_checked = 0;
  for (unsigned c = 0; c < build.channels; c++) {
    const kgm::ChannelStart& start = starts[c];
    uint64_t delivered = bench.fe[start.band].delivered;
    uint64_t complete_end = (delivered >> 11) << 11;
    kgm::ChannelModel model(start, kgm::code_chips(descs[c], {}));
    std::vector<kgm::Record> expected = model.dumps(samples[start.band], complete_end);
    const std::vector<kgm::Record>& got = by_channel[c];
    bench.checks.expect(got.size() == expected.size() && expected.size() >= 2,
                        "channel %u: %zu dumps, model %zu", c, got.size(), expected.size());
    for (size_t i = 0; i < got.size() && i < expected.size(); i++) {
      char what[64];
      std::snprintf(what, sizeof what, "channel %u dump %zu against the model", c, i);
      kgt::expect_record(bench, got[i], expected[i], 0xFFFF, what);
      if (i == 0 && got[i] == expected[i]) first_dumps_checked++;
    }
    uint32_t status = bench.read(KG_CORR_BASE + KG_CORR_CHAN_STATUS(c));
    bench.checks.expect((status & 0x1F03) == (KG_CORR_ST_SCHEDULED | KG_CORR_ST_RUNNING) &&
                            ((status >> 16) & 0xFF) == 1 && ((status >> 24) & 3) == start.band,
                        "channel %u CHAN_STATUS 0x%08x: scheduled, running, generation 1, band %u, no sticky bit", c,
                        status, start.band);
  }
  unsigned channels_marked = 0;
  for (unsigned c = 0; c < build.channels; c++) {
    unsigned count = 0;
    for (const kgm::Record& dump : by_channel[c]) count += (dump[0] >> 28) & 1;
    if (count) channels_marked++;
  }
  std::printf("track_starts: %u channels, %u dumps, %u first dumps equal to the model, %u dumps in %u channels with the "
              "deadline bit, CNT_DEADLINE %u\n",
              build.channels, dumps, first_dumps_checked, marked, channels_marked,
              bench.read(KG_CORR_BASE + KG_CORR_CNT_DEADLINE));
  kgt::expect_read(bench, KG_CORR_BASE + KG_CORR_CNT_DEADLINE, 0, "CNT_DEADLINE");
  kgt::expect_read(bench, KG_CORR_BASE + KG_CORR_CNT_MISSED, 0, "CNT_MISSED");
  kgt::expect_read(bench, KG_CORR_BASE + KG_CORR_CNT_LATE, 0, "CNT_LATE");
  kgt::expect_read(bench, KG_CORR_BASE + KG_CORR_CNT_OVERRUN, 0, "CNT_OVERRUN");
  kgt::expect_read(bench, KG_RING_BASE(KG_RING_DUMP) + KG_RING_DROPS, 0, "dump ring DROPS");
  uint32_t irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect(!(irq & (KG_IRQ_CORR(KG_CORR_EVT_DEADLINE) | KG_IRQ_CORR(KG_CORR_EVT_MISSED_CMD))),
                      "IRQ_STATUS 0x%08x has a correlator deadline or missed-command event", irq);
}
