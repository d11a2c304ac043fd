#include <cmath>

#include "top_model_common.h"

namespace {

constexpr uint32_t kResultRing = 0x00400000;
constexpr unsigned kDescriptor = 11;
constexpr unsigned kTag = 0x5C;
constexpr int32_t kCentre = 1500;
// the samples delivered before the job is pushed
constexpr uint64_t kLead = 3000;
// the capture's first sample follows the push within this many samples
constexpr uint64_t kStartWindow = 64;

}  // namespace

// A capture job on live L1 samples: the resampler's snapshot, searched by the acquisition
// model, against the job's result word by word, and the capture's flags, origin and clip
// count against the resampler model fed by the front-end model. The large build captures
// at 16,384 samples per millisecond, the small one at 4,096.
KG_TEST(model_capture) {
  const unsigned rate = kg::kBands == 2 ? 1 : 0;
  std::string path = kgt::option(rate ? "--band" : "--band-long");
  std::vector<uint8_t> samples = kgt::read_file(path);
  const size_t needed = kLead + kStartWindow + kgm::capture_span(rate);
  if (!bench.checks.expect(samples.size() >= needed, "band file '%s' holds %zu samples, %zu needed", path.c_str(),
                           samples.size(), needed))
    return;

  bench.power_on();
  bench.mem.set_latency(2, 20);
  bench.mem.set_backpressure(0.8);
  kgt::setup_ring(bench, KG_RING_RESULT, kResultRing, 3, true);
  kgm::FeSettings settings = kgt::fe_settings();
  kgt::write_fe(bench, settings);
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(11);
  kgt::write_descriptor(bench, kDescriptor, desc);
  kgm::AcqSettings acq;
  acq.sched_code = 0x7F;
  acq.sched_fwd = 0x3;
  acq.sched_inv = 0x1;
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_SCHED_CODE, acq.sched_code, "SCHED_CODE");
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_SCHED_FWD, acq.sched_fwd, "SCHED_FWD");
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_SCHED_INV, acq.sched_inv, "SCHED_INV");
  uint32_t scale = bench.read(KG_RS_BASE + (rate ? KG_RS_SCALE1 : KG_RS_SCALE0));
  uint32_t timeline = bench.read(KG_FE_BASE(0) + KG_FE_TIMELINE) & 0xFF;

  // samples first, then the capture job a few thousand samples in
  bench.fe_start(0, samples, false);
  bench.run_until([&] { return bench.fe[0].delivered >= kLead; }, 40 * kLead, "the lead samples");
  uint64_t before = bench.read(KG_FE_BASE(0) + KG_FE_COUNT_LO);
  kgm::Job job = kgm::Job::make(kTag, 0, rate, KG_JOB_SRC_CAPTURE, kDescriptor, 1, 3, 500, kCentre);
  bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "capture job push");
  uint64_t after = bench.read(KG_FE_BASE(0) + KG_FE_COUNT_LO);

  bench.run_until([&] { return bench.read(KG_RING_BASE(KG_RING_RESULT) + KG_RING_WR_INDEX) >= 1; },
                  40 * samples.size() + 2000000, "the capture job's result");
  bench.run_until([&] { return bench.fe[0].delivered >= samples.size(); }, 40 * samples.size(), "the band file");
  bench.run(2000);
  bench.checks.expect(bench.fe[0].delivered == samples.size(), "band 0 took %llu of %zu samples",
                      static_cast<unsigned long long>(bench.fe[0].delivered), samples.size());
  kgt::expect_read(bench, KG_RING_BASE(KG_RING_RESULT) + KG_RING_WR_INDEX, 1, "exactly one result");
  kgm::Record record = kgt::read_record(bench, kResultRing);

  // the first sample of the capture: the origin fraction and its place after the push
  uint64_t origin = (static_cast<uint64_t>(record[11] & 0xFFFF) << 48) | (static_cast<uint64_t>(record[10]) << 16) |
                    (record[11] >> 16);
  uint64_t offset = rate ? 0x28000 : 0x98000;
  uint64_t first = (origin - offset) >> 16;
  bool placed = (origin & 0xFFFF) == (offset & 0xFFFF) && origin >= offset && first >= before &&
                first <= after + kStartWindow;
  bench.checks.expect(placed,
                      "origin 0x%012llx.%04llx: expected S + %s with S from %llu (count at the push) to %llu",
                      static_cast<unsigned long long>(origin >> 16), static_cast<unsigned long long>(origin & 0xFFFF),
                      rate ? "2.5" : "9.5", static_cast<unsigned long long>(before),
                      static_cast<unsigned long long>(after + kStartWindow));
  if (!placed) first = before;

  // the model: front end, resampler from that sample on, search
  kgm::FrontEndModel fe(settings);
  fe.start_histogram();
  std::vector<kgm::BandSample> stream;
  for (uint8_t byte : samples) stream.push_back(fe.sample(byte));
  kgm::Capture capture = kgm::capture(stream, first, rate, kgm::centre_rate_word(kCentre), scale);
  kgm::Record expected = kgm::search_result(job, desc, {}, capture.snapshot, acq);
  // word 14 carries the snapshot flags of the milliseconds the search read
  uint32_t read_flags = 0;
  for (unsigned m = 0; m < job.ms(); m++)
    read_flags |= (m < 8 ? capture.ms_flags_lo >> (4 * m) : capture.ms_flags_hi >> (4 * (m - 8))) & 0xF;
  expected[14] |= read_flags << 20;
  expected[10] = static_cast<uint32_t>(capture.origin >> 16);
  expected[11] = static_cast<uint32_t>((capture.origin >> 48) & 0xFFFF) | static_cast<uint32_t>((capture.origin & 0xFFFF) << 16);
  kgt::expect_record(bench, record, expected, kgm::search_result_mask(), "capture job result against the model");

  // the resampler's registers
  const uint32_t rs = KG_RS_BASE;
  kgt::expect_read(bench, rs + KG_RS_STATUS, KG_RS_STATUS_SNAP_VALID, "RS STATUS idle, valid, completed");
  kgt::expect_read(bench, rs + KG_RS_PROGRESS, 65536, "RS PROGRESS");
  kgt::expect_read(bench, rs + KG_RS_SNAP_INFO, kTag | (rate << 12) | (timeline << 16) | (1u << 31), "RS SNAP_INFO");
  kgt::expect_read(bench, rs + KG_RS_SNAP_FLAGS_LO, capture.ms_flags_lo, "RS SNAP_FLAGS_LO");
  kgt::expect_read(bench, rs + KG_RS_SNAP_FLAGS_HI, capture.ms_flags_hi, "RS SNAP_FLAGS_HI");
  kgt::expect_read(bench, rs + KG_RS_ORIGIN_LO, static_cast<uint32_t>(capture.origin >> 16), "RS ORIGIN_LO");
  kgt::expect_read(bench, rs + KG_RS_ORIGIN_HI,
                   static_cast<uint32_t>((capture.origin >> 48) & 0xFFFF) | static_cast<uint32_t>((capture.origin & 0xFFFF) << 16),
                   "RS ORIGIN_HI");
  kgt::expect_read(bench, rs + KG_RS_CLIP_COUNT, capture.clip_count, "RS CLIP_COUNT");
  kgt::expect_read(bench, rs + KG_RS_CAP_DONE_COUNT, 1, "RS CAP_DONE_COUNT");
  kgt::expect_read(bench, rs + KG_RS_CAP_ABORT_COUNT, 0, "RS CAP_ABORT_COUNT");

  // the front end after the whole file
  kgt::check_fe_registers(bench, fe, "after the capture");

  unsigned flagged = 0;
  for (uint8_t f : capture.flags) flagged += f ? 1 : 0;
  std::printf("model_capture: rate %u, first sample %llu, %u clipped parts, %u flagged snapshot samples, "
              "result words 0-3 %08x %08x %08x %08x, model %08x %08x %08x %08x\n",
              rate, static_cast<unsigned long long>(first), capture.clip_count, flagged, record[0], record[1], record[2],
              record[3], expected[0], expected[1], expected[2], expected[3]);
}
