#include <algorithm>

#include "kg_top_util.h"

namespace {

constexpr uint32_t kRingBase = 0x00580000;
constexpr uint32_t kSnapshotBase = 0x03400000;
constexpr uint32_t kLead = 7;
constexpr uint32_t kLeadReset = 2;

kgm::Job invalid_job(unsigned tag) { return kgm::Job::make(tag & 0xFF, 0, 0, 0, 0, 1, 0, 100, 0); }

struct UnitRead {
  uint64_t cycle;
  uint8_t resp;
  uint32_t data;
};

// The first cycle in which the interrupt output shows SOFT_RESET_DONE, with only that bit
// enabled; IRQ_STATUS was set one cycle earlier.
struct DoneWatch {
  uint64_t irq_cycle = 0;
};

// Issues a soft reset while the memory holds back the DMA engine, then lets it go. Until the
// interrupt shows SOFT_RESET_DONE, back-to-back reads of HO_LEAD (written to 7, reset value 2)
// see the unit window answer normally during the drain, SLVERR while the units are held and
// the reset value from the first answer after the release. No burst is issued after the
// write of CTRL.SOFT_RST until the reset is done, every accepted burst is completed and
// answered, and the reset step of 16 cycles follows the last response.
void soft_reset_held(kg::Bench& bench, const char* when, const std::function<void()>& release_memory,
                     const std::function<bool()>& held) {
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_HO_LEAD, kLead, "HO_LEAD");
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);
  kgt::write_ok(bench, KG_IRQ_ENABLE, KG_IRQ_SOFT_RESET_DONE, "IRQ_ENABLE");
  DoneWatch watch;
  bench.core_monitors.push_back([&bench, &watch] {
    if (!watch.irq_cycle && bench.top->irq) watch.irq_cycle = bench.cycle();
  });

  size_t aw_before = bench.mem.aw_handshakes.size();
  size_t ar_before = bench.mem.ar_handshakes.size();
  int ctrl = bench.lite.push_write(KG_CTRL, KG_CTRL_SOFT_RST);
  bench.wait_op(ctrl);
  uint64_t ctrl_cycle = bench.lite.ops[ctrl].response_cycle;
  bench.checks.expect(bench.lite.ops[ctrl].resp == kg::RESP_OKAY, "%s: CTRL.SOFT_RST answered %u", when,
                      bench.lite.ops[ctrl].resp);

  // the drain waits on the held burst, and the units still answer
  uint32_t status = bench.read(KG_STATUS);
  bench.checks.expect(status & KG_STATUS_SOFT_RST_BUSY, "%s: SOFT_RST_BUSY after the write, STATUS 0x%08x", when,
                      status);
  bench.run(300);
  status = bench.read(KG_STATUS);
  bench.checks.expect(held() && (status & KG_STATUS_SOFT_RST_BUSY) && !watch.irq_cycle,
                      "%s: the soft reset waits for the held memory, STATUS 0x%08x", when, status);
  kgt::expect_read(bench, KG_ACQ_BASE + KG_ACQ_HO_LEAD, kLead, "unit register during the drain");
  kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_ADDR, kRingBase, "ring BASE during the drain");

  // let the memory go, and read the unit window back to back until the reset is done
  release_memory();
  std::vector<UnitRead> reads;
  uint64_t end = bench.cycle() + 20000;
  while (bench.cycle() < end && (!watch.irq_cycle || bench.cycle() < watch.irq_cycle + 40)) {
    int id = bench.lite.push_read(KG_ACQ_BASE + KG_ACQ_HO_LEAD);
    if (!bench.wait_op(id, 200)) break;
    reads.push_back({bench.lite.ops[id].accept_cycle, bench.lite.ops[id].resp, bench.lite.ops[id].rdata});
  }
  bench.core_monitors.pop_back();
  if (!bench.checks.expect(watch.irq_cycle != 0, "%s: SOFT_RESET_DONE within 20,000 cycles", when)) return;

  // answers: 7 OKAY, then SLVERR, then 2 OKAY
  unsigned phase = 0, refused = 0;
  bool order_ok = true;
  for (const UnitRead& read : reads) {
    bool before = read.resp == kg::RESP_OKAY && read.data == kLead;
    bool held_answer = read.resp == kg::RESP_SLVERR;
    bool after = read.resp == kg::RESP_OKAY && read.data == kLeadReset;
    if (phase == 0 && held_answer) phase = 1;
    if (phase <= 1 && after) phase = 2;
    refused += held_answer ? 1 : 0;
    bool fits = (phase == 0 && before) || (phase == 1 && held_answer) || (phase == 2 && after);
    if (!fits && order_ok) {
      bench.checks.fail("%s: HO_LEAD read accepted @%llu answered resp %u data %u in step %u", when,
                        static_cast<unsigned long long>(read.cycle), read.resp, read.data, phase);
      order_ok = false;
    }
  }
  bench.checks.expect(order_ok && refused > 0 && phase == 2 && !reads.empty() && reads.back().data == kLeadReset,
                      "%s: %zu unit reads, %u refused while the units were held, reset value read after", when,
                      reads.size(), refused);

  // The abort step writes the status 7 records and lets a load go on, and it ends once the
  // result buffer is empty, that is one cycle after the last result record's OKAY response.
  // From two cycles after that response the drain must issue nothing.
  uint64_t done_cycle = watch.irq_cycle - 1;
  uint64_t abort_end = ctrl_cycle;
  for (const kg::WriteRecord& write : bench.mem.writes) {
    if (write.id != KG_RING_RESULT || write.b_cycle <= ctrl_cycle || write.b_cycle >= done_cycle) continue;
    // the response is taken at the first B handshake from the cycle it was ready
    uint64_t taken = UINT64_MAX;
    for (uint64_t cycle : bench.mem.b_handshakes)
      if (cycle >= write.b_cycle) taken = std::min(taken, cycle);
    abort_end = std::max(abort_end, (taken == UINT64_MAX ? write.b_cycle : taken) + 2);
  }
  for (size_t i = aw_before; i < bench.mem.aw_handshakes.size(); i++)
    bench.checks.expect(bench.mem.aw_handshakes[i] <= abort_end || bench.mem.aw_handshakes[i] >= done_cycle,
                        "%s: write burst issued @%llu during the drain (@%llu to @%llu)", when,
                        static_cast<unsigned long long>(bench.mem.aw_handshakes[i]),
                        static_cast<unsigned long long>(abort_end), static_cast<unsigned long long>(done_cycle));
  for (size_t i = ar_before; i < bench.mem.ar_handshakes.size(); i++)
    bench.checks.expect(bench.mem.ar_handshakes[i] <= abort_end || bench.mem.ar_handshakes[i] >= done_cycle,
                        "%s: read burst issued @%llu during the drain (@%llu to @%llu)", when,
                        static_cast<unsigned long long>(bench.mem.ar_handshakes[i]),
                        static_cast<unsigned long long>(abort_end), static_cast<unsigned long long>(done_cycle));
  uint64_t last_response = 0;
  for (uint64_t cycle : bench.mem.b_handshakes)
    if (cycle < done_cycle) last_response = std::max(last_response, cycle);
  for (uint64_t cycle : bench.mem.r_handshakes)
    if (cycle < done_cycle) last_response = std::max(last_response, cycle);
  bench.checks.expect(done_cycle >= last_response + 16,
                      "%s: SOFT_RESET_DONE set @%llu, the last response of the drain @%llu, so the 16-cycle reset "
                      "step did not follow the drain",
                      when, static_cast<unsigned long long>(done_cycle), static_cast<unsigned long long>(last_response));
  status = bench.read(KG_STATUS);
  bench.checks.expect(!(status & KG_STATUS_SOFT_RST_BUSY), "%s: STATUS 0x%08x after the reset", when, status);
  kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_ADDR, kRingBase, "ring BASE kept by the soft reset");
  kgt::expect_read(bench, KG_IRQ_ENABLE, KG_IRQ_SOFT_RESET_DONE, "IRQ_ENABLE kept by the soft reset");
  kgt::expect_read(bench, KG_RB_TIMEOUTS, 0, "no register bus time-out");
  kgt::write_ok(bench, KG_IRQ_ENABLE, 0, "IRQ_ENABLE");
}

}  // namespace

