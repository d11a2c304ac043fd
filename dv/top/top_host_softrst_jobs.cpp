#include <algorithm>
#include <cmath>

#include "kg_top_util.h"

namespace {

constexpr uint32_t kRingBase = 0x00640000;
constexpr unsigned kRingLog2 = 3;
constexpr uint32_t kEntries = 1u << kRingLog2;
constexpr uint32_t kSnapshotBase = 0x03800000;
constexpr unsigned kDescriptor = 6;
constexpr uint32_t kRing = KG_RING_BASE(KG_RING_RESULT);

enum class Kind { load, invalid };

struct Pushed {
  kgm::Job job;
  Kind kind = Kind::invalid;
  bool flush_marked = false;
  bool reset_after = false;
  bool must_abort = false;
};

// Job traffic with soft resets, and the result ring read back record by record. Every job
// answered OKAY at its push must appear in exactly one record, in push order.
class Traffic {
 public:
  Traffic(kg::Bench& bench, const std::vector<uint8_t>& snapshot, unsigned prn)
      : bench_(bench), snapshot_(snapshot), desc_(kgm::CodeDescriptor::ca(prn)) {
    load_job_ = kgm::Job::make(0, 0, 0, KG_JOB_SRC_LOAD, kDescriptor, 2, 3, 500, 0);
    load_job_.word[0] |= (1u << 22) | (1u << 23);
    load_job_.word[4] = kSnapshotBase;
    load_job_.word[5] = static_cast<uint32_t>(snapshot.size() / 16);
    kgm::AcqSettings settings;
    settings.sched_code = KG_ACQ_SCHED_CODE_RESET;
    settings.sched_fwd = KG_ACQ_SCHED_FWD_RESET;
    settings.sched_inv = KG_ACQ_SCHED_INV_RESET;
    expected_load_ = kgm::search_result(load_job_, desc_, {}, snapshot, settings);
  }

  kg::Bench& bench_;
  std::vector<uint8_t> snapshot_;
  kgm::CodeDescriptor desc_;
  kgm::Job load_job_;
  kgm::Record expected_load_{};
  std::vector<Pushed> accepted;
  uint32_t checked = 0;
  size_t next_job = 0;
  uint32_t rd_index = 0;
  unsigned next_tag = 1;
  unsigned resets = 0;
  unsigned aborted = 0;
  unsigned completed = 0;
  unsigned loads_cut = 0;

  void setup() {
    kgt::write_descriptor(bench_, kDescriptor, desc_);
  }

  uint8_t push(Kind kind) {
    kgm::Job job = kind == Kind::load ? load_job_ : kgm::Job::make(0, 0, 0, 0, kDescriptor, 1, 0, 100, 0);
    job.word[0] = (job.word[0] & ~0xFFu) | (next_tag & 0xFF);
    next_tag = next_tag % 255 + 1;
    uint8_t resp = kgt::push_job(bench_, job);
    if (resp == kg::RESP_OKAY) accepted.push_back({job, kind, false, false, false});
    return resp;
  }

  // checks every record made visible since the last call; frees space in the ring when asked
  void consume(bool free_space, bool all = false) {
    uint32_t wr_index = bench_.read(kRing + KG_RING_WR_INDEX);
    bench_.checks.expect(wr_index - rd_index <= kEntries, "WR_INDEX %u ran past RD_INDEX %u + %u", wr_index, rd_index,
                         kEntries);
    for (; checked != wr_index; checked++) check_record(checked);
    if (!free_space || wr_index == rd_index) return;
    uint32_t step = all ? wr_index - rd_index : static_cast<uint32_t>(bench_.random.range(1, static_cast<int>(wr_index - rd_index)));
    rd_index += step;
    kgt::write_ok(bench_, kRing + KG_RING_RD_INDEX, rd_index, "RD_INDEX");
  }

