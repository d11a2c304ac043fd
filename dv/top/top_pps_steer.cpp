#include <cmath>
#include <cstdio>
#include <deque>
#include <map>

#include "top_track_util.h"

using namespace kgtrack;

namespace {

constexpr uint32_t kMeasRing = 0x00700000;
constexpr unsigned kRingLog2 = 6;
constexpr unsigned kChannel = 0;
constexpr unsigned kDescriptor = 0;
constexpr uint64_t kStartBlock = 2;
constexpr unsigned kPolled = 1024;

// the first pulse at an arbitrary time, one nominal code period apart
constexpr uint64_t kStartInt = 15000;
constexpr uint32_t kStartFrac = 0x5EB851EBu;
constexpr uint32_t kNominalPeriod = 40920;
constexpr uint32_t kWidth = 1000;

// pulse 0 is placed blind and each later one is steered, so pulses 1 to 10 are judged
constexpr unsigned kSteered = 10;
constexpr double kToleranceSamples = 2.0;
constexpr double kBlindOffset = 100.0;
constexpr uint64_t kCodeLength = 1023;

using Wide = __int128;

// samples from a time to the nearest code epoch of the truth, signed
double truth_offset(const Satellite& sat, double time) {
  double chips = sat.chips_at(time);
  if (chips >= 511.5) chips -= 1023.0;
  return -chips * kBandRate / sat.code_rate;
}

double wide_samples(Wide value) { return static_cast<double>(value) / kTwo32; }

struct Pulse {
  const kgm::Record* time = nullptr;
  const kgm::Record* meas = nullptr;
  Wide at = 0;  // index and fraction, in 2^-32 samples
  bool steered_from = false;
};

}  // namespace

