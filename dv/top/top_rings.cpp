#include "kg_top_util.h"

namespace {

constexpr uint32_t kBase = 0x00300000;

struct ResultRing {
  kg::Bench& bench;
  kgm::HostModel model;
  std::vector<kgm::Job> pushed;
  unsigned size_log2;

  ResultRing(kg::Bench& b, unsigned size) : bench(b), model(kgt::build()), size_log2(size) {}

  void push(unsigned tag) {
    kgm::Job job = kgm::Job::make(tag & 0xFF, 0, 0, 0, 0, 1, 0, 100, 0);
    uint8_t resp = kgt::push_job(bench, job);
    bench.checks.expect(resp == kg::RESP_OKAY, "push of job %u answered %u", tag, resp);
    if (resp == kg::RESP_OKAY) pushed.push_back(job);
  }

  uint32_t wr_index() { return bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX); }

  // the entry of record i holds the result of the i-th pushed job
  void check_entry(uint32_t index, const char* what) {
    kgm::Record seen = kgt::read_record(bench, kBase + 64ull * (index & ((1u << size_log2) - 1)));
    if (!bench.checks.expect(index < pushed.size(), "%s: record %u without a job", what, index)) return;
    kgt::expect_record(bench, seen, kgm::early_result(pushed[index], KG_RES_BAD_JOB), kgm::early_result_mask(), what);
    bench.checks.expect(seen[9] > 0 && seen[9] < 2000, "%s: word 9 (job cycles) %u", what, seen[9]);
  }

  bool settle(uint32_t expected_wr, uint64_t max_cycles = 40000) {
    return bench.run_until([&] { return wr_index() == expected_wr; }, max_cycles, "WR_INDEX");
  }
};

}  // namespace

