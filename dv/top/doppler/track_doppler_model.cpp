#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "track_doppler.h"

using namespace kgdop;

namespace {

std::vector<uint8_t> read_bytes(const std::string& path) {
  std::vector<uint8_t> bytes;
  FILE* file = std::fopen(path.c_str(), "rb");
  if (!file) return bytes;
  std::vector<uint8_t> chunk(1 << 20);
  size_t got;
  while ((got = std::fread(chunk.data(), 1, chunk.size(), file)) > 0) bytes.insert(bytes.end(), chunk.begin(), chunk.begin() + got);
  std::fclose(file);
  return bytes;
}

// the last whole C/N0 window of a channel: the integer moments of trk.rst step 13 and the
// same moments of the prompt in double precision
void print_window(const char* name, unsigned channel, const std::vector<kgm::Record>& dumps, unsigned log2_window) {
  size_t length = size_t{1} << log2_window;
  if (dumps.size() < length) return;
  size_t first = (dumps.size() / length - 1) * length;
  uint64_t m2_sum = 0, m4_sum = 0;
  unsigned s_ref = 0;
  double power = 0, power_square = 0;
  for (size_t i = first; i < first + length; i++) {
    const kgm::Record& dump = dumps[i];
    uint32_t o = 0;
    for (int w = 6; w <= 11; w++) {
      int32_t v = static_cast<int32_t>(dump[w]);
      o |= static_cast<uint32_t>(v ^ (v >> 31));
    }
    int p = -1;
    for (uint32_t x = o; x; x >>= 1) p++;
    unsigned s = static_cast<unsigned>(std::max(0, p - 20));
    if (i == first) s_ref = s;
    int64_t ip = static_cast<int32_t>(dump[8]) >> s, qp = static_cast<int32_t>(dump[9]) >> s;
    uint64_t magnitude = static_cast<uint64_t>(kgm::cordic_vector(ip, qp).x);
    uint64_t a = s >= s_ref ? (magnitude << (s - s_ref)) >> 7 : (magnitude >> (s_ref - s)) >> 7;
    a = std::min<uint64_t>(a, 65535);
    m2_sum += a * a;
    m4_sum += ((a * a) >> 16) * ((a * a) >> 16);
    double square = std::pow(static_cast<int32_t>(dump[8]), 2.0) + std::pow(static_cast<int32_t>(dump[9]), 2.0);
    power += square / length;
    power_square += square * square / length;
  }
  int64_t m2 = static_cast<int64_t>(m2_sum >> (log2_window + 16)), m4 = static_cast<int64_t>(m4_sum >> log2_window);
  double carrier = std::sqrt(std::max(0.0, 2.0 * power * power - power_square));
  double exact = 10.0 * std::log10(carrier / (power - carrier) / kDumpTime);
  std::printf("%s: ch %u window of dumps %zu to %zu: m2 %lld m4 %lld z %lld, prompt %.0f RMS, moments in double "
              "precision %.2f dB-Hz\n",
              name, channel, first + 1, first + length, static_cast<long long>(m2), static_cast<long long>(m4),
              static_cast<long long>(2 * m2 * m2 - m4), std::sqrt(power), exact);
}

}  // namespace

// The channels of the directed Doppler test through the model alone: the front end and the
// requantizer as the top-level test sets them, one correlator lane per channel and the
// tracking arithmetic of trk.rst, each update applied at the epoch after its dump, and the
// same measurement records and judgement as the top-level test.
int main(int argc, char** argv) {
  std::string band;
  unsigned log2_window = 7;
  bool short_run = false;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--short")) short_run = true;
    if (i + 1 == argc) break;
    if (!std::strcmp(argv[i], "--band")) band = argv[i + 1];
    if (!std::strcmp(argv[i], "--cn0-log2")) log2_window = static_cast<unsigned>(std::atoi(argv[i + 1]));
  }
  const char* name = "track_doppler_model";
  std::vector<uint8_t> samples = read_bytes(band);
  std::vector<Satellite> sats = read_sats(band + ".sats");
  uint32_t last_epoch = static_cast<uint32_t>(samples.size() / kEpochPeriod);
  if (sats.empty() || last_epoch <= kFirstCountedEpoch + 10) {
    std::printf("%s: band file '%s' with %zu satellites and %zu samples is not usable\n", name, band.c_str(),
                sats.size(), samples.size());
    std::printf("%s: 0 passed, 1 failed\n", name);
    return 1;
  }

  kgm::BandStream stream = ring_stream(samples);
  uint64_t complete_end = (static_cast<uint64_t>(samples.size()) >> 11) << 11;
  size_t changed = 0;
  for (size_t n = 0; n < samples.size(); n++) changed += stream.codes[n] != samples[n] ? 1 : 0;
  std::printf("%s: %zu samples, %zu ring codes differ from the port's\n", name, samples.size(), changed);

  kgm::TrkSettings settings = trk_settings(log2_window);
  std::printf("%s: K1 0x%08x K2 0x%08x K3 0x%08x KD1 0x%08x, C/N0 window 2^%u dumps\n", name, settings.coef[0],
              settings.coef[1], settings.coef[2], settings.coef[5], log2_window);
  std::vector<uint64_t> epochs;
  for (uint64_t e = 1; e <= last_epoch; e++) epochs.push_back(e * kEpochPeriod);

  int passed = 0, failed = 0;
  for (size_t c = 0; c < sats.size(); c++) {
    kgm::LaneStart start = start_from_truth(sats[c], static_cast<unsigned>(c));
    kgm::TrkConfig config;
    config.code_rate = start.code_rate;
    config.carr_rate = start.carr_rate;
    config.aiding = aiding_ratio();
    kgm::TrackingChannel tracking(settings, config);
    kgm::TrackingLog log;
    kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(sats[c].prn);
    kgm::LaneRun run = kgm::lane_run(start, desc, {}, stream.codes, stream.flags, complete_end, epochs,
                                     kgm::tracking_handler(tracking, log));
    std::map<uint32_t, kgm::Record> records;
    for (const kgm::Latch& latch : run.latches) {
      uint32_t epoch = static_cast<uint32_t>(latch.sample / kEpochPeriod);
      unsigned cn0 = latch.dumps_before ? log.cn0_after[latch.dumps_before - 1] : 0;
      unsigned lock = latch.dumps_before ? log.lock_after[latch.dumps_before - 1]
                                         : (KG_LOCK_FLL | KG_LOCK_SLIP | KG_LOCK_TRACKING);
      records[epoch] = kgm::measurement(start, latch, epoch, false, cn0, lock);
    }
    ChannelResult result = judge_channel(name, static_cast<unsigned>(c), sats[c], start, records, last_epoch, short_run);
    print_window(name, static_cast<unsigned>(c), run.dumps, log2_window);
    for (const std::string& failure : result.failures) std::printf("FAIL: %s\n", failure.c_str());
    failed += static_cast<int>(result.failures.size());
    passed += (short_run ? 2 : 4) - static_cast<int>(result.failures.size());
  }
  std::printf("%s: %d passed, %d failed\n", name, passed, failed);
  return failed ? 1 : 0;
}