// Soft reset with a record burst held after two of its four W beats and its response held
// back, then with a snapshot load whose read bursts are held after some of their beats.
KG_TEST(host_softrst) {
  bench.power_on();
  bench.mem.set_latency(1, 20);
  bench.mem.set_backpressure(0.8);
  bench.mem.awready_chance = 1.0;
  bench.mem.arready_chance = 1.0;
  kgt::setup_ring(bench, KG_RING_RESULT, kRingBase, 4, true);

  // mid-burst: W held after two beats, then the B responses held for 200 cycles
  bench.mem.w_beat_stop = static_cast<int64_t>(bench.mem.w_beats + 2);
  for (unsigned i = 0; i < 6; i++) kgt::push_job(bench, invalid_job(0x50 + i));
  bench.run_until([&] { return bench.mem.w_beats == 2; }, 20000, "two W beats");
  bench.mem.set_latency(200, 260);
  soft_reset_held(
      bench, "soft reset in mid-burst", [&] { bench.mem.w_beat_stop = -1; },
      [&] { return bench.mem.w_beats == 2; });
  bench.mem.set_latency(1, 20);

  // every job has one whole result, in order: status 5 if it ended before the soft reset, 7 if
  // the soft reset ended it
  bench.run(20000);
  uint32_t wr_index = bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX);
  std::vector<const kg::WriteRecord*> writes = kgt::ring_writes(bench, kRingBase, 4);
  bench.checks.expect(writes.size() == wr_index && wr_index == 6, "%zu records written, WR_INDEX %u, 6 jobs pushed",
                      writes.size(), wr_index);
  for (size_t i = 0; i < writes.size(); i++) {
    kgm::Record record = kgt::read_record(bench, kRingBase + 64 * i);
    unsigned tag = (record[0] >> 8) & 0xFF, status = (record[0] >> 16) & 7;
    bench.checks.expect(writes[i]->addr == kRingBase + 64 * i && tag == 0x50 + i &&
                            (status == KG_RES_BAD_JOB || status == KG_RES_ABORT_SOFT_RESET),
                        "record %zu at 0x%llx with tag 0x%02x and status %u", i,
                        static_cast<unsigned long long>(writes[i]->addr), tag, status);
    kgt::expect_record(bench, record, kgm::early_result(invalid_job(tag), status), kgm::early_result_mask(),
                       "record around the soft reset");
  }
  uint32_t jobs_in = bench.read(KG_ACQ_BASE + KG_ACQ_JOBS_IN);
  bench.checks.expect(jobs_in == 0, "JOBS_IN after the soft reset %u, reset value 0", jobs_in);

  // mid-read: a 4,096-word load with its bursts held after 37 beats
  for (uint32_t i = 0; i < 16 * 4096; i += 4) bench.mem.poke32(kSnapshotBase + i, bench.random.u32());
  kgt::write_descriptor(bench, 5, kgm::CodeDescriptor::ca(1));
  kgt::write_ok(bench, KG_RING_BASE(0) + KG_RING_RD_INDEX, wr_index, "RD_INDEX");
  kgm::Job job = kgm::Job::make(0x60, 0, 0, KG_JOB_SRC_LOAD, 5, 2, 3, 500, 0);
  job.word[4] = kSnapshotBase;
  job.word[5] = 4096;
  bench.mem.r_beat_stop = static_cast<int64_t>(bench.mem.r_beats + 37);
  size_t reads_before = bench.mem.reads.size();
  kgt::push_job(bench, job);
  bench.run_until([&] { return bench.mem.r_beats == static_cast<uint64_t>(bench.mem.r_beat_stop); }, 40000,
                  "37 read beats");
  bench.run(50);
  bench.checks.expect(bench.mem.reads_open() >= 2, "load bursts outstanding: %zu", bench.mem.reads_open());
  soft_reset_held(
      bench, "soft reset in mid-read", [&] { bench.mem.r_beat_stop = -1; },
      [&] { return bench.mem.reads_open() > 0; });

  // every accepted burst returned all its beats, and the abandoned load's job ends with status 7
  bench.run(20000);
  bench.checks.expect(bench.mem.idle(), "memory idle after the soft reset");
  bench.checks.expect(bench.mem.reads.size() > reads_before, "the load issued read bursts");
  kgt::expect_read(bench, KG_RING_BASE(0) + KG_RING_WR_INDEX, wr_index + 1, "one result for the abandoned load");
  kgt::expect_record(bench, kgt::read_record(bench, kRingBase + 64 * (wr_index & 15)), kgm::soft_reset_result(job),
                     kgm::early_result_mask(), "result of the abandoned load");
  wr_index++;
  uint32_t status = bench.read(KG_STATUS);
  bench.checks.expect(!(status & (KG_STATUS_LOAD_BUSY | KG_STATUS_LOAD_ERROR)), "host STATUS 0x%08x after the abandoned load",
                      status);

  // the units work after it: a new load job gives one result
  job.word[0] = (job.word[0] & ~0xFFu) | 0x61;
  job.word[5] = 2 * 4096 / 16;
  kgt::push_job(bench, job);
  bench.run_until([&] { return bench.read(KG_RING_BASE(0) + KG_RING_WR_INDEX) == wr_index + 1; }, 600000,
                  "a result after the soft reset");
  kgm::Record record = kgt::read_record(bench, kRingBase + 64 * (wr_index & 15));
  bench.checks.expect((record[0] & 0xFF0F) == 0x6101 && ((record[0] >> 16) & 7) == KG_RES_DONE,
                      "result after the soft reset: word 0 0x%08x", record[0]);
}