KG_TEST(rings) {
  bench.power_on();
  bench.mem.set_latency(1, 25);
  bench.mem.set_backpressure(0.7);
  bench.mem.reorder_ids = true;

  // fill a four-entry ring: four records, then the controller holds the fifth result
  ResultRing ring(bench, 2);
  kgt::setup_ring(bench, KG_RING_RESULT, kBase, 2, true);
  for (unsigned tag = 1; tag <= 6; tag++) ring.push(tag);
  ring.settle(4);
  bench.run(3000);
  kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_WR_INDEX, 4, "WR_INDEX of a full ring");
  uint32_t status = bench.read(KG_RING_BASE(0) + KG_RING_STATUS);
  bench.checks.expect(status == KG_RING_STATUS_FULL, "ring STATUS of a full ring: 0x%08x", status);
  uint32_t acq = bench.read(KG_ACQ_BASE + KG_ACQ_STATUS);
  bench.checks.expect((acq & KG_ACQ_STATUS_BUSY) && KG_ACQ_STATUS_DEPTH(acq) == 1,
                      "acquisition held by the full ring: STATUS 0x%08x, expected BUSY and depth 1", acq);
  for (uint32_t i = 0; i < 4; i++) ring.check_entry(i, "first lap");
  bench.checks.expect(bench.read(KG_IRQ_STATUS) & KG_IRQ_RESULT, "IRQ RESULT after results");
  kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_DROPS, 0, "result ring DROPS");

  // consume two: the ring wraps and takes the two held results
  kgt::write_ok(bench, KG_RING_BASE(0) + KG_RING_RD_INDEX, 2, "RD_INDEX");
  ring.settle(6);
  for (uint32_t i = 4; i < 6; i++) ring.check_entry(i, "wrapped");
  kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_STATUS, KG_RING_STATUS_FULL, "full again");
  kgt::expect_read(bench, KG_ACQ_BASE + KG_ACQ_STATUS, 0, "queue empty");
  kgt::expect_read(bench, KG_ACQ_BASE + KG_ACQ_JOBS_DONE, 6, "JOBS_DONE");
  kgt::write_ok(bench, KG_RING_BASE(0) + KG_RING_RD_INDEX, 6, "RD_INDEX");

  // a disabled ring holds the result until it is enabled
  kgt::write_ok(bench, KG_RING_BASE(0) + KG_RING_CTRL, 0, "ring disable");
  ring.push(7);
  bench.run(5000);
  kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_WR_INDEX, 6, "disabled ring takes no record");
  kgt::write_ok(bench, KG_RING_BASE(0) + KG_RING_CTRL, KG_RING_CTRL_ENABLE, "ring enable");
  ring.settle(7);
  ring.check_entry(6, "after enable");

  // error responses stop the ring and the same record is written again at the same index
  const uint8_t errors[] = {kg::RESP_SLVERR, kg::RESP_DECERR};
  uint32_t next = 7;
  for (uint8_t error : errors) {
    bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);
    uint64_t slot = kBase + 64ull * (next & 3);
    bench.mem.faults.push_back({slot, slot + 64, error, true, false, 1});
    ring.push(next + 1);
    bench.run_until([&] { return bench.read(KG_RING_BASE(0) + KG_RING_STATUS) & KG_RING_STATUS_STOPPED; }, 20000,
                    "ring STOPPED");
    status = bench.read(KG_RING_BASE(0) + KG_RING_STATUS);
    bench.checks.expect(KG_RING_STATUS_RESP(status) == error, "STATUS error code %u, expected %u",
                        KG_RING_STATUS_RESP(status), error);
    kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_WR_INDEX, next, "WR_INDEX after an error");
    uint32_t irq = bench.read(KG_IRQ_STATUS);
    bench.checks.expect((irq & KG_IRQ_RES_RING_ERR) && !(irq & KG_IRQ_RESULT), "IRQ after an error: 0x%08x", irq);
    ring.push(next + 2);
    bench.run(5000);
    kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_WR_INDEX, next, "stopped ring takes no record");
    kgt::write_ok(bench, KG_RING_BASE(0) + KG_RING_CTRL, KG_RING_CTRL_ENABLE | KG_RING_CTRL_RESTART, "restart");
    ring.settle(next + 2);
    ring.check_entry(next, "rewritten after restart");
    ring.check_entry(next + 1, "after restart");
    kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_STATUS, 0, "STATUS after restart");
    unsigned writes_at_slot = 0;
    for (const kg::WriteRecord& write : bench.mem.writes) writes_at_slot += write.addr == slot ? 1 : 0;
    bench.checks.expect(writes_at_slot >= 2, "the failed record was written again at its slot");
    next += 2;
    kgt::write_ok(bench, KG_RING_BASE(0) + KG_RING_RD_INDEX, next, "RD_INDEX");
  }

  // full queue: with the ring disabled, one job is held and 32 more fill the queue
  kgt::write_ok(bench, KG_RING_BASE(0) + KG_RING_SIZE, 6, "SIZE 64");
  kgt::write_ok(bench, KG_RING_BASE(0) + KG_RING_CTRL, 0, "ring disable");
  ResultRing queue_ring(bench, 6);
  queue_ring.pushed.assign(ring.pushed.begin(), ring.pushed.end());
  for (unsigned i = 0; i < 33; i++) queue_ring.push(0x40 + i);
  bench.run(200);
  uint32_t jobs_in = bench.read(KG_ACQ_BASE + KG_ACQ_JOBS_IN);
  acq = bench.read(KG_ACQ_BASE + KG_ACQ_STATUS);
  bench.checks.expect(KG_ACQ_STATUS_DEPTH(acq) == 32 && (acq & KG_ACQ_STATUS_FULL) && (acq & KG_ACQ_STATUS_BUSY),
                      "queue full: STATUS 0x%08x", acq);
  kgm::Job extra = kgm::Job::make(0x99, 0, 0, 0, 0, 1, 0, 100, 0);
  uint8_t resp = kgt::push_job(bench, extra);
  bench.checks.expect(resp == kg::RESP_SLVERR, "push into a full queue answered %u, expected SLVERR", resp);
  kgt::expect_read(bench, KG_ACQ_BASE + KG_ACQ_JOBS_IN, jobs_in, "JOBS_IN unchanged by a refused push");
  bench.checks.expect(bench.read(KG_IRQ_STATUS) & KG_IRQ_ACQ(KG_ACQ_EVT_QUEUE_FULL), "QUEUE_FULL event");

  // flush: the held job ends as itself, the 32 queued ones as flushed
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_FLUSH, 1, "FLUSH");
  bench.checks.expect(bench.read(KG_ACQ_BASE + KG_ACQ_STATUS) & KG_ACQ_STATUS_FLUSHING, "FLUSHING after FLUSH");
  kgt::write_ok(bench, KG_RING_BASE(0) + KG_RING_CTRL, KG_RING_CTRL_ENABLE, "ring enable");
  queue_ring.settle(next + 33, 200000);
  bench.run(500);
  for (unsigned i = 0; i < 33; i++) {
    uint32_t index = next + i;
    kgm::Record seen = kgt::read_record(bench, kBase + 64ull * (index & 63));
    unsigned status_expected = i == 0 ? KG_RES_BAD_JOB : KG_RES_FLUSHED;
    kgt::expect_record(bench, seen, kgm::early_result(queue_ring.pushed[index], status_expected),
                       kgm::early_result_mask(), i == 0 ? "held job" : "flushed job");
  }
  acq = bench.read(KG_ACQ_BASE + KG_ACQ_STATUS);
  bench.checks.expect(acq == 0, "queue empty after the flush: STATUS 0x%08x", acq);
  bench.checks.expect(bench.read(KG_IRQ_STATUS) & KG_IRQ_ACQ(KG_ACQ_EVT_FLUSH_DONE), "FLUSH_DONE event");
  uint32_t done = bench.read(KG_ACQ_BASE + KG_ACQ_JOBS_DONE);
  jobs_in = bench.read(KG_ACQ_BASE + KG_ACQ_JOBS_IN);
  bench.checks.expect(done == jobs_in && jobs_in == next + 33, "one result per job: JOBS_IN %u, JOBS_DONE %u", jobs_in,
                      done);

  // every record of the ring was written once with OKAY, except the two that failed and were rewritten
  unsigned okay = 0, failed = 0;
  for (const kg::WriteRecord* write : kgt::ring_writes(bench, kBase, 6)) (write->resp == kg::RESP_OKAY ? okay : failed)++;
  bench.checks.expect(okay == next + 33 && failed == 2, "record writes: %u OKAY, %u failed", okay, failed);
}
