#include "top_sample_util.h"

namespace {

constexpr uint32_t kResultRing = 0x00400000;
constexpr uint32_t kDumpRing = 0x00600000;
constexpr uint32_t kSnapshotBase = 0x01000000;
constexpr unsigned kRingLog2 = 6;

// sample codes from -7 to +6, so that no sample saturates
std::vector<uint8_t> quiet_samples(kg::Random& random, size_t count) {
  std::vector<uint8_t> samples(count);
  for (uint8_t& s : samples) s = kgs::pack(random.range(-7, 6), random.range(-7, 6));
  return samples;
}

// the ring holds the port's own codes: DC removal off, notches disabled, requantizer frozen at
// its reset scale
void plain_ring(kg::Bench& bench, int band) {
  for (unsigned notch = 0; notch < 2; notch++)
    kgt::write_ok(bench, KG_IC_BASE(band) + KG_IC_NOTCH_BASE(notch) + KG_IC_NOTCH_CTRL,
                  KG_IC_NOTCH_CTRL_POLE(6) | KG_IC_NOTCH_CTRL_STEP(6), "NOTCH_CTRL");
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_DC_CTRL, 0, "DC_CTRL");
  kgt::write_ok(bench, KG_IC_BASE(band) + KG_IC_REQ_CTRL, KG_IC_REQ_CTRL_FREEZE | KG_IC_REQ_CTRL_SHIFT(8), "REQ_CTRL");
  kgt::write_ok(bench, KG_IC_BASE(band) + KG_IC_REQ_SCALE, 32, "REQ_SCALE");
}

uint32_t hist_sum(kg::Bench& bench, int band, bool q) {
  uint32_t sum = 0;
  for (unsigned k = 0; k < 16; k++) sum += bench.read(KG_FE_BASE(band) + (q ? KG_FE_HIST_Q(k) : KG_FE_HIST_I(k)));
  return sum;
}

// run until the driver has offered its file, then let the core drain
void play(kg::Bench& bench, int band, uint64_t samples, uint64_t max_cycles) {
  bench.run_until([&] { return bench.fe[band].delivered >= samples; }, max_cycles, "the band samples");
}

}  // namespace

