#include "top_sample_util.h"

namespace {

constexpr uint32_t kResultRing = 0x00400000;
constexpr unsigned kDescriptor = 11;
constexpr double kSamplesPerSnapshotSample = 10230.0 / 1024.0;

double circular(double value, double period) {
  double r = std::fmod(value, period);
  if (r < 0) r += period;
  return std::fmin(r, period - r);
}

// millisecond flags of a rate-0 snapshot whose first sample is band sample first, from the
// flags of the band samples: snapshot sample j takes x(i-1) to x(i+2) with i = floor(1 + j T),
// and x(k) takes band samples 5k to 5k + 9 after the first
std::vector<unsigned> snapshot_ms_flags(const std::vector<unsigned>& band_flags, uint64_t first) {
  std::vector<unsigned> ms(16, 0);
  for (uint32_t j = 0; j < 65536; j++) {
    uint64_t i = (1024ull + static_cast<uint64_t>(j) * 2046ull) / 1024ull;
    uint64_t lo = first + 5 * (i - 1), hi = first + 5 * (i + 2) + 9;
    unsigned flags = 0;
    for (uint64_t n = lo; n <= hi && n < band_flags.size(); n++) flags |= band_flags[n];
    ms[j / 4096] |= flags;
  }
  return ms;
}

// the resampler at rate 0 on the 8-bit band stream from sample S: mixer, moving-sum prefilter,
// cubic Farrow interpolator and requantizer, as the resampler section gives them
struct Capture {
  std::vector<uint8_t> snapshot;
  uint32_t clipped = 0;
};

Capture resample(const std::vector<int>& band_i, const std::vector<int>& band_q, uint32_t freq, uint32_t scale) {
  int table[256];
  for (int p = 0; p < 256; p++) table[p] = static_cast<int>(std::lround(127.0 * std::sin(2.0 * M_PI * (p + 0.5) / 256.0)));
  const int rate_r = 5, depth = 10;
  size_t mixed = band_i.size();
  std::vector<int64_t> mi(mixed), mq(mixed);
  for (size_t n = 0; n < mixed; n++) {
    uint32_t phi = static_cast<uint32_t>(static_cast<uint64_t>(n) * freq);
    int p = static_cast<int>(phi >> 24);
    int sv = table[p], cv = table[(p + 64) & 255];
    mi[n] = (static_cast<int64_t>(band_i[n]) * cv + static_cast<int64_t>(band_q[n]) * sv + 64) >> 7;
    mq[n] = (static_cast<int64_t>(band_q[n]) * cv - static_cast<int64_t>(band_i[n]) * sv + 64) >> 7;
  }
  size_t intermediates = (mixed - depth) / rate_r + 1;
  std::vector<int64_t> xi(intermediates), xq(intermediates);
  for (size_t k = 0; k < intermediates; k++) {
    int64_t si = 0, sq = 0;
    for (int t = 0; t < depth; t++) {
      si += mi[rate_r * k + t];
      sq += mq[rate_r * k + t];
    }
    xi[k] = si;
    xq[k] = sq;
  }
  Capture out;
  out.snapshot.assign(65536, 0);
  auto part = [&](const std::vector<int64_t>& x, uint64_t i, int64_t mu) {
    int64_t a = x[i - 1], b = x[i], c = x[i + 1], d = x[i + 2];
    int64_t c0 = 6 * b, c1 = -2 * a - 3 * b + 6 * c - d, c2 = 3 * a - 6 * b + 3 * c, c3 = -a + 3 * b - 3 * c + d;
    int64_t v2 = c2 + ((c3 * mu) >> 16);
    int64_t v1 = c1 + ((v2 * mu) >> 16);
    int64_t v0 = c0 + ((v1 * mu) >> 16);
    int64_t code = (v0 * static_cast<int64_t>(scale)) >> 17;
    if (code < -8 || code > 7) out.clipped++;
    return static_cast<int>(std::clamp<int64_t>(code, -8, 7));
  };
  for (uint32_t j = 0; j < 65536; j++) {
    uint64_t position = 65536ull + static_cast<uint64_t>(j) * 130944ull;
    uint64_t i = position >> 16;
    int64_t mu = static_cast<int64_t>(position & 0xFFFF);
    if (i + 2 >= intermediates) break;
    out.snapshot[j] = kgs::pack(part(xi, i, mu), part(xq, i, mu));
  }
  return out;
}

}  // namespace