// The host steers pps_out onto the code epochs of one L1 channel that the loops track at
// 45 dB-Hz, from records alone. Each pulse arms a pulse epoch, and the host pairs the pulse's
// time record with the channel's measurement record at the pulse's index. From the code phase
// and code rate of that record it takes the code period and the offset from the pulse time
// to the nearest code epoch, and writes the period and the offset as a step, which the next
// pulse takes. The first pulse is placed without any record. The ten pulses after it must lie
// within two samples of a code epoch of the generator's truth, every step must land on the
// pulse after the one it was computed from, and pps_out must rise at each pulse's index.
KG_TEST(pps_steer) {
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  std::vector<Satellite> sats = read_truth(path + ".json");
  // the last pulse lies at most half a period past its nominal time, and its records follow
  const uint64_t needed = kStartInt + kSteered * static_cast<uint64_t>(kNominalPeriod) + kNominalPeriod / 2 + 4096;
  if (!bench.checks.expect(sats.size() == 1 && samples.size() >= needed, "band file '%s' with one satellite and %llu samples",
                           path.c_str(), static_cast<unsigned long long>(needed)))
    return;
  const Satellite& sat = sats[0];

  bench.power_on();
  if (kg::kBands == 2) bench.fe_reset(1, true);
  bench.mem.set_latency(1, 8);
  raw_ring_codes(bench, 0);
  kgt::setup_ring(bench, KG_RING_MEAS, kMeasRing, kRingLog2, true);
  setup_loops(bench, loop_words(15.0, 1.0));

  // the channel from the truth, with the carrier aiding the code
  kgm::ChannelStart start = start_from_truth(sat, kChannel, kStartBlock);
  kgt::write_descriptor(bench, kDescriptor, kgm::CodeDescriptor::ca(sat.prn));
  uint32_t timeline = bench.read(KG_FE_BASE(0) + KG_FE_TIMELINE) & 0xFF;
  uint32_t aiding = static_cast<uint32_t>(std::llround(kTwo32 / 1540.0));
  uint8_t resp = host_command(bench, start, KG_CORR_OP_START, kDescriptor, aiding, timeline);
  bench.checks.expect(resp == kg::RESP_OKAY, "start of channel %u answered %u", kChannel, resp);

  // the schedule at the nominal code period, width first, and pulse epochs
  const uint32_t meas = KG_MEAS_BASE;
  kgt::write_ok(bench, meas + KG_PPS_WIDTH, kWidth, "WIDTH");
  kgt::write_ok(bench, meas + KG_PPS_PERIOD_FRAC, 0, "PERIOD_FRAC");
  kgt::write_ok(bench, meas + KG_PPS_PERIOD_INT, kNominalPeriod, "PERIOD_INT");
  kgt::write_ok(bench, meas + KG_PPS_START_FRAC, kStartFrac, "START_FRAC");
  kgt::write_ok(bench, meas + KG_PPS_START_LO, static_cast<uint32_t>(kStartInt), "START_LO");
  kgt::write_ok(bench, meas + KG_PPS_START_HI, 0, "START_HI");
  kgt::write_ok(bench, meas + KG_PPS_CTRL, KG_PPS_CTRL_ARM | KG_PPS_CTRL_PULSE_EPOCH, "PPS_CTRL arm");

  Wide period = static_cast<Wide>(kNominalPeriod) << 32;
  std::map<uint32_t, Wide> expected_at;  // what the writes so far give each pulse
  expected_at[0] = (static_cast<Wide>(kStartInt) << 32) | kStartFrac;

  bench.fe_start(0, samples, false);
  std::deque<kgm::Record> read_out;
  std::map<uint32_t, Pulse> pulses;
  std::map<uint64_t, const kgm::Record*> meas_by_index;
  uint32_t rd_index = 0;
  unsigned bad_records = 0;
  uint32_t last_steered = 0;
  bool any_steered = false;
  uint64_t mark = 0;
  while (!bench.simulation_error()) {
    mark += kPolled;
    if (mark > samples.size()) break;
    if (!bench.run_until([&] { return bench.fe[0].delivered >= mark; }, 16ull * kPolled, "a polling interval")) break;

    // the firmware's ring reader
    uint32_t wr = ring_index(bench, KG_RING_MEAS);
    if (wr == rd_index) continue;
    while (rd_index != wr) {
      read_out.push_back(kgt::read_record(bench, kMeasRing + 64u * (rd_index & ((1u << kRingLog2) - 1))));
      rd_index++;
      const kgm::Record& r = read_out.back();
      unsigned type = r[0] & 0xF;
      if (type == KG_REC_TYPE_TIME && KG_TIME_KIND(r[0]) == KG_TIME_KIND_FIRED) {
        Pulse& pulse = pulses[r[KG_TIME_WORD_SEQ]];
        pulse.time = &r;
        uint64_t index = r[KG_TIME_WORD_INDEX_LO] | (static_cast<uint64_t>(r[KG_TIME_WORD_INDEX_HI] & 0xFFFF) << 32);
        pulse.at = (static_cast<Wide>(index) << 32) | r[KG_TIME_WORD_FRAC];
      } else if (type == KG_REC_TYPE_MEAS && (r[3] & KG_MEAS_W3_BY_PULSE) && record_channel(r) == kChannel &&
                 record_status(r) == KG_LATCH_OK) {
        meas_by_index[record_epoch_index(r)] = &r;
      } else if (bad_records++ < 8) {
        bench.checks.fail("unexpected record in the ring: word 0 0x%08x, word 1 0x%08x, word 3 0x%08x", r[0], r[1],
                          r[3]);
      }
    }
    kgt::write_ok(bench, KG_RING_BASE(KG_RING_MEAS) + KG_RING_RD_INDEX, rd_index, "ring RD_INDEX");

    // the latest pulse with both records gives the next pulse's period and step
    for (auto& entry : pulses) {
      Pulse& pulse = entry.second;
      if (!pulse.time || pulse.meas || pulse.steered_from) continue;
      auto found = meas_by_index.find(static_cast<uint64_t>(pulse.at >> 32));
      if (found == meas_by_index.end()) continue;
      pulse.meas = found->second;
      // a step written once the next pulse has its record would land on the one after
      auto next = pulses.find(entry.first + 1);
      if ((any_steered && entry.first <= last_steered) || (next != pulses.end() && next->second.time)) continue;
      const kgm::Record& m = *pulse.meas;
      Wide phase = (static_cast<Wide>(m[5] & 0xFFFF) << 32) | m[4];
      Wide rate = m[9];
      if (!bench.checks.expect(rate > 0 && phase < (static_cast<Wide>(kCodeLength) << 32),
                               "pulse %u: code phase 0x%04x%08x and rate 0x%08x usable", entry.first, m[5] & 0xFFFF,
                               m[4], m[9]))
        continue;
      Wide code_period = (static_cast<Wide>(kCodeLength) << 64) / rate;
      Wide to_epoch = (((static_cast<Wide>(kCodeLength) << 32) - phase) << 32) / rate;
      Wide offset = to_epoch - (pulse.at & 0xFFFFFFFF);
      while (offset > code_period / 2) offset -= code_period;
      while (offset <= -code_period / 2) offset += code_period;

      period = code_period;
      kgt::write_ok(bench, meas + KG_PPS_PERIOD_FRAC, static_cast<uint32_t>(period), "PERIOD_FRAC");
      kgt::write_ok(bench, meas + KG_PPS_PERIOD_INT, static_cast<uint32_t>(period >> 32), "PERIOD_INT");
      kgt::write_ok(bench, meas + KG_PPS_STEP_FRAC, static_cast<uint32_t>(offset), "STEP_FRAC");
      kgt::write_ok(bench, meas + KG_PPS_STEP_INT, static_cast<uint32_t>(offset >> 32) & KG_PPS_STEP_INT_MASK,
                    "STEP_INT");
      expected_at[entry.first + 1] = pulse.at + period + offset;
      pulse.steered_from = true;
      last_steered = entry.first;
      any_steered = true;
      std::printf("pps_steer: pulse %u at %.4f, code phase %.6f chips, step %+.4f samples, period %.6f samples\n",
                  entry.first, wide_samples(pulse.at), static_cast<double>(phase) / kTwo32, wide_samples(offset),
                  wide_samples(period));
      std::fflush(stdout);
    }
    auto last = pulses.find(kSteered);
    if (last != pulses.end() && last->second.meas) break;
  }

  // the pulses against the writes and the truth
  std::vector<kg::Bench::PulseEdge> rises;
  for (const kg::Bench::PulseEdge& e : bench.pps_edges)
    if (e.rise) rises.push_back(e);
  unsigned within = 0, judged = 0;
  double worst = 0.0;
  for (uint32_t k = 0; k <= kSteered; k++) {
    auto found = pulses.find(k);
    if (!bench.checks.expect(found != pulses.end() && found->second.time, "fired time record of pulse %u", k)) continue;
    const Pulse& pulse = found->second;
    uint64_t index = static_cast<uint64_t>(pulse.at >> 32);
    double offset = truth_offset(sat, wide_samples(pulse.at));
    std::printf("pps_steer: pulse %u at index %llu fraction 0x%08x, %+.4f samples to the truth's code epoch\n", k,
                static_cast<unsigned long long>(index), static_cast<uint32_t>(pulse.at),
                offset);
    auto expected = expected_at.find(k);
    bench.checks.expect(expected != expected_at.end() && expected->second == pulse.at,
                        "pulse %u at %.6f samples, the host's writes give %.6f", k, wide_samples(pulse.at),
                        expected != expected_at.end() ? wide_samples(expected->second) : -1.0);
    bench.checks.expect(k < rises.size() && rises[k].accepted && rises[k].index == index,
                        "pulse %u: pps_out rises after sample %llu, expected %llu", k,
                        k < rises.size() ? static_cast<unsigned long long>(rises[k].index) : 0ull,
                        static_cast<unsigned long long>(index));
    if (k == 0) {
      bench.checks.expect(std::fabs(offset) > kBlindOffset, "pulse 0 placed %.1f samples from a code epoch, more than %.0f",
                          offset, kBlindOffset);
      continue;
    }
    judged++;
    worst = std::max(worst, std::fabs(offset));
    if (std::fabs(offset) <= kToleranceSamples) within++;
  }
  bench.checks.expect(judged == kSteered && within == kSteered,
                      "%u of %u steered pulses within %.0f samples of a code epoch, worst %.4f samples", within,
                      kSteered, kToleranceSamples, worst);
  bench.checks.expect(bad_records == 0, "%u unexpected records", bad_records);
  kgt::expect_read(bench, meas + KG_PPS_MISSES, 0, "MISSES");
  kgt::expect_read(bench, KG_RING_BASE(KG_RING_MEAS) + KG_RING_DROPS, 0, "measurement ring DROPS");
  kgt::expect_read(bench, meas + KG_MEAS_REFUSED, 0, "REFUSED");
  std::printf("pps_steer: %u of %u steered pulses within %.0f samples, worst %.4f samples, %llu samples, cycle %llu\n",
              within, kSteered, kToleranceSamples, worst, static_cast<unsigned long long>(bench.fe[0].delivered),
              static_cast<unsigned long long>(bench.cycle()));
}