// A bursty front end at twice the sample clock, whose mean rate rises above the core's
// one sample per eight cycles for 30,000 samples, during a tracked channel. The band sample
// count must equal the samples the port took, the dump epochs must fall where the true count
// puts them, the histogram must count exactly the samples that were not dropped, and only the
// dumps over the overrun may carry the gap flag.
KG_TEST(sample_overflow) {
  const int band = 0;
  const uint64_t overrun_start = 100000, overrun_length = 30000, total = 240000;
  bench.power_on();
  bench.mem.set_latency(2, 20);
  bench.mem.set_backpressure(0.8);
  plain_ring(bench, band);
  bench.set_fe_clock(band, 2 * kg::kSampleRate, 8);
  bench.fe[band].samples = quiet_samples(bench.random, total + 1000);
  bench.fe[band].loop = false;

  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(5);
  kgt::write_descriptor(bench, 7, desc);
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kRingLog2, true);
  kgm::ChannelStart start = kgs::ca_start(5, band, 4, 3000.0, 1.023e6, 0.0, 0.0);
  kgs::start_channel(bench, start, 7);
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_HIST_CTRL, KG_FE_HIST_CTRL_START | KG_FE_HIST_CTRL_WINDOW(24),
                "HIST_CTRL");

  bench.fe[band].enabled = true;
  play(bench, band, overrun_start, 40 * overrun_start);
  bench.fe[band].rate_scale = 1.6;
  play(bench, band, overrun_start + overrun_length, 40 * overrun_length);
  bench.fe[band].rate_scale = 1.0;
  play(bench, band, total, 40 * total);
  bench.fe[band].enabled = false;
  bench.run(20000);

  uint64_t delivered = bench.fe[band].delivered;
  uint64_t count = kgs::fe_count(bench, band);
  uint32_t drops = bench.read(KG_FE_BASE(band) + KG_FE_DROPS);
  uint32_t gaps = bench.read(KG_FE_BASE(band) + KG_FE_GAPS);
  bench.checks.expect(count == delivered, "band sample count %llu, samples taken by the port %llu",
                      static_cast<unsigned long long>(count), static_cast<unsigned long long>(delivered));
  bench.checks.expect(drops > 0 && gaps > 0 && gaps <= drops, "overrun gives drops and markers: DROPS %u, GAPS %u",
                      drops, gaps);
  uint32_t sum_i = hist_sum(bench, band, false), sum_q = hist_sum(bench, band, true);
  bench.checks.expect(sum_i == count - drops && sum_q == count - drops,
                      "histogram counts the samples that were not dropped: I %u, Q %u, expected %llu", sum_i, sum_q,
                      static_cast<unsigned long long>(count - drops));
  kgt::expect_read(bench, KG_FE_BASE(band) + KG_FE_SATS, 0, "SATS");
  kgt::expect_read(bench, KG_FE_BASE(band) + KG_FE_BLANKS, 0, "BLANKS");
  kgt::expect_read(bench, KG_FE_BASE(band) + KG_FE_TIMELINE, 0, "TIMELINE, no break");
  uint32_t irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect((irq & KG_IRQ_FE(band, KG_FE_EVT_GAP)) && !(irq & KG_IRQ_FE(band, KG_FE_EVT_BREAK)),
                      "GAP event and no BREAK event, IRQ_STATUS 0x%08x", irq);

  // dump epochs from the true count, gap flags only over the overrun and its drain
  kgm::ChannelModel model(start, kgm::code_chips(desc, {}));
  std::vector<uint8_t> zeros(delivered, 0);
  std::vector<kgm::Record> expected = model.dumps(zeros, (delivered / kgs::kBlock) * kgs::kBlock);
  uint32_t dumps = bench.read(KG_RING_BASE(KG_RING_DUMP) + KG_RING_WR_INDEX);
  bench.checks.expect(dumps == expected.size() && dumps >= 4, "dump ring WR_INDEX %u, model %zu", dumps, expected.size());
  std::vector<kgm::Record> seen = kgs::ring_records(bench, kDumpRing, kRingLog2, 0, std::min<uint32_t>(dumps, 64));
  uint64_t opening = start.block * kgs::kBlock;
  unsigned flagged = 0;
  for (size_t i = 0; i < seen.size() && i < expected.size(); i++) {
    char what[64];
    std::snprintf(what, sizeof what, "dump %zu epoch against the true count", i);
    kgt::expect_record(bench, seen[i], expected[i], 0xC00E, what);
    uint64_t closing = kgs::closing_sample(seen[i]);
    bool gap = (seen[i][0] >> 24) & kgm::FLAG_GAP;
    // every dropped sample still takes an output slot, so drops go on after the overrun until
    // the reader has caught up; at most the overrun's own length at the nominal rate
    bool before = closing / kgs::kBlock < overrun_start / kgs::kBlock;
    bool after = opening / kgs::kBlock > (overrun_start + 2 * overrun_length) / kgs::kBlock;
    bool inside = opening + 2000 <= overrun_start + overrun_length && closing >= overrun_start + overrun_length;
    if (before || after)
      bench.checks.expect(!gap, "dump %zu (samples %llu to %llu) away from the overrun has the gap flag: word 0 0x%08x",
                          i, static_cast<unsigned long long>(opening), static_cast<unsigned long long>(closing),
                          seen[i][0]);
    if (inside) bench.checks.expect(gap, "dump %zu over the overrun lacks the gap flag: word 0 0x%08x", i, seen[i][0]);
    if (gap) flagged++;
    opening = closing;
  }
  std::printf("sample_overflow: %llu samples, DROPS %u, GAPS %u, %u dumps, %u with the gap flag\n",
              static_cast<unsigned long long>(count), drops, gaps, dumps, flagged);
}