  // a record whose tag is not the next job's is matched further on, so that a job without a
  // record is reported once and the records after it are still checked
  void check_record(uint32_t index) {
    kgm::Record seen = kgt::read_record(bench_, kRingBase + 64ull * (index & (kEntries - 1)));
    unsigned status = (seen[0] >> 16) & 7, tag = (seen[0] >> 8) & 0xFF;
    size_t match = next_job;
    while (match < accepted.size() && match < next_job + 200 && accepted[match].job.tag() != tag) match++;
    if (!bench_.checks.expect(match < accepted.size() && accepted[match].job.tag() == tag,
                              "record %u with tag 0x%02x and status %u matches no job accepted after job %zu", index,
                              tag, status, next_job))
      return;
    for (size_t missing = next_job; missing < match; missing++)
      bench_.checks.fail("job %zu, tag 0x%02x, has no record before record %u", missing,
                         accepted[missing].job.tag(), index);
    next_job = match + 1;
    const Pushed& job = accepted[match];
    char what[64];
    std::snprintf(what, sizeof what, "record %u, tag 0x%02x, status %u", index, job.job.tag(), status);
    bool allowed = (status == KG_RES_ABORT_SOFT_RESET && job.reset_after) ||
                   (status == KG_RES_FLUSHED && job.flush_marked) ||
                   (status == KG_RES_DONE && job.kind == Kind::load) ||
                   (status == KG_RES_BAD_JOB && job.kind == Kind::invalid);
    bench_.checks.expect(allowed && (!job.must_abort || status == KG_RES_ABORT_SOFT_RESET),
                         "%s: status not allowed (load %d, flush marked %d, soft reset after the push %d, must abort %d)",
                         what, job.kind == Kind::load, job.flush_marked, job.reset_after, job.must_abort);
    if (status == KG_RES_ABORT_SOFT_RESET) {
      aborted++;
      kgt::expect_record(bench_, seen, kgm::soft_reset_result(job.job), kgm::early_result_mask(), what);
    } else if (status == KG_RES_DONE) {
      completed++;
      kgm::Record expected = expected_load_;
      expected[0] = (expected[0] & ~0xFF00u) | (job.job.tag() << 8);
      kgt::expect_record(bench_, seen, expected, kgm::search_result_mask(), what);
    } else {
      kgt::expect_record(bench_, seen, kgm::early_result(job.job, status), kgm::early_result_mask(), what);
    }
  }

  void flush() {
    uint32_t visible = bench_.read(kRing + KG_RING_WR_INDEX);
    kgt::write_ok(bench_, KG_ACQ_BASE + KG_ACQ_FLUSH, 1, "FLUSH");
    for (size_t i = visible; i < accepted.size(); i++) accepted[i].flush_marked = true;
  }

