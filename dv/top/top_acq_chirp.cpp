#include <cmath>
#include <cstdlib>

#include "kg_top_util.h"

namespace {

constexpr uint32_t kRingBase = 0x00440000;
constexpr uint32_t kSnapshotBase[2] = {0x01000000, 0x01100000};
constexpr double kFineLimitHz = 25.0;
constexpr uint32_t kRefusalRing = 0x00480000;
constexpr uint32_t kRefusalSnapshot = 0x01200000;
constexpr unsigned kRefusalDescriptor = 7;

double truth_number(const std::string& json_path, const char* key) {
  std::vector<uint8_t> bytes = kgt::read_file(json_path);
  std::string text(bytes.begin(), bytes.end());
  size_t at = text.find(std::string("\"") + key + "\"");
  if (at == std::string::npos) return NAN;
  return std::strtod(text.c_str() + text.find(':', at) + 1, nullptr);
}

struct Corner {
  unsigned bins = 77;
  unsigned spacing = 263;
  bool flip_expected = false;
  unsigned ms = 4;
};

// Searches each snapshot of --snapshot and --snapshot-b with one load job per corner, each with
// the dwell and the chirp stage enabled, at CFAR 6.0 and the reset schedules, and checks the
// result against the model on the words it predicts, fine Doppler and flip flag included, and
// against the truth: detected, code phase within one sample (circularly), coarse bin within one
// bin of the truth, fine Doppler valid within 25 Hz of the truth and the data-bit flip flag as
// expected.
void run_corner(kg::Bench& bench, const char* name, const std::vector<Corner>& corners) {
  std::vector<std::string> paths;
  for (const char* option : {"--snapshot", "--snapshot-b"})
    if (!kgt::option(option).empty()) paths.push_back(kgt::option(option));
  if (!bench.checks.expect(!paths.empty(), "%s: a snapshot on the command line", name)) return;

  bench.power_on();
  bench.mem.set_latency(2, 30);
  bench.mem.set_backpressure(0.8);
  kgt::setup_ring(bench, KG_RING_RESULT, kRingBase, 3, true);
  kgm::AcqSettings settings;
  settings.sched_code = KG_ACQ_SCHED_CODE_RESET;
  settings.sched_fwd = KG_ACQ_SCHED_FWD_RESET;
  settings.sched_inv = KG_ACQ_SCHED_INV_RESET;

  unsigned jobs = 0;
  for (size_t n = 0; n < paths.size(); n++) {
    const std::string& path = paths[n];
    std::vector<uint8_t> snapshot = kgt::read_file(path);
    double prn = truth_number(path + ".json", "prn"), delay = truth_number(path + ".json", "delay_samples");
    double doppler = truth_number(path + ".json", "doppler_hz");
    if (!bench.checks.expect(snapshot.size() >= 16 * 4096 && !std::isnan(prn) && !std::isnan(delay) &&
                                 !std::isnan(doppler),
                             "%s: 16 ms snapshot '%s' with its truth", name, path.c_str()))
      continue;
    bench.mem.load(kSnapshotBase[n], snapshot);
    kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(static_cast<unsigned>(prn));
    kgt::write_descriptor(bench, 4, desc);

    for (const Corner& corner : corners) {
      kgm::Job job = kgm::Job::make(0x70 + jobs, 0, 0, KG_JOB_SRC_LOAD, 4, corner.ms, corner.bins, corner.spacing, 0);
      job.word[0] |= (1u << 22) | (1u << 23);
      job.word[1] = (job.word[1] & 0x00FFFFFFu) | (0x60u << 24);
      job.word[4] = kSnapshotBase[n];
      job.word[5] = 16 * 4096 / 16;
      bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "%s: job push", name);
      bench.run_until([&] { return bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX) >= jobs + 1; }, 1500000,
                      "the result");
      bench.run(2000);
      kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_WR_INDEX, jobs + 1, "exactly one result per job");
      kgm::Record record = kgt::read_record(bench, kRingBase + 64 * jobs);

      kgm::Record expected = kgm::search_result(job, desc, {}, snapshot, settings);
      kgt::expect_record(bench, record, expected, kgm::search_result_mask(), "result against the model");

      // against the truth
      bool detected = record[0] & (1u << 19), fine_valid = record[0] & (1u << 21), flip = record[0] & (1u << 22);
      unsigned phase = record[2] & 0xFFFF, bin = record[1] >> 24;
      double phase_error = std::fmod(std::fabs(phase - delay), 4096.0);
      phase_error = std::fmin(phase_error, 4096.0 - phase_error);
      double first_bin = -(static_cast<double>(corner.bins) - 1.0) / 2.0 * corner.spacing;
      long nearest = std::lround((doppler - first_bin) / corner.spacing);
      nearest = std::max(0L, std::min(static_cast<long>(corner.bins) - 1, nearest));
      double fine = static_cast<int32_t>(record[4]) / 256.0;
      std::printf("%s: %s: word 0 0x%08x, code phase %u (truth %.2f), bin %u (nearest %ld), coarse %.1f Hz, "
                  "fine %.3f Hz (truth %.1f, model %.3f), flip %d, %u cycles\n",
                  name, path.c_str(), record[0], phase, delay, bin, nearest, static_cast<int32_t>(record[3]) / 256.0,
                  fine, doppler, static_cast<int32_t>(expected[4]) / 256.0, flip ? 1 : 0, record[9]);
      bench.checks.expect(((record[0] >> 16) & 7) == KG_RES_DONE && detected, "%s: done and detected, word 0 0x%08x",
                          name, record[0]);
      bench.checks.expect(phase_error <= 1.0, "%s: code phase %u within one sample of %.2f, circularly", name, phase,
                          delay);
      // a Doppler near the middle between two bins may peak in either
      double coarse_hz = first_bin + static_cast<double>(bin) * corner.spacing;
      bench.checks.expect(bin < corner.bins && std::fabs(coarse_hz - doppler) <= corner.spacing,
                          "%s: coarse bin %u (%.1f Hz) within one bin of the truth, nearest bin %ld", name, bin,
                          coarse_hz, nearest);
      bench.checks.expect(fine_valid, "%s: fine Doppler valid (word 0 bit 21)", name);
      bench.checks.expect(std::fabs(fine - doppler) <= kFineLimitHz,
                          "%s: fine Doppler %.3f Hz within %.0f Hz of %.1f Hz", name, fine, kFineLimitHz, doppler);
      bench.checks.expect(flip == corner.flip_expected, "%s: data-bit flip flag %d, expected %d", name, flip,
                          corner.flip_expected);
      bench.checks.expect(record[9] > 0 && record[9] < 800000, "%s: job done in %u cycles, target under 800,000", name,
                          record[9]);
      jobs++;
    }
  }
}

}  // namespace