// Pulses through a tracked channel in three phases: blanking off, blanking on with a hold-off,
// and blanking on without one. The blanking of every sample follows from the codes, so the
// counters, the dump accumulations and the dump flags are checked exactly.
KG_TEST(sample_pulse) {
  const int band = 0;
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  if (!bench.checks.expect(samples.size() >= 240000, "band file '%s'", path.c_str())) return;
  samples.resize(240000);

  struct Phase {
    uint64_t end;
    kgs::Blanking blanking;
  };
  std::vector<Phase> phases(3);
  phases[0].end = 80000;
  phases[1].end = 160000;
  phases[1].blanking.enable = true;
  phases[1].blanking.threshold = 20;
  phases[1].blanking.holdoff = 30;
  phases[2].end = 240000;
  phases[2].blanking.enable = true;
  phases[2].blanking.threshold = 24;

  bench.power_on();
  bench.mem.set_latency(2, 20);
  bench.mem.set_backpressure(0.8);
  plain_ring(bench, band);
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(5);
  kgt::write_descriptor(bench, 7, desc);
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kRingLog2, true);
  kgm::ChannelStart start = kgs::ca_start(5, band, 4, 3000.0, 1.023e6, 0.0, 0.0);
  kgs::start_channel(bench, start, 7);
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);
  bench.fe[band].samples = samples;
  bench.fe[band].loop = false;

  // expected ring codes and flags
  std::vector<uint8_t> ring = samples;
  std::vector<unsigned> block_flags(samples.size() / kgs::kBlock + 1, 0);
  uint32_t sats = 0, blanks = 0;
  size_t n = 0;
  for (Phase& phase : phases) {
    kgs::Blanking blanking = phase.blanking;
    for (; n < phase.end; n++) {
      unsigned flags = blanking.step(ring[n]);
      block_flags[n / kgs::kBlock] |= flags;
      if (flags & kgm::FLAG_SAT) sats++;
      if (flags & kgm::FLAG_BLANK) blanks++;
    }
    bench.checks.expect(blanking.hold == 0, "phase ends outside a hold-off");
  }

  // each phase's settings are written while the port is idle
  for (const Phase& phase : phases) {
    const kgs::Blanking& b = phase.blanking;
    kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_BLANK_HOLDOFF, b.holdoff, "BLANK_HOLDOFF");
    kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_BLANK_CTRL,
                  (b.enable ? KG_FE_BLANK_CTRL_ENABLE : 0) | KG_FE_BLANK_CTRL_THRESHOLD(b.threshold), "BLANK_CTRL");
    bench.fe[band].end = phase.end;
    bench.fe[band].enabled = true;
    play(bench, band, phase.end, 40 * (phase.end - bench.fe[band].delivered));
    bench.run(400);
  }
  bench.run(20000);

  uint64_t delivered = bench.fe[band].delivered;
  bench.checks.expect(delivered == samples.size(), "port took %llu of %zu samples",
                      static_cast<unsigned long long>(delivered), samples.size());
  kgt::expect_read(bench, KG_FE_BASE(band) + KG_FE_SATS, sats, "SATS");
  kgt::expect_read(bench, KG_FE_BASE(band) + KG_FE_BLANKS, blanks, "BLANKS");
  kgt::expect_read(bench, KG_FE_BASE(band) + KG_FE_DROPS, 0, "DROPS");
  uint32_t irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect((irq & KG_IRQ_FE(band, KG_FE_EVT_SAT)) && (irq & KG_IRQ_FE(band, KG_FE_EVT_BLANK)),
                      "SAT and BLANK events, IRQ_STATUS 0x%08x", irq);
  bench.checks.expect(sats > 0 && blanks > 0, "the band file saturates (%u) and triggers blanking (%u)", sats, blanks);

  kgm::ChannelModel model(start, kgm::code_chips(desc, {}));
  std::vector<kgm::Record> expected = model.dumps(ring, (delivered / kgs::kBlock) * kgs::kBlock);
  uint32_t dumps = bench.read(KG_RING_BASE(KG_RING_DUMP) + KG_RING_WR_INDEX);
  bench.checks.expect(dumps == expected.size() && dumps >= 4, "dump ring WR_INDEX %u, model %zu", dumps, expected.size());
  std::vector<kgm::Record> seen = kgs::ring_records(bench, kDumpRing, kRingLog2, 0, std::min<uint32_t>(dumps, 64));
  uint64_t opening = start.block * kgs::kBlock;
  for (size_t i = 0; i < seen.size() && i < expected.size(); i++) {
    char what[48];
    std::snprintf(what, sizeof what, "dump %zu against the model", i);
    kgt::expect_record(bench, seen[i], expected[i], 0xFFFE, what);
    uint64_t closing = kgs::closing_sample(expected[i]);
    unsigned flags = kgs::dump_flags(block_flags, opening, closing);
    uint32_t word0 = (expected[i][0] & 0x00FFFFFFu) | (flags << 24);
    bench.checks.expect(seen[i][0] == word0, "dump %zu word 0 with the flags of samples %llu to %llu: expected 0x%08x, "
                        "seen 0x%08x", i, static_cast<unsigned long long>(opening),
                        static_cast<unsigned long long>(closing), word0, seen[i][0]);
    opening = closing;
  }
  std::printf("sample_pulse: %llu samples, %u saturated, %u blanked, %u dumps\n",
              static_cast<unsigned long long>(delivered), sats, blanks, dumps);
}

