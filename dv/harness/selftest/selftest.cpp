#include "kg_bench.h"

namespace {

constexpr uint32_t kScratch = 0x00F0;
constexpr uint32_t kDmaAddr = 0x00F4;
constexpr uint32_t kDmaWrite = 0x00F8;
constexpr uint32_t kDmaRead = 0x00FC;
constexpr uint32_t kDmaResp = 0x00E0;
constexpr uint32_t kFeCount = 0x0100;

void expect_first_access(kg::Bench& bench, const char* what) {
  int id = bench.lite.push_read(KG_ID);
  if (!bench.wait_op(id, 100)) return;
  const kg::LiteOp& op = bench.lite.ops[id];
  bench.checks.expect(op.resp == kg::RESP_OKAY && op.rdata == KG_ID_VALUE, "%s: first read gave resp %u data 0x%08x",
                      what, op.resp, op.rdata);
}

uint32_t dma_write(kg::Bench& bench, uint32_t addr, uint32_t pattern) {
  bench.write(kDmaAddr, addr);
  bench.write(kScratch, pattern);
  bench.write(kDmaWrite, 1);
  bench.run_until([&] { return bench.read(KG_IRQ_STATUS) & 1; }, 4000, "the dummy's burst");
  bench.write(KG_IRQ_STATUS, 1);
  return bench.read(kDmaResp);
}

}  // namespace

KG_TEST(selftest_regs) {
  bench.core_reset(true);
  for (int b = 0; b < kg::kBands; b++) bench.fe_reset(b, true);
  bench.run(10);
  bench.core_reset(false);
  expect_first_access(bench, "power-on");

  uint8_t resp = 0;
  bench.checks.expect_eq(bench.read(KG_ID, &resp), KG_ID_VALUE, "ID");
  bench.checks.expect_eq(resp, kg::RESP_OKAY, "ID resp");
  bench.checks.expect_eq(bench.write(kScratch, 0x12345678), kg::RESP_OKAY, "scratch write resp");
  bench.checks.expect_eq(bench.read(kScratch), 0x12345678, "scratch");
  bench.checks.expect_eq(bench.write(kScratch, 0xFFFFFFFF, 0x3), kg::RESP_SLVERR, "partial write resp");
  bench.checks.expect_eq(bench.read(kScratch), 0x12345678, "scratch after partial write");
  bench.read(0x0FF0, &resp);
  bench.checks.expect_eq(resp, kg::RESP_SLVERR, "undefined offset resp");
  bench.read(kScratch + 2, &resp);
  bench.checks.expect_eq(resp, kg::RESP_SLVERR, "unaligned resp");

  // a write and a read offered together: the read returns the written value
  int w = bench.lite.push_write(kScratch, 0xA5A5F00D);
  int r = bench.lite.push_read(kScratch);
  bench.wait_idle();
  bench.checks.expect_eq(bench.lite.ops[r].rdata, 0xA5A5F00D, "read meeting a write");
  bench.checks.expect(bench.lite.ops[w].done, "write meeting a read answered");

  // random traffic with backpressure and split address and data
  bench.lite.max_outstanding = 2;
  bench.lite.bready_chance = 0.4;
  bench.lite.rready_chance = 0.4;
  bench.lite.max_channel_delay = 3;
  uint32_t shadow = 0xA5A5F00D;
  for (int i = 0; i < 200; i++) {
    if (bench.random.chance(0.5)) {
      shadow = bench.random.u32();
      bench.checks.expect_eq(bench.write(kScratch, shadow), kg::RESP_OKAY, "random write resp");
    } else {
      bench.checks.expect_eq(bench.read(kScratch), shadow, "random read");
    }
  }
  bench.lite.max_channel_delay = 0;

  // reset in mid-traffic, then an access in the first cycle after release
  for (int i = 0; i < 8; i++) bench.lite.push_read(kScratch);
  bench.run(bench.random.range(1, 12));
  bench.core_reset(true);
  bench.run(5);
  bench.core_reset(false);
  expect_first_access(bench, "after core reset");
  bench.checks.expect_eq(bench.read(kScratch), 0, "scratch after core reset");
}