// fine Doppler about 900 Hz above and below a 2,000 Hz bin, near both ends of the chirp span
KG_TEST(acq_chirp_span) { run_corner(bench, "acq_chirp_span", {{3, 2000, false}}); }

// Doppler beyond the outermost bin centres of the 20 kHz window of target 1
KG_TEST(acq_window_edge) { run_corner(bench, "acq_window_edge", {{77, 263, false}}); }

// a data-bit flip in the middle of the chirp window, searched over four milliseconds, then over
// all sixteen, so that the flip also lies inside a coherent millisecond of the search (five bins
// 1,600 Hz apart, the last on the truth, keep the longer search within the cycle budget)
KG_TEST(acq_flip_chirp) { run_corner(bench, "acq_flip_chirp", {{77, 263, true}, {5, 1600, true, 16}}); }

// a data-bit flip inside a coherent millisecond of the coarse search, none in the chirp window
KG_TEST(acq_flip_coarse) { run_corner(bench, "acq_flip_coarse", {{77, 263, false}}); }

// a peak across the circular code-phase wrap with the chirp stage on
KG_TEST(acq_wrap) { run_corner(bench, "acq_wrap", {{77, 263, false}}); }

// The per-bin CFAR floor: a load job of five bins 500 Hz apart on the snapshot of --snapshot,
// satellite 1 at 45 dB-Hz with a CW tone 3 dB over the noise on a line of its code's spectrum
// in the satellite's own bin, and on --snapshot-b, the same satellite without the tone. The
// result is compared with the model word by word. The tone must raise the satellite's bin by
// more than a quarter over the quietest bin, and both snapshots must be detected at the true
// code phase.
KG_TEST(acq_raised_bin) {
  const char* options[2] = {"--snapshot", "--snapshot-b"};
  bench.power_on();
  bench.mem.set_latency(2, 30);
  bench.mem.set_backpressure(0.8);
  kgt::setup_ring(bench, KG_RING_RESULT, kRefusalRing, 3, true);
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(1);
  kgt::write_descriptor(bench, kRefusalDescriptor, desc);
  kgm::AcqSettings settings;
  settings.sched_code = KG_ACQ_SCHED_CODE_RESET;
  settings.sched_fwd = KG_ACQ_SCHED_FWD_RESET;
  settings.sched_inv = KG_ACQ_SCHED_INV_RESET;

  for (unsigned n = 0; n < 2; n++) {
    std::string path = kgt::option(options[n]);
    std::vector<uint8_t> snapshot = kgt::read_file(path);
    if (!bench.checks.expect(snapshot.size() == 6 * 4096, "6 ms snapshot '%s'", path.c_str())) continue;
    bench.mem.load(kRefusalSnapshot, snapshot);
    kgm::Job job = kgm::Job::make(0x30 + n, 0, 0, KG_JOB_SRC_LOAD, kRefusalDescriptor, 4, 5, 500, 0);
    job.word[0] |= 1u << 22;
    job.word[1] = (job.word[1] & 0x00FFFFFFu) | (0x60u << 24);
    job.word[4] = kRefusalSnapshot;
    job.word[5] = static_cast<uint32_t>(snapshot.size() / 16);
    bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "job push");
    bench.run_until([&] { return bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX) >= n + 1; }, 600000, "the result");
    kgm::Record record = kgt::read_record(bench, kRefusalRing + 64 * n);

    kgm::SearchTrace trace;
    kgm::Record expected = kgm::search_result(job, desc, {}, snapshot, settings, &trace);
    kgt::expect_record(bench, record, expected, kgm::search_result_mask(), path.c_str());
    uint64_t quietest = *std::min_element(trace.bin_sums.begin(), trace.bin_sums.end());
    std::printf("acq_raised_bin: %s: word 0 0x%08x, bin %u, code phase %u, word 14 0x%08x, bin sums",
                path.c_str(), record[0], record[1] >> 24, record[2] & 0xFFFF, record[14]);
    for (uint64_t sum : trace.bin_sums) std::printf(" %llu", static_cast<unsigned long long>(sum));
    std::printf("\n");
    if (n == 0) {
      bench.checks.expect(4 * trace.peak_bin_sum > 5 * quietest,
                          "the tone raises the peak's bin by more than a quarter: %llu against %llu",
                          static_cast<unsigned long long>(trace.peak_bin_sum),
                          static_cast<unsigned long long>(quietest));
    }
    bench.checks.expect((record[0] & (1u << 19)) && (record[2] & 0xFFFF) == 1000 && (record[1] >> 24) == 2,
                        "%s: detected at code phase 1000 in bin 2: word 0 0x%08x, word 1 0x%08x, word 2 0x%08x",
                        path.c_str(), record[0], record[1], record[2]);
  }
}
