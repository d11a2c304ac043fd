#include <cstdio>
#include <vector>

#include "kg_top_util.h"

namespace {

struct Answer {
  bool done = false;
  uint8_t resp = 0xFF;
  uint32_t rdata = 0;
  uint64_t latency = 0;
};

// the answer of request id, its latency counted from start, or from its acceptance when start
// is negative
Answer await_answer(kg::Bench& bench, int id, int64_t start) {
  Answer answer;
  if (!bench.wait_op(id, 200)) return answer;
  const kg::LiteOp& op = bench.lite.ops[id];
  answer.done = true;
  answer.resp = op.resp;
  answer.rdata = op.rdata;
  answer.latency = op.response_cycle - (start < 0 ? op.accept_cycle : uint64_t(start));
  return answer;
}

// a request waiting at the port through the core reset's release, valid in the first cycle
// after it; the latency counts from the release to the cycle its response is first offered
Answer first_after_reset(kg::Bench& bench, bool write, uint32_t addr, uint32_t data) {
  bench.core_reset(true);
  bench.run(16);
  int id = write ? bench.lite.push_write(addr, data) : bench.lite.push_read(addr);
  bench.core_reset(false);
  uint64_t release = bench.cycle();
  bench.run(1);
  bool valid = write ? bench.top->s_axil_awvalid && bench.top->s_axil_wvalid : bench.top->s_axil_arvalid;
  bench.checks.expect(valid, "%s of 0x%04x is not valid in the first cycle after the reset", write ? "write" : "read",
                      addr);
  return await_answer(bench, id, int64_t(release));
}

// a request on an idle port; the latency counts from its acceptance
Answer in_turn(kg::Bench& bench, bool write, uint32_t addr, uint32_t data) {
  int id = write ? bench.lite.push_write(addr, data) : bench.lite.push_read(addr);
  return await_answer(bench, id, -1);
}

// an error answer as the reference's, printed when it is not; the caller makes one check of
// each address
bool error_as_reference(const Answer& seen, const Answer& reference, bool write, uint32_t addr, uint32_t reference_addr,
                        const char* when) {
  bool ok = seen.done && seen.resp == kg::RESP_SLVERR && seen.latency == reference.latency && (write || seen.rdata == 0);
  if (!ok)
    std::printf("regs_absent: %s %s of 0x%04x: resp %u, data 0x%08x, answered after %llu cycles; expected SLVERR, "
                "data 0, after %llu cycles as the undefined offset 0x%04x\n",
                when, write ? "write" : "read", addr, seen.resp, seen.rdata,
                static_cast<unsigned long long>(seen.latency), static_cast<unsigned long long>(reference.latency),
                reference_addr);
  return ok;
}

bool timeouts_zero(kg::Bench& bench, const char* when) {
  uint8_t resp = 0;
  uint32_t count = bench.read(KG_RB_TIMEOUTS, &resp);
  if (resp != kg::RESP_OKAY || count != 0) std::printf("regs_absent: RB_TIMEOUTS %u (resp %u) %s\n", count, resp, when);
  return resp == kg::RESP_OKAY && count == 0;
}

}  // namespace