// Front-end resets alone in mid-traffic, with fe_valid held on every edge. The samples offered
// in reset and with the three edges after the release carry codes no other sample has, and the
// sample offered with the fourth edge a third, so the histogram tells exactly which sample was
// the first taken.
KG_TEST(sample_fe_reset) {
  bench.power_on();
  // histogram bins of I codes +7 (offered in reset), +6 (the three skipped edges), -8 (the first)
  const unsigned kInResetBin = 15, kSkippedBin = 14, kFirstBin = 0;
  std::vector<uint64_t> release_edge(kg::kBands, ~0ull);
  for (int band = 0; band < kg::kBands; band++) {
    kg::FeDriver& port = bench.fe[band];
    port.valid_in_reset = true;
    port.enabled = true;
    port.source = [&bench, &release_edge, band](uint64_t edge) -> uint8_t {
      kg::FeDriver& p = bench.fe[band];
      if (p.in_reset) return kgs::pack(7, 7);
      uint64_t after = edge - release_edge[band];
      if (release_edge[band] != ~0ull && after >= 1 && after <= 3) return kgs::pack(6, 6);
      if (release_edge[band] != ~0ull && after == 4) return kgs::pack(-8, -8);
      return kgs::pack(bench.random.range(-4, 3), bench.random.range(-4, 3));
    };
  }
  bench.run(4000);

  for (int round = 0; round < 3; round++) {
    for (int band = 0; band < kg::kBands; band++) {
      kg::FeDriver& port = bench.fe[band];
      const uint32_t fe = KG_FE_BASE(band);
      uint32_t timeline = bench.read(fe + KG_FE_TIMELINE) & 0xFF;
      uint32_t sats = bench.read(fe + KG_FE_SATS);
      uint32_t gain = bench.read(fe + KG_FE_AGC_GAIN);
      bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);

      bench.fe_reset(band, true);
      bench.run(bench.random.range(30, 300));
      kgt::expect_read(bench, fe + KG_FE_TIMELINE, ((timeline + 1) & 0xFF) | 0x100, "TIMELINE in reset");
      kgt::expect_read(bench, fe + KG_FE_COUNT_LO, 0, "COUNT_LO in reset");
      kgt::write_ok(bench, fe + KG_FE_HIST_CTRL, KG_FE_HIST_CTRL_START | KG_FE_HIST_CTRL_WINDOW(24), "HIST_CTRL");
      bench.run(bench.random.range(0, 200));
      release_edge[band] = port.edges;
      bench.fe_reset(band, false);
      uint64_t wanted = 3000 + bench.random.range(0, 2000);
      play(bench, band, wanted, 40 * wanted);
      port.enabled = false;
      bench.run(300);
      uint64_t taken = port.delivered;

      uint64_t count = kgs::fe_count(bench, band);
      bench.checks.expect(count == taken, "band %d round %d: sample count %llu after the release, port took %llu", band,
                          round, static_cast<unsigned long long>(count), static_cast<unsigned long long>(taken));
      uint32_t in_reset = bench.read(fe + KG_FE_HIST_I(kInResetBin));
      uint32_t skipped = bench.read(fe + KG_FE_HIST_I(kSkippedBin));
      uint32_t first = bench.read(fe + KG_FE_HIST_I(kFirstBin));
      uint32_t sum = hist_sum(bench, band, false);
      bench.checks.expect(in_reset == 0 && skipped == 0 && first == 1 && sum == taken,
                          "band %d round %d: samples offered in reset %u, with the three edges after the release %u, "
                          "with the fourth edge %u (expected 0, 0, 1), %u counted of %llu",
                          band, round, in_reset, skipped, first, sum, static_cast<unsigned long long>(taken));
      kgt::expect_read(bench, fe + KG_FE_SATS, sats + 1, "SATS counts the fourth edge's sample only");
      kgt::expect_read(bench, fe + KG_FE_TIMELINE, (timeline + 1) & 0xFF, "TIMELINE after the release");
      kgt::expect_read(bench, fe + KG_FE_AGC_GAIN, gain, "AGC_GAIN kept");
      uint32_t irq = bench.read(KG_IRQ_STATUS);
      bench.checks.expect(irq & KG_IRQ_FE(band, KG_FE_EVT_BREAK), "band %d BREAK event, IRQ_STATUS 0x%08x", band, irq);
      release_edge[band] = ~0ull;
      port.enabled = true;
    }
  }
}