// A capture job on live L1 samples with a saturating pulse in snapshot millisecond 9: the
// origin, metadata, counters and millisecond flags of the snapshot, the clip count and the
// search result against the model on a snapshot made by the resampler's arithmetic, and the
// peak against the truth. The DC removal and the notches are off, so the resampler sees the
// port's own levels.
KG_TEST(sample_capture) {
  const int band = 0;
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  std::string json = path + ".json";
  double prn = kgs::truth_number(json, "prn"), delay = kgs::truth_number(json, "delay_samples");
  double doppler = kgs::truth_number(json, "doppler_hz");
  if (!bench.checks.expect(samples.size() >= 720000 && !std::isnan(prn) && !std::isnan(delay) && !std::isnan(doppler),
                           "band file '%s' with its truth", path.c_str()))
    return;

  bench.power_on();
  bench.mem.set_latency(2, 20);
  bench.mem.set_backpressure(0.8);
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_DC_CTRL, 0, "DC_CTRL");
  for (unsigned notch = 0; notch < 2; notch++)
    kgt::write_ok(bench, KG_IC_BASE(band) + KG_IC_NOTCH_BASE(notch) + KG_IC_NOTCH_CTRL,
                  KG_IC_NOTCH_CTRL_POLE(6) | KG_IC_NOTCH_CTRL_STEP(6), "NOTCH_CTRL");
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(static_cast<unsigned>(prn));
  kgt::write_descriptor(bench, kDescriptor, desc);
  kgt::setup_ring(bench, KG_RING_RESULT, kResultRing, 3, true);
  bench.fe_start(band, samples, false);
  bench.run(20000);

  const unsigned bins = 5, spacing = 500, ms = 4;
  kgm::Job job = kgm::Job::make(0x71, band, 0, KG_JOB_SRC_CAPTURE, kDescriptor, ms, bins, spacing, 0);
  job.word[0] |= 1u << 22;
  job.word[1] = (job.word[1] & 0x00FFFFFFu) | (0x60u << 24);
  uint64_t before = kgs::fe_count(bench, band);
  bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "capture job push");
  uint64_t after = kgs::fe_count(bench, band);
  if (!bench.run_until([&] { return bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX) >= 1; }, 10000000,
                       "the capture job's result"))
    return;
  bench.run(2000);
  kgm::Record result = kgt::read_record(bench, kResultRing);

  // origin: S + 9.5 with S the first band sample after cap_start
  uint64_t whole = result[10] | (static_cast<uint64_t>(result[11] & 0xFFFF) << 32);
  unsigned fraction = result[11] >> 16;
  uint64_t first = whole - 9;
  // the specification gives no latency from a push to cap_start, so S is only bounded loosely
  bench.checks.expect(fraction == 0x8000 && first >= before && first <= after + 2000,
                      "origin %llu + 0x%04x/2^16: S from the count %llu before the push to 2,000 samples after the "
                      "count %llu after it, fraction one half",
                      static_cast<unsigned long long>(whole), fraction, static_cast<unsigned long long>(before),
                      static_cast<unsigned long long>(after));
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_ORIGIN_LO, result[10], "ORIGIN_LO against result word 10");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_ORIGIN_HI, result[11], "ORIGIN_HI against result word 11");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_SNAP_INFO, 0x71u | (1u << 31), "SNAP_INFO");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_STATUS, KG_RS_STATUS_SNAP_VALID, "STATUS");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_PROGRESS, 65536, "PROGRESS");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_CAP_DONE_COUNT, 1, "CAP_DONE_COUNT");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_CAP_ABORT_COUNT, 0, "CAP_ABORT_COUNT");

  // millisecond flags from the saturated samples of the file
  std::vector<unsigned> band_flags(samples.size(), 0);
  for (size_t n = 0; n < samples.size(); n++) band_flags[n] = kgs::saturated(samples[n]) ? kgm::FLAG_SAT : 0;
  std::vector<unsigned> flags = snapshot_ms_flags(band_flags, first);
  uint32_t lo = 0, hi = 0;
  for (unsigned m = 0; m < 8; m++) lo |= flags[m] << (4 * m);
  for (unsigned m = 8; m < 16; m++) hi |= flags[m] << (4 * (m - 8));
  bench.checks.expect(flags[9] & kgm::FLAG_SAT, "the band file's pulse falls in snapshot millisecond 9");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_SNAP_FLAGS_LO, lo, "SNAP_FLAGS_LO from the saturated samples");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_SNAP_FLAGS_HI, hi, "SNAP_FLAGS_HI from the saturated samples");

  // the snapshot from the resampler's arithmetic on the port's codes (DC removal off, so the
  // 8-bit stream is 16 c + 8), searched by the model
  std::vector<int> band_i, band_q;
  for (size_t n = first; n < samples.size(); n++) {
    band_i.push_back(16 * kgs::code_of(samples[n] & 0xF) + 8);
    band_q.push_back(16 * kgs::code_of(samples[n] >> 4) + 8);
  }
  uint32_t scale = bench.read(KG_RS_BASE + KG_RS_SCALE0);
  Capture capture = resample(band_i, band_q, 0, scale);
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_CLIP_COUNT, capture.clipped, "CLIP_COUNT against the resampler arithmetic");
  kgm::AcqSettings settings;
  settings.sched_code = 0x7F;
  settings.sched_fwd = 0;
  settings.sched_inv = 0x1;
  kgm::Record expected = kgm::search_result(job, desc, {}, capture.snapshot, settings);

  // the model searches codes alone, so word 14 takes the flags of milliseconds 0 to 5 from above
  unsigned read_flags = 0;
  for (unsigned m = 0; m < 6; m++) read_flags |= flags[m];
  expected[14] = (expected[14] & ~0x00F00000u) | (read_flags << 20);
  kgt::expect_record(bench, result, expected, kgm::search_result_mask() & ~0x0C00u,
                     "result against the model on the modelled snapshot");

  // the search against the truth
  unsigned status = (result[0] >> 16) & 7;
  bool detected = result[0] & (1u << 19);
  unsigned phase = result[2] & 0xFFFF;
  double origin = static_cast<double>(whole) + fraction / 65536.0;
  double error = circular(origin + phase * kSamplesPerSnapshotSample - delay, 40920.0) / kSamplesPerSnapshotSample;
  double coarse = static_cast<int32_t>(result[3]) / 256.0;
  std::printf("sample_capture: origin %.4f, status %u, detected %d, code phase %u (%.2f snapshot samples from the "
              "truth), coarse Doppler %.1f Hz (truth %.1f), flags LO 0x%08x HI 0x%08x, %u cycles\n",
              origin, status, detected ? 1 : 0, phase, error, coarse, doppler, lo, hi, result[9]);
  bench.checks.expect(status == KG_RES_DONE && detected, "capture job done and detected, word 0 0x%08x", result[0]);
  bench.checks.expect(((result[1] >> 9) & 3) == KG_JOB_SRC_CAPTURE, "result word 1 source, 0x%08x", result[1]);
  bench.checks.expect(error <= 1.5, "peak within 1.5 snapshot samples of the truth: %.2f", error);
  bench.checks.expect(std::fabs(coarse - doppler) <= spacing / 2.0, "coarse Doppler %.1f Hz, truth %.1f Hz", coarse,
                      doppler);
}
