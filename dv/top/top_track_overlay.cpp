#include <cmath>
#include <cstdio>
#include <string>

#include "top_track_util.h"

using namespace kgtrack;

namespace {

constexpr uint32_t kDumpRing = 0x00600000;
constexpr unsigned kRingLog2 = 5;
constexpr unsigned kChannel = 9;
constexpr unsigned kDescriptor = 12;
constexpr uint64_t kStartBlock = 4;
constexpr unsigned kDumps = 6;

}  // namespace

// An L5 channel (L1 on the small build) started in the middle of an overlay: the band file
// holds one satellite at 50 dB-Hz whose code periods carry a 10-bit overlay, and the start
// block lies in the period with overlay index 6. The channel is started by the host with the
// truth's code phase, overlay phase, carrier phase and rates and a descriptor with the same
// overlay. When the replica's overlay follows the signal's, the prompt of every dump, the
// first one and those across the overlay's wrap, is positive in I and well above Q.
KG_TEST(track_overlay) {
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  std::vector<Satellite> sats = read_truth(path + ".json");
  std::vector<uint8_t> text_bytes = kgt::read_file(path + ".json");
  std::string text(text_bytes.begin(), text_bytes.end());
  double bits = json_number(text, "overlay_bits"), length = json_number(text, "overlay_length");
  if (!bench.checks.expect(samples.size() >= 240000 && sats.size() == 1 && !std::isnan(bits) && !std::isnan(length),
                           "band file '%s' with one satellite and its overlay", path.c_str()))
    return;
  const Satellite& sat = sats[0];
  const unsigned band = kg::kBands == 2 ? 1 : 0;

  bench.power_on();
  if (band == 1) bench.fe_reset(0, true);
  bench.mem.set_latency(1, 8);
  raw_ring_codes(bench, band);
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kRingLog2, true);

  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(sat.prn);
  desc.word[6] = (static_cast<uint32_t>(bits) & 0xFFFFF) | (static_cast<uint32_t>(length) << 20);
  kgt::write_descriptor(bench, kDescriptor, desc);
  kgm::ChannelStart start = start_from_truth(sat, kChannel, kStartBlock);
  start.band = band;
  double start_chips = (static_cast<double>(kStartBlock << 11) - sat.delay) / kBandRate * sat.code_rate;
  unsigned start_index = static_cast<unsigned>(std::floor(start_chips / 1023.0)) % static_cast<unsigned>(length);
  uint32_t timeline = bench.read(KG_FE_BASE(band) + KG_FE_TIMELINE) & 0xFF;
  uint8_t resp = host_command(bench, start, KG_CORR_OP_START, kDescriptor, 0, timeline, start_index);
  bench.checks.expect(resp == kg::RESP_OKAY, "start answered %u", resp);
  bench.fe_start(band, samples, false);
  bench.run_until([&] { return ring_index(bench, KG_RING_DUMP) >= kDumps; }, 16 * samples.size(), "six dumps");

  std::vector<kgm::Record> dumps = ring_records(bench, kDumpRing, kRingLog2, ring_index(bench, KG_RING_DUMP));
  std::string seen, expected;
  for (size_t i = 0; i < dumps.size() && i < kDumps; i++) {
    int32_t prompt_i = static_cast<int32_t>(dumps[i][8]), prompt_q = static_cast<int32_t>(dumps[i][9]);
    unsigned index = (start_index + i) % static_cast<unsigned>(length);
    seen += prompt_i > 0 ? '+' : '-';
    expected += '+';
    bench.checks.expect(prompt_i > 0 && std::fabs(static_cast<double>(prompt_i)) > 4.0 * std::fabs(prompt_q),
                        "dump %zu (code period with overlay index %u, bit %u): prompt I %d, Q %d", i, index,
                        (static_cast<unsigned>(bits) >> index) & 1, prompt_i, prompt_q);
  }
  std::printf("track_overlay: band %u, start in the period with overlay index %u, prompt signs %s, expected %s\n", band,
              start_index, seen.c_str(), expected.c_str());
  bench.checks.expect(start_index == 6, "the start lies in the period with overlay index 6 (%u)", start_index);
  bench.checks.expect(dumps.size() >= kDumps, "%zu dumps", dumps.size());
}
