#include <map>

#include "kg_top_util.h"

namespace {

constexpr uint32_t kBase = 0x00340000;
constexpr unsigned kLog2 = 2;
constexpr unsigned kJobs = 60;

kgm::Job invalid_job(unsigned tag) { return kgm::Job::make(tag & 0xFF, 0, 0, 0, 0, 1, 0, 100, 0); }

}  // namespace

// Results of invalid jobs, which end at once, through a four-entry result ring under random
// latency, backpressure, reordered IDs and random SLVERR and DECERR answers. The host pushes
// jobs while the queue has room, consumes records with random RD_INDEX steps and restarts
// the ring after each stop. Every job must end with exactly one visible record, in order, and
// a failed record is written again at its own index after the restart.
KG_TEST(host_results) {
  bench.power_on();
  bench.mem.set_latency(1, 30);
  bench.mem.set_backpressure(0.6);
  bench.mem.reorder_ids = true;
  bench.mem.write_error_chance = 0.12;
  bench.lite.bready_chance = 0.7;
  bench.lite.rready_chance = 0.7;
  kgt::setup_ring(bench, KG_RING_RESULT, kBase, kLog2, true);
  const uint32_t ring = KG_RING_BASE(KG_RING_RESULT);
  const uint32_t entries = 1u << kLog2;

  unsigned pushed = 0, stops = 0, full_seen = 0;
  uint32_t rd_index = 0, checked = 0;
  uint64_t end = bench.cycle() + 3000000;
  while ((checked < kJobs) && bench.cycle() < end && bench.checks.failed < 30) {
    // keep the queue topped up
    uint32_t jobs_done = bench.read(KG_ACQ_BASE + KG_ACQ_JOBS_DONE);
    while (pushed < kJobs && pushed - jobs_done < 20 && bench.random.chance(0.7)) {
      uint8_t resp = kgt::push_job(bench, invalid_job(0x20 + pushed));
      bench.checks.expect(resp == kg::RESP_OKAY, "push of job %u answered %u", pushed, resp);
      pushed++;
    }

    // a stopped ring: the error code, the interrupt, the index of the failed record
    uint32_t status = bench.read(ring + KG_RING_STATUS);
    uint32_t wr_index = bench.read(ring + KG_RING_WR_INDEX);
    if (status & KG_RING_STATUS_STOPPED) {
      stops++;
      const kg::WriteRecord* failed = nullptr;
      for (const kg::WriteRecord& write : bench.mem.writes)
        if (write.id == 0 && write.resp != kg::RESP_OKAY) failed = &write;
      if (bench.checks.expect(failed != nullptr, "ring stopped without an error response")) {
        bench.checks.expect(KG_RING_STATUS_RESP(status) == failed->resp, "STATUS error code %u, the memory answered %u",
                            KG_RING_STATUS_RESP(status), failed->resp);
        bench.checks.expect(failed->addr == kBase + 64ull * (wr_index & (entries - 1)),
                            "failed record at 0x%llx, WR_INDEX %u", static_cast<unsigned long long>(failed->addr),
                            wr_index);
      }
      uint32_t irq = bench.read(KG_IRQ_STATUS);
      bench.checks.expect(irq & KG_IRQ_RES_RING_ERR, "RES_RING_ERR with a stopped ring, IRQ_STATUS 0x%08x", irq);
      bench.run(bench.random.range(0, 400));
      kgt::expect_read(bench, ring + KG_RING_WR_INDEX, wr_index, "a stopped ring's WR_INDEX holds");
      bench.write(KG_IRQ_STATUS, KG_IRQ_RES_RING_ERR);
      kgt::write_ok(bench, ring + KG_RING_CTRL, KG_RING_CTRL_ENABLE | KG_RING_CTRL_RESTART, "restart");
    }

    // a full ring says so and takes nothing more
    if (wr_index - rd_index == entries) {
      full_seen++;
      status = bench.read(ring + KG_RING_STATUS);
      bench.checks.expect(status & KG_RING_STATUS_FULL, "STATUS.FULL with WR_INDEX %u and RD_INDEX %u: 0x%08x",
                          wr_index, rd_index, status);
    }
    bench.checks.expect(wr_index - rd_index <= entries, "WR_INDEX %u ran past RD_INDEX %u + %u", wr_index, rd_index,
                        entries);

    // consume part of what is visible
    if (wr_index != checked) {
      for (; checked != wr_index && checked < kJobs; checked++) {
        kgm::Record seen = kgt::read_record(bench, kBase + 64ull * (checked & (entries - 1)));
        char what[40];
        std::snprintf(what, sizeof what, "record %u", checked);
        kgt::expect_record(bench, seen, kgm::early_result(invalid_job(0x20 + checked), KG_RES_BAD_JOB),
                           kgm::early_result_mask(), what);
      }
    }
    if (wr_index != rd_index && bench.random.chance(0.6)) {
      rd_index += static_cast<uint32_t>(bench.random.range(1, static_cast<int>(wr_index - rd_index)));
      kgt::write_ok(bench, ring + KG_RING_RD_INDEX, rd_index, "RD_INDEX");
    }
    bench.run(bench.random.range(0, 300));
  }
  bench.mem.write_error_chance = 0.0;
  bench.run(2000);

  // exactly one result per job
  kgt::expect_read(bench, ring + KG_RING_WR_INDEX, kJobs, "WR_INDEX after every job");
  kgt::expect_read(bench, KG_ACQ_BASE + KG_ACQ_JOBS_IN, kJobs, "JOBS_IN");
  kgt::expect_read(bench, KG_ACQ_BASE + KG_ACQ_JOBS_DONE, kJobs, "JOBS_DONE");
  kgt::expect_read(bench, ring + KG_RING_DROPS, 0, "result ring DROPS");
  bench.checks.expect(checked == kJobs, "records checked %u of %u", checked, kJobs);

  // each failed write is followed on the ring by the same record at the same address
  std::vector<const kg::WriteRecord*> writes = kgt::ring_writes(bench, kBase, kLog2);
  unsigned okay = 0, failed = 0, slverr = 0;
  for (size_t i = 0; i < writes.size(); i++) {
    if (writes[i]->resp == kg::RESP_OKAY) {
      okay++;
      continue;
    }
    failed++;
    slverr += writes[i]->resp == kg::RESP_SLVERR ? 1 : 0;
    if (!bench.checks.expect(i + 1 < writes.size(), "a failed record was never written again")) continue;
    bench.checks.expect(writes[i + 1]->addr == writes[i]->addr && writes[i + 1]->data == writes[i]->data,
                        "record after the failed write at 0x%llx: written at 0x%llx, same data %d",
                        static_cast<unsigned long long>(writes[i]->addr),
                        static_cast<unsigned long long>(writes[i + 1]->addr), writes[i + 1]->data == writes[i]->data);
  }
  bench.checks.expect(okay == kJobs, "%u records written with OKAY, expected %u", okay, kJobs);
  bench.checks.expect(failed == stops && failed >= 2, "%u error responses and %u stops (at least two needed)", failed,
                      stops);
  bench.checks.expect(slverr > 0 && slverr < failed, "both SLVERR (%u) and DECERR (%u) met", slverr, failed - slverr);
  bench.checks.expect(full_seen > 0, "the ring was seen full");
  // an RD_INDEX ahead of WR_INDEX leaves the occupancy as it stands, so the ring is seen full
  kgt::write_ok(bench, ring + KG_RING_RD_INDEX, kJobs + 5, "RD_INDEX ahead of WR_INDEX");
  bench.run(20);
  uint32_t status = bench.read(ring + KG_RING_STATUS);
  bench.checks.expect(status == KG_RING_STATUS_FULL, "STATUS 0x%08x with RD_INDEX ahead of WR_INDEX, expected FULL",
                      status);
  kgt::push_job(bench, invalid_job(0x20 + kJobs));
  bench.run(3000);
  kgt::expect_read(bench, ring + KG_RING_WR_INDEX, kJobs, "no record while RD_INDEX is ahead");
  kgt::write_ok(bench, ring + KG_RING_RD_INDEX, kJobs, "RD_INDEX back to WR_INDEX");
  bench.run_until([&] { return bench.read(ring + KG_RING_WR_INDEX) == kJobs + 1; }, 20000, "the held record");
  kgm::Record last = kgt::read_record(bench, kBase + 64ull * (kJobs & (entries - 1)));
  kgt::expect_record(bench, last, kgm::early_result(invalid_job(0x20 + kJobs), KG_RES_BAD_JOB),
                     kgm::early_result_mask(), "record held while RD_INDEX was ahead");
  std::printf("host_results: %u jobs, %u error responses, full seen %u times\n", kJobs, failed, full_seen);
}