// The front-end and canceller windows of the bands the build lacks answer as an undefined
// offset of a band that exists: SLVERR from the band's own decode, in the same cycle as the
// undefined offset 0x0FC of band 0's window, with read data 0, no register bus time-out and
// no change, both for a request in the first cycle after the core reset and for one on an
// idle port.
KG_TEST(regs_absent) {
  std::vector<uint32_t> absent = {0x1800, 0x1C00, 0x2800, 0x2C00, 0x1C60, 0x2C08};
  if (kg::kBands == 1) absent.insert(absent.begin(), {0x1400, 0x2400});
  const uint32_t fe_reference = KG_FE_BASE(0) + 0x0FC, ic_reference = KG_IC_BASE(0) + 0x0FC;
  auto reference_of = [&](uint32_t addr) { return addr < KG_IC_BASE(0) ? fe_reference : ic_reference; };

  bench.power_on();
  std::vector<size_t> gain_changes;
  for (int band = 0; band < kg::kBands; band++) gain_changes.push_back(bench.fe[band].gain_log.size());

  // the references, read and written in the first cycle after the reset and on an idle port
  Answer first_reference[2][2], turn_reference[2][2];
  for (int write = 0; write < 2; write++) {
    for (int unit = 0; unit < 2; unit++) {
      uint32_t addr = unit ? ic_reference : fe_reference;
      first_reference[write][unit] = first_after_reset(bench, write, addr, 0xFFFFFFFF);
      turn_reference[write][unit] = in_turn(bench, write, addr, 0xFFFFFFFF);
      bench.checks.expect(first_reference[write][unit].done && first_reference[write][unit].resp == kg::RESP_SLVERR &&
                              turn_reference[write][unit].done && turn_reference[write][unit].resp == kg::RESP_SLVERR,
                          "undefined offset 0x%04x %s: resp %u and %u, expected SLVERR", addr,
                          write ? "write" : "read", first_reference[write][unit].resp, turn_reference[write][unit].resp);
      kgt::expect_read(bench, KG_RB_TIMEOUTS, 0, "RB_TIMEOUTS after the undefined offset");
      std::printf("regs_absent: undefined offset 0x%04x %s answered %llu cycles after the release, %llu after acceptance\n",
                  addr, write ? "write" : "read", static_cast<unsigned long long>(first_reference[write][unit].latency),
                  static_cast<unsigned long long>(turn_reference[write][unit].latency));
    }
  }

  // each absent window first in the first cycle after a reset, read and written, then all of
  // them in turn on an idle port, written with ones and with a pattern; one check per address
  std::vector<bool> address_ok(absent.size(), true);
  for (size_t a = 0; a < absent.size(); a++) {
    uint32_t addr = absent[a];
    int unit = reference_of(addr) == ic_reference;
    for (int write = 0; write < 2; write++) {
      Answer seen = first_after_reset(bench, write, addr, 0xFFFFFFFF);
      address_ok[a] = error_as_reference(seen, first_reference[write][unit], write, addr, reference_of(addr),
                                         "first access after the reset:") && address_ok[a];
      address_ok[a] = timeouts_zero(bench, "after the first access") && address_ok[a];
    }
  }
  bench.core_reset(true);
  bench.run(16);
  bench.core_reset(false);
  bench.run(8);
  for (size_t a = 0; a < absent.size(); a++) {
    uint32_t addr = absent[a];
    int unit = reference_of(addr) == ic_reference;
    for (uint32_t data : {0xFFFFFFFFu, 0x5A5A0F0Fu}) {
      for (int write = 0; write < 2; write++)
        address_ok[a] = error_as_reference(in_turn(bench, write, addr, data), turn_reference[write][unit], write, addr,
                                           reference_of(addr), "in turn:") && address_ok[a];
    }
    address_ok[a] = timeouts_zero(bench, "after the accesses in turn") && address_ok[a];
  }
  for (size_t a = 0; a < absent.size(); a++) {
    bench.checks.expect(address_ok[a], "0x%04x: SLVERR at the undefined offset's time, data 0 and no time-out",
                        absent[a]);
    if (!address_ok[a]) std::printf("regs_absent failed: 0x%04x\n", absent[a]);
  }

  // the writes changed nothing: every register at its reset value, the gain words held
  kgt::check_reset_values(bench, "after writes to the absent windows");
  kgt::expect_read(bench, KG_IRQ_STATUS, 0, "IRQ_STATUS after writes to the absent windows");
  for (int band = 0; band < kg::kBands; band++)
    bench.checks.expect(bench.fe[band].gain_log.size() == gain_changes[band] && bench.fe[band].gain == 32,
                        "band %d gain word %u after writes to the absent windows", band, bench.fe[band].gain);
}