  // Writes CTRL.SOFT_RST and waits for SOFT_RST_BUSY to clear. hold_cycles > 0 keeps the ring
  // blocked that long first, and release() then unblocks it. must_abort_from marks the pending
  // jobs from that position in the pending list on as ones that must end with status 7.
  void soft_reset(const char* when, uint64_t hold_cycles = 0, const std::function<void()>& release = nullptr,
                  size_t must_abort_from = SIZE_MAX, bool probe = false, bool ring_blocked = true) {
    bench_.write(KG_IRQ_STATUS, KG_IRQ_SOFT_RESET_DONE | KG_IRQ_ACQ(KG_ACQ_EVT_JOB_DONE) | KG_IRQ_RESULT);
    uint32_t visible = bench_.read(kRing + KG_RING_WR_INDEX);
    for (size_t i = visible; i < accepted.size(); i++) {
      accepted[i].reset_after = true;
      if (i - visible >= must_abort_from) accepted[i].must_abort = true;
    }
    size_t pending = accepted.size() - visible;
    uint32_t host_status = bench_.read(KG_STATUS);
    loads_cut += (host_status & KG_STATUS_LOAD_BUSY) ? 1 : 0;
    unsigned aborted_before = aborted;
    resets++;
    kgt::write_ok(bench_, KG_CTRL, KG_CTRL_SOFT_RST, "CTRL.SOFT_RST");

    // a push while the soft reset runs is refused
    if (probe) {
      uint8_t resp = bench_.write(KG_ACQ_BASE + KG_ACQ_JOB_PUSH, 1);
      uint32_t status = bench_.read(KG_STATUS);
      bench_.checks.expect(!(status & KG_STATUS_SOFT_RST_BUSY) || resp == kg::RESP_SLVERR,
                           "%s: push during the soft reset answered %u, STATUS 0x%08x after it", when, resp, status);
      bench_.checks.expect(status & KG_STATUS_SOFT_RST_BUSY,
                           "%s: SOFT_RST_BUSY still set after the probe push with the ring blocked or jobs queued", when);
    }

    if (hold_cycles) {
      uint32_t wr_before = bench_.read(kRing + KG_RING_WR_INDEX);
      bench_.run(hold_cycles);
      uint32_t status = bench_.read(KG_STATUS);
      bench_.checks.expect(status & KG_STATUS_SOFT_RST_BUSY,
                           "%s: SOFT_RST_BUSY holds while the result ring is blocked, STATUS 0x%08x", when, status);
      if (ring_blocked) kgt::expect_read(bench_, kRing + KG_RING_WR_INDEX, wr_before, "WR_INDEX of the blocked ring");
      if (release) release();
    }

    uint64_t end = bench_.cycle() + 400000;
    bool done = false;
    while (bench_.cycle() < end) {
      consume(true, bench_.random.chance(0.5));
      if (!(bench_.read(KG_STATUS) & KG_STATUS_SOFT_RST_BUSY)) {
        done = true;
        break;
      }
      bench_.run(bench_.random.range(20, 400));
    }
    if (!bench_.checks.expect(done, "%s: SOFT_RST_BUSY cleared within 400,000 cycles", when)) return;

    // every job accepted before the soft reset has its record, and the units start afresh
    uint32_t wr_index = bench_.read(kRing + KG_RING_WR_INDEX);
    bench_.checks.expect(wr_index == accepted.size(), "%s: WR_INDEX %u after the soft reset, %zu jobs accepted", when,
                         wr_index, accepted.size());
    consume(true, true);
    uint32_t irq = bench_.read(KG_IRQ_STATUS);
    bench_.checks.expect(irq & KG_IRQ_SOFT_RESET_DONE, "%s: SOFT_RESET_DONE, IRQ_STATUS 0x%08x", when, irq);
    bench_.checks.expect(aborted == aborted_before || (irq & KG_IRQ_ACQ(KG_ACQ_EVT_JOB_DONE)),
                         "%s: JOB_DONE raised for the status 7 results, IRQ_STATUS 0x%08x", when, irq);
    kgt::expect_read(bench_, KG_ACQ_BASE + KG_ACQ_JOBS_IN, 0, "JOBS_IN after the soft reset");
    kgt::expect_read(bench_, KG_ACQ_BASE + KG_ACQ_STATUS, 0, "acquisition STATUS after the soft reset");
    std::printf("host_softrst_jobs: %s: %zu jobs pending, %u ended with status 7, load busy %d\n", when, pending,
                aborted - aborted_before, (host_status & KG_STATUS_LOAD_BUSY) ? 1 : 0);
    setup();
  }

  bool wait_visible(uint32_t count, uint64_t max_cycles, const char* what) {
    return bench_.run_until([&] { return bench_.read(kRing + KG_RING_WR_INDEX) >= count; }, max_cycles, what);
  }
};

}  // namespace