KG_TEST(selftest_dma) {
  bench.power_on();
  bench.mem.set_latency(1, 30);
  bench.mem.set_backpressure(0.5);
  bench.mem.reorder_ids = true;

  for (int i = 0; i < 20; i++) {
    uint32_t addr = 0x10000 + 64 * bench.random.range(0, 63);
    uint32_t pattern = bench.random.u32();
    bench.checks.expect_eq(dma_write(bench, addr, pattern), kg::RESP_OKAY, "burst resp");
    for (int beat = 0; beat < 4; beat++)
      for (int word = 0; word < 4; word++)
        bench.checks.expect_eq(bench.mem.peek32(addr + 16 * beat + 4 * word), pattern + beat, "burst data");
  }

  // injected errors reach the master and leave memory as it was
  bench.mem.faults.push_back({0x20000, 0x20040, kg::RESP_SLVERR, true, false, 1});
  bench.mem.faults.push_back({0x20040, 0x20080, kg::RESP_DECERR, true, true, -1});
  bench.mem.poke32(0x20000, 0x11111111);
  bench.checks.expect_eq(dma_write(bench, 0x20000, 7), kg::RESP_SLVERR, "SLVERR write");
  bench.checks.expect_eq(bench.mem.peek32(0x20000), 0x11111111, "memory after SLVERR");
  bench.checks.expect_eq(dma_write(bench, 0x20000, 9), kg::RESP_OKAY, "one-shot fault used up");
  bench.checks.expect_eq(dma_write(bench, 0x20040, 9), kg::RESP_DECERR, "DECERR write");

  // reads: the dummy sums word 0 of four beats
  for (int beat = 0; beat < 4; beat++) bench.mem.poke32(0x30000 + 16 * beat, 100 + beat);
  bench.write(kDmaAddr, 0x30000);
  bench.write(kDmaRead, 1);
  bench.run_until([&] { return bench.read(KG_IRQ_STATUS) & 1; }, 4000, "the dummy's read");
  bench.write(KG_IRQ_STATUS, 1);
  bench.checks.expect_eq(bench.read(kDmaRead), 406, "read burst sum");
  bench.write(kDmaAddr, 0x20040);
  bench.write(kDmaRead, 1);
  bench.run_until([&] { return bench.read(KG_IRQ_STATUS) & 1; }, 4000, "the dummy's failed read");
  bench.write(KG_IRQ_STATUS, 1);
  bench.checks.expect_eq(bench.read(kDmaResp), kg::RESP_DECERR, "DECERR read");

  // core reset with the memory reset alongside, in the middle of a burst
  bench.mem.set_latency(20, 40);
  bench.write(kDmaAddr, 0x40000);
  bench.write(kDmaWrite, 1);
  bench.run(3);
  bench.core_reset(true);
  bench.run(4);
  bench.core_reset(false);
  expect_first_access(bench, "after reset in a burst");
  bench.checks.expect(bench.mem.idle(), "memory model idle after reset");
  bench.checks.expect_eq(dma_write(bench, 0x40040, 0x55), kg::RESP_OKAY, "burst after reset");
}

KG_TEST(selftest_fe) {
  bench.power_on();
  bench.run(64);
  std::vector<uint8_t> samples(1000);
  for (size_t i = 0; i < samples.size(); i++) samples[i] = static_cast<uint8_t>(i * 37);
  for (int b = 0; b < kg::kBands; b++) {
    if (b == 1) bench.set_fe_clock(b, 102.3e6, 8);
    bench.fe_start(b, samples);
  }
  bench.run(20000);
  for (int b = 0; b < kg::kBands; b++) bench.fe[b].enabled = false;
  bench.run(200);
  for (int b = 0; b < kg::kBands; b++) {
    uint64_t expected = static_cast<uint64_t>(20000.0 / 11.0);
    uint64_t seen = bench.fe[b].delivered;
    bench.checks.expect(seen + 4 >= expected && seen <= expected + 12, "band %d delivered %llu, expected about %llu", b,
                        static_cast<unsigned long long>(seen), static_cast<unsigned long long>(expected));
    bench.checks.expect_eq(bench.read(kFeCount + 4 * b), seen, "front-end sample count");
  }

  // a front-end reset alone in mid-traffic, samples offered from the first cycle after it
  for (int b = 0; b < kg::kBands; b++) {
    bench.fe[b].enabled = true;
    bench.run(3000);
    bench.fe[b].valid_in_reset = true;
    bench.fe_reset(b, true);
    bench.run(200);
    bench.fe_reset(b, false);
    bench.run(5000);
    bench.fe[b].enabled = false;
    bench.run(200);
    uint64_t seen = bench.read(kFeCount + 4 * b);
    uint64_t offered = bench.fe[b].delivered;
    bench.checks.expect(seen == offered, "band %d count %llu after reset, offered %llu", b,
                        static_cast<unsigned long long>(seen), static_cast<unsigned long long>(offered));
  }
  bench.checks.expect_eq(bench.read(KG_ID), KG_ID_VALUE, "ID after front-end resets");
}