// A load job fills the snapshot buffer, then a reuse job naming the load job's tag searches
// it. Both results are compared with the model; the reuse job's handoff is refused, because a
// loaded snapshot has no origin on a band timeline.
KG_TEST(sample_load) {
  std::string path = kgt::option("--snapshot");
  std::vector<uint8_t> snapshot = kgt::read_file(path);
  double prn = kgs::truth_number(path + ".json", "prn");
  double delay = kgs::truth_number(path + ".json", "delay_samples");
  if (!bench.checks.expect(snapshot.size() >= 2 * 4096 && !std::isnan(prn) && !std::isnan(delay),
                           "snapshot '%s' with its truth", path.c_str()))
    return;
  bench.power_on();
  bench.mem.set_latency(2, 30);
  bench.mem.set_backpressure(0.7);
  bench.mem.load(kSnapshotBase, snapshot);
  kgt::setup_ring(bench, KG_RING_RESULT, kResultRing, 3, true);
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(static_cast<unsigned>(prn));
  kgt::write_descriptor(bench, 5, desc);
  kgm::AcqSettings settings;
  settings.sched_code = settings.sched_fwd = settings.sched_inv = 0x3;
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_SCHED_CODE, settings.sched_code, "SCHED_CODE");
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_SCHED_FWD, settings.sched_fwd, "SCHED_FWD");
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_SCHED_INV, settings.sched_inv, "SCHED_INV");
  uint32_t timeline = bench.read(KG_FE_BASE(0) + KG_FE_TIMELINE) & 0xFF;

  const unsigned bins = 3, spacing = 500, ms = 2;
  kgm::Job load = kgm::Job::make(0x33, 0, 0, KG_JOB_SRC_LOAD, 5, ms, bins, spacing, 0);
  load.word[4] = kSnapshotBase;
  load.word[5] = ms * 4096 / 16;
  kgm::Job reuse = kgm::Job::make(0x34, 0, 0, KG_JOB_SRC_REUSE, 5, ms, bins, spacing, 0);
  reuse.word[1] |= 0x33u << 16;
  reuse.word[0] |= (9u << 24) | (1u << 31);
  bench.checks.expect(kgt::push_job(bench, load) == kg::RESP_OKAY, "load job push");
  if (!bench.run_until([&] { return bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX) >= 1; }, 600000, "the load job"))
    return;

  uint32_t info = bench.read(KG_RS_BASE + KG_RS_SNAP_INFO);
  bench.checks.expect(info == (0x33u | (timeline << 16) | (1u << 31)),
                      "SNAP_INFO after the load: 0x%08x, expected tag 0x33, band 0, rate 0, generation %u, valid", info,
                      timeline);
  uint32_t status = bench.read(KG_RS_BASE + KG_RS_STATUS);
  bench.checks.expect(KG_RS_STATUS_STATE(status) == 0 && (status & KG_RS_STATUS_SNAP_VALID),
                      "STATUS after the load 0x%08x", status);
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_SNAP_FLAGS_LO, 0, "SNAP_FLAGS_LO after a load");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_SNAP_FLAGS_HI, 0, "SNAP_FLAGS_HI after a load");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_ORIGIN_LO, 0, "ORIGIN_LO after a load");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_ORIGIN_HI, 0, "ORIGIN_HI after a load");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_LOAD_DONE_COUNT, 1, "LOAD_DONE_COUNT");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_CAP_DONE_COUNT, 0, "CAP_DONE_COUNT");

  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);
  bench.checks.expect(kgt::push_job(bench, reuse) == kg::RESP_OKAY, "reuse job push");
  if (!bench.run_until([&] { return bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX) >= 2; }, 600000, "the reuse job"))
    return;
  bench.run(2000);
  kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_WR_INDEX, 2, "two results");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_LOAD_DONE_COUNT, 1, "no second load");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_CAP_DONE_COUNT, 0, "no capture");
  kgm::Record first = kgt::read_record(bench, kResultRing), second = kgt::read_record(bench, kResultRing + 64);
  kgt::expect_record(bench, first, kgm::search_result(load, desc, {}, snapshot, settings), kgm::search_result_mask(),
                     "load result against the model");
  kgm::Record expected = kgm::search_result(reuse, desc, {}, snapshot, settings);
  kgt::expect_record(bench, second, expected, kgm::search_result_mask() & ~1u, "reuse result against the model");
  bench.checks.expect((second[0] & ~(7u << 24)) == (expected[0] & ~(7u << 24)) &&
                          ((second[0] >> 24) & 7) == KG_HO_REFUSED_TIMELINE,
                      "reuse result word 0 0x%08x: handoff refused for the timeline (3), model 0x%08x", second[0],
                      expected[0]);
  bench.checks.expect(second[10] == 0 && second[11] == 0, "reuse of a loaded snapshot has no origin: 0x%08x 0x%08x",
                      second[10], second[11]);
  double error = std::fabs((second[2] & 0xFFFF) - delay);
  bench.checks.expect(std::fmin(error, 4096.0 - error) <= 1.0 && (second[0] & (1u << 19)),
                      "reuse job detects the loaded satellite at %u, truth %.1f", second[2] & 0xFFFF, delay);
  uint32_t irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect(irq & KG_IRQ_ACQ(KG_ACQ_EVT_HANDOFF_REFUSED), "HANDOFF_REFUSED event, IRQ_STATUS 0x%08x", irq);
  uint32_t chan = bench.read(KG_CORR_BASE + KG_CORR_CHAN_STATUS(9));
  bench.checks.expect(!(chan & KG_CORR_ST_SCHEDULED), "channel 9 not started: CHAN_STATUS 0x%08x", chan);
}