// Soft resets at chosen and random points of job traffic: a load job cut in each phase (in
// its load, search, dwell, chirp stage and with its result offered), a load with its read
// bursts held, a full queue with and without FLUSH, the result ring full, stopped by SLVERR
// and disabled, and random pushes, flushes and ring reads. Every job answered OKAY at its
// push must appear in exactly one record, in push order; a status 7 record only after a soft
// reset, the others as the model gives them. Jobs queued behind a blocked ring or a load in
// progress must end with status 7.
KG_TEST(host_softrst_jobs) {
  std::string path = kgt::option("--snapshot");
  std::vector<uint8_t> snapshot = kgt::read_file(path);
  if (!bench.checks.expect(snapshot.size() == 16 * 4096, "16 ms snapshot '%s'", path.c_str())) return;
  std::vector<uint8_t> bytes = kgt::read_file(path + ".json");
  std::string text(bytes.begin(), bytes.end());
  size_t at = text.find("\"prn\"");
  unsigned prn = at == std::string::npos ? 0 : static_cast<unsigned>(std::atoi(text.c_str() + text.find(':', at) + 1));
  if (!bench.checks.expect(prn >= 1 && prn <= 32, "satellite %u in the truth file", prn)) return;

  bench.power_on();
  bench.mem.set_latency(1, 30);
  bench.mem.set_backpressure(0.8);
  bench.mem.load(kSnapshotBase, snapshot);
  kgt::setup_ring(bench, KG_RING_RESULT, kRingBase, kRingLog2, true);
  Traffic traffic(bench, snapshot, prn);
  traffic.setup();
  bench.checks.expect(traffic.expected_load_[0] & (1u << 21), "the model's load job runs its chirp stage: 0x%08x",
                      traffic.expected_load_[0]);

  // a whole job first, for its length
  uint64_t start = bench.cycle();
  traffic.push(Kind::load);
  if (!traffic.wait_visible(1, 600000, "the first load job's result")) return;
  uint64_t length = bench.cycle() - start;
  traffic.consume(true, true);
  std::printf("host_softrst_jobs: a load job took %llu cycles to its visible result\n",
              static_cast<unsigned long long>(length));

  // one job cut at each fraction of its length
  const double fractions[] = {0.0, 0.02, 0.06, 0.15, 0.3, 0.45, 0.6, 0.75, 0.9, 0.97, 0.995};
  for (double fraction : fractions) {
    traffic.push(Kind::load);
    bench.run(static_cast<uint64_t>(fraction * static_cast<double>(length)));
    char when[48];
    std::snprintf(when, sizeof when, "load job at %.3f of its length", fraction);
    traffic.soft_reset(when);
  }

  // the load's read bursts held after 100 beats
  bench.mem.r_beat_stop = static_cast<int64_t>(bench.mem.r_beats + 100);
  traffic.push(Kind::load);
  bench.run_until([&] { return bench.mem.r_beats == static_cast<uint64_t>(bench.mem.r_beat_stop); }, 40000,
                  "100 read beats");
  bench.run(50);
  traffic.accepted.back().must_abort = true;
  traffic.soft_reset("load with held read bursts", 2000, [&] { bench.mem.r_beat_stop = -1; }, SIZE_MAX, false, false);

  // a full queue behind a load, without and with FLUSH
  for (int with_flush = 0; with_flush < 2; with_flush++) {
    traffic.push(Kind::load);
    unsigned pushes = 1;
    while (pushes < 40 && traffic.push(Kind::invalid) == kg::RESP_OKAY) pushes++;
    uint32_t status = bench.read(KG_ACQ_BASE + KG_ACQ_STATUS);
    bench.checks.expect((status & KG_ACQ_STATUS_FULL) && pushes == 33, "queue full after %u pushes, STATUS 0x%08x",
                        pushes, status);
    if (with_flush) traffic.flush();
    traffic.soft_reset(with_flush ? "full queue after FLUSH" : "full queue", 0, nullptr, 0, true);
  }

  // the result ring full with results waiting
  for (unsigned i = 0; i < kEntries + 6; i++) traffic.push(Kind::invalid);
  bench.run_until([&] { return bench.read(kRing + KG_RING_WR_INDEX) - traffic.rd_index == kEntries; }, 20000,
                  "a full result ring");
  traffic.consume(false);
  traffic.soft_reset("result ring full", 3000, [&] { traffic.consume(true, true); }, 1, true);

  // the ring stopped by SLVERR on its next entry, then restarted
  kg::MemFault fault;
  fault.lo = kRingBase + 64ull * (traffic.checked & (kEntries - 1));
  fault.hi = fault.lo + 63;
  bench.mem.faults.push_back(fault);
  for (unsigned i = 0; i < 6; i++) traffic.push(Kind::invalid);
  bench.run_until([&] { return bench.read(kRing + KG_RING_STATUS) & KG_RING_STATUS_STOPPED; }, 20000,
                  "the ring stopped");
  traffic.soft_reset("result ring stopped by SLVERR", 3000, [&] {
    bench.mem.faults.clear();
    bench.write(KG_IRQ_STATUS, KG_IRQ_RES_RING_ERR);
    kgt::write_ok(bench, kRing + KG_RING_CTRL, KG_RING_CTRL_ENABLE | KG_RING_CTRL_RESTART, "ring restart");
  }, 2, true);

  // the ring disabled
  kgt::write_ok(bench, kRing + KG_RING_CTRL, 0, "ring disable");
  traffic.push(Kind::load);
  for (unsigned i = 0; i < 4; i++) traffic.push(Kind::invalid);
  bench.run(200);
  traffic.soft_reset("result ring disabled", 3000,
                     [&] { kgt::write_ok(bench, kRing + KG_RING_CTRL, KG_RING_CTRL_ENABLE, "ring enable"); }, 0, true);

  // random traffic, with a soft reset at a random point in most rounds
  for (unsigned round = 0; round < 12; round++) {
    unsigned jobs = static_cast<unsigned>(bench.random.range(0, 6));
    for (unsigned j = 0; j < jobs; j++) traffic.push(bench.random.chance(0.4) ? Kind::load : Kind::invalid);
    uint64_t wait = static_cast<uint64_t>(bench.random.uniform() * static_cast<double>(length));
    uint64_t until = bench.cycle() + wait;
    while (bench.cycle() < until) {
      traffic.consume(bench.random.chance(0.7));
      if (bench.random.chance(0.05)) traffic.flush();
      bench.run(std::min<uint64_t>(until - bench.cycle(), static_cast<uint64_t>(bench.random.range(50, 3000))));
    }
    if (round % 4 != 3) {
      char when[32];
      std::snprintf(when, sizeof when, "random round %u", round);
      traffic.soft_reset(when);
    }
  }

  // traffic after the last soft reset ends without status 7
  uint64_t end = bench.cycle() + 40 * length;
  while (traffic.next_job < traffic.accepted.size() && bench.cycle() < end) {
    traffic.consume(true, true);
    bench.run(500);
  }
  traffic.push(Kind::load);
  traffic.wait_visible(static_cast<uint32_t>(traffic.accepted.size()), 4 * length, "a load job after the soft resets");
  traffic.consume(true, true);
  bench.checks.expect(traffic.checked == traffic.accepted.size() && traffic.next_job == traffic.accepted.size(),
                      "%u records for %zu accepted jobs", traffic.checked, traffic.accepted.size());
  bench.checks.expect(traffic.loads_cut > 0, "a soft reset met a load in progress (%u)", traffic.loads_cut);
  bench.run(2000);
  bench.checks.expect(bench.mem.idle(), "memory idle at the end");
  std::printf("host_softrst_jobs: %u soft resets, %zu jobs, %u records of status 7, %u completed searches, %u soft "
              "resets during a load\n",
              traffic.resets, traffic.accepted.size(), traffic.aborted, traffic.completed, traffic.loads_cut);
}
