#include "kg_top_util.h"

namespace {

// Replays the requests in the order the host interface served them and compares reads. The
// slave serves one request at a time and answers each two cycles after it starts, so the
// order in which the responses were first offered is the service order. It can differ from
// the acceptance order, because a write waits while the previous B response waits for
// BREADY and a read may pass it.
void replay_against_model(kg::Bench& bench, kgm::HostModel& model, size_t first_op) {
  std::vector<size_t> order;
  for (size_t i = first_op; i < bench.lite.ops.size(); i++) order.push_back(i);
  std::stable_sort(order.begin(), order.end(), [&](size_t a, size_t b) {
    return bench.lite.ops[a].response_cycle < bench.lite.ops[b].response_cycle;
  });
  for (size_t index : order) {
    const kg::LiteOp& op = bench.lite.ops[index];
    kgm::Answer answer = op.write ? model.write(op.addr, op.data, op.strb) : model.read(op.addr);
    bench.checks.expect(op.done && op.resp == answer.resp, "op %zu %s 0x%04x: expected resp %u, seen %u", index,
                        op.write ? "write" : "read", op.addr, answer.resp, op.resp);
    if (!op.write && answer.known && answer.resp == kgm::OKAY)
      bench.checks.expect(op.rdata == answer.data, "op %zu read 0x%04x: expected 0x%08x, seen 0x%08x", index,
                          op.addr, answer.data, op.rdata);
  }
}

// header names of the monitor's registers against the offsets of the specification
void check_header_offsets(kg::Bench& bench) {
  struct Name {
    const char* name;
    uint32_t header;
    uint32_t spec;
  };
  const Name names[] = {
      {"KG_IRQ_LEVEL", KG_IRQ_LEVEL, kgm::mon::kIrqLevel},
      {"KG_IRQ_LEVEL_EN", KG_IRQ_LEVEL_EN, kgm::mon::kIrqLevelEn},
      {"KG_TRK_MON_CTRL", KG_TRK_MON_CTRL, kgm::mon::kCtrl},
      {"KG_TRK_MON_SHIFT", KG_TRK_MON_SHIFT, kgm::mon::kShift},
      {"KG_TRK_MON_NOISE(0)", KG_TRK_MON_NOISE(0), kgm::mon::kNoise0},
      {"KG_TRK_MON_NOISE(1)", KG_TRK_MON_NOISE(1), kgm::mon::kNoise1},
      {"KG_TRK_MON_TOL0", KG_TRK_MON_TOL0, kgm::mon::kTol0},
      {"KG_TRK_MON_TOL1", KG_TRK_MON_TOL1, kgm::mon::kTol1},
      {"KG_TRK_MON_LIM0(0)", KG_TRK_MON_LIM0(0), kgm::mon::kLim0Band0},
      {"KG_TRK_MON_LIM1(0)", KG_TRK_MON_LIM1(0), kgm::mon::kLim1Band0},
      {"KG_TRK_MON_LIM0(1)", KG_TRK_MON_LIM0(1), kgm::mon::kLim0Band1},
      {"KG_TRK_MON_LIM1(1)", KG_TRK_MON_LIM1(1), kgm::mon::kLim1Band1},
      {"KG_TRK_MON_SEL", KG_TRK_MON_SEL, kgm::mon::kSel},
      {"KG_TRK_MON_METRIC0", KG_TRK_MON_METRIC0, kgm::mon::kMetric0},
      {"KG_TRK_MON_METRIC1", KG_TRK_MON_METRIC1, kgm::mon::kMetric1},
      {"KG_TRK_MON_BASE0", KG_TRK_MON_BASE0, kgm::mon::kBase0},
      {"KG_TRK_MON_BASE1", KG_TRK_MON_BASE1, kgm::mon::kBase1},
      {"KG_TRK_MON_STATE", KG_TRK_MON_STATE, kgm::mon::kState},
      {"KG_TRK_MON_DISTORT_LO", KG_TRK_MON_DISTORT_LO, kgm::mon::kDistortLo},
      {"KG_TRK_MON_DISTORT_HI", KG_TRK_MON_DISTORT_HI, kgm::mon::kDistortHi},
      {"KG_TRK_MON_DISTORT_EN_LO", KG_TRK_MON_DISTORT_EN_LO, kgm::mon::kDistortEnLo},
      {"KG_TRK_MON_DISTORT_EN_HI", KG_TRK_MON_DISTORT_EN_HI, kgm::mon::kDistortEnHi},
      {"KG_TRK_MON_STALE", KG_TRK_MON_STALE, kgm::mon::kStale},
      {"KG_TRK_MON_OVERRUN", KG_TRK_MON_OVERRUN, kgm::mon::kOverrun},
      {"KG_TRK_MON_WINDOWS", KG_TRK_MON_WINDOWS, kgm::mon::kWindows},
      {"KG_TRK_MON_CTRL_RESET", KG_TRK_MON_CTRL_RESET, kgm::mon::kCtrlReset},
      {"KG_TRK_MON_SHIFT_RESET", KG_TRK_MON_SHIFT_RESET, kgm::mon::kShiftReset},
      {"KG_TRK_MON_TOL_RESET", KG_TRK_MON_TOL_RESET, kgm::mon::kTolReset},
      {"KG_TRK_MON_LIM_RESET", KG_TRK_MON_LIM_RESET, kgm::mon::kLimReset},
  };
  for (const Name& name : names)
    bench.checks.expect(name.header == name.spec, "register header %s is 0x%03x, specified 0x%03x", name.name,
                        name.header, name.spec);
}

// the header's field macros of the monitor registers and of record words 12 to 15 against
// the bit positions of the specification and the model's packing
void check_header_fields(kg::Bench& bench) {
  auto field_mask = [](unsigned lsb, unsigned width) { return static_cast<uint32_t>(((1ull << width) - 1) << lsb); };

  // encoders: all ones must land on the field alone, and every value must match the model
  struct Encoder {
    const char* name;
    uint32_t all_ones;
    unsigned lsb;
    unsigned width;
  };
  const Encoder encoders[] = {
      {"KG_TRK_MON_CTRL_EN", KG_TRK_MON_CTRL_EN, 0, 1},
      {"KG_TRK_MON_CTRL_W", KG_TRK_MON_CTRL_W(0xFFFFFFFFu), 4, 4},
      {"KG_TRK_MON_CTRL_B", KG_TRK_MON_CTRL_B(0xFFFFFFFFu), 8, 4},
      {"KG_TRK_MON_CTRL_SMOOTH", KG_TRK_MON_CTRL_SMOOTH(0xFFFFFFFFu), 12, 4},
      {"KG_TRK_MON_CTRL_N", KG_TRK_MON_CTRL_N(0xFFFFFFFFu), 16, 8},
      {"KG_TRK_MON_SHIFT_SH(0)", KG_TRK_MON_SHIFT_SH(0, 0xFFFFFFFFu), 0, 5},
      {"KG_TRK_MON_SHIFT_SH(1)", KG_TRK_MON_SHIFT_SH(1, 0xFFFFFFFFu), 8, 5},
      {"KG_TRK_MON_PAIR low half", KG_TRK_MON_PAIR(0xFFFFFFFFu, 0), 0, 16},
      {"KG_TRK_MON_PAIR high half", KG_TRK_MON_PAIR(0, 0xFFFFFFFFu), 16, 16},
      {"KG_IRQ_LEVEL_DISTORT", KG_IRQ_LEVEL_DISTORT, 0, 1},
      {"KG_MON_VALID", KG_MON_VALID, 0, 1},
      {"KG_MON_BASE_VALID", KG_MON_BASE_VALID, 1, 1},
      {"KG_MON_DISTORT", KG_MON_DISTORT, 2, 1},
  };
  for (const Encoder& field : encoders)
    bench.checks.expect(field.all_ones == field_mask(field.lsb, field.width), "register header %s covers 0x%08x, specified 0x%08x",
                        field.name, field.all_ones, field_mask(field.lsb, field.width));
  unsigned ctrl_differing = 0;
  for (unsigned value = 0; value < 256; value++) {
    using kgm::mon::ctrl;
    unsigned nibble = value & 0xF;
    if ((KG_TRK_MON_CTRL_W(nibble) != ctrl(false, nibble, 0, 0, 0)) || (KG_TRK_MON_CTRL_B(nibble) != ctrl(false, 0, nibble, 0, 0)) ||
        (KG_TRK_MON_CTRL_SMOOTH(nibble) != ctrl(false, 0, 0, nibble, 0)) || (KG_TRK_MON_CTRL_N(value) != ctrl(false, 0, 0, 0, value)))
      ctrl_differing++;
  }
  bench.checks.expect(KG_TRK_MON_CTRL_EN == kgm::mon::ctrl(true, 0, 0, 0, 0) && ctrl_differing == 0,
                      "register header MON_CTRL fields differ from the model's packing for %u values", ctrl_differing);

  // decoders: a field's lowest bit reads 1, the field reads all ones, the rest reads 0
  struct Decoder {
    const char* name;
    uint32_t (*decode)(uint32_t);
    unsigned lsb;
    unsigned width;
  };
  const Decoder decoders[] = {
      {"KG_MON_DEVIATIONS", [](uint32_t s) -> uint32_t { return KG_MON_DEVIATIONS(s); }, 8, 8},
      {"KG_MON_WINDOW_COUNT", [](uint32_t s) -> uint32_t { return KG_MON_WINDOW_COUNT(s); }, 16, 16},
      {"KG_MON_LO", [](uint32_t w) -> uint32_t { return KG_MON_LO(w); }, 0, 16},
      {"KG_MON_HI", [](uint32_t w) -> uint32_t { return KG_MON_HI(w); }, 16, 16},
  };
  for (const Decoder& field : decoders) {
    uint32_t mask = field_mask(field.lsb, field.width);
    uint32_t lowest = field.decode(1u << field.lsb), whole = field.decode(mask), outside = field.decode(~mask);
    bench.checks.expect(lowest == 1 && whole == mask >> field.lsb && outside == 0,
                        "register header %s reads 0x%x, 0x%x and 0x%x, specified bits [%u:%u]", field.name, lowest,
                        whole, outside, field.lsb + field.width - 1, field.lsb);
  }

  // record words: the model's measurement record carries the monitor words at these indices
  const kgm::MonWords words{0x12340001u, 0x56780002u, 0x9ABC0003u};
  kgm::Record record = kgm::measurement(kgm::LaneStart{}, kgm::Latch{}, 0, false, 0, 0, words);
  bench.checks.expect(record[KG_MEAS_WORD_MON_ASYM] == words[0] && record[KG_MEAS_WORD_MON_RATIO] == words[1] &&
                          record[KG_MEAS_WORD_MON_STATE] == words[2] && record[15] == 0,
                      "register header record words %u, %u and %u: the model's measurement record holds the monitor "
                      "words at 12 to 14 and word 15 zero",
                      KG_MEAS_WORD_MON_ASYM, KG_MEAS_WORD_MON_RATIO, KG_MEAS_WORD_MON_STATE);
}

// writable bits and refused values of every writable monitor register, then its reset value again
void check_monitor_registers(kg::Bench& bench) {
  const kgm::Build build = kgt::build();
  for (const kgm::RegisterRule& rule : kgm::monitor_writable(build)) {
    std::vector<uint32_t> values = {0xFFFFFFFF, 0, 0x55555555, 0xAAAAAAAA, bench.random.u32(), bench.random.u32()};
    if (rule.addr == KG_TRK_BASE + kgm::mon::kCtrl) {
      using kgm::mon::ctrl;
      values = {ctrl(true, 4, 0, 0, 1),       ctrl(false, 10, 8, 15, 255), ctrl(true, 3, 2, 6, 4),
                ctrl(true, 11, 2, 6, 4),      ctrl(true, 8, 9, 6, 4),      ctrl(true, 8, 2, 6, 0),
                ctrl(true, 8, 2, 6, 4) | 0xFF00000Eu, 0xFFFFFFFF,           ctrl(true, 15, 0, 0, 1),
                ctrl(false, 7, 1, 3, 2)};
    }
    if (rule.addr == KG_TRK_BASE + kgm::mon::kShift)
      values = {0x1010, 0x1011, 0x1110, 0xFFFFF0F0, 0x0000, 0x0903, 0x001F, 0x1F00, 0x0C05};
    uint32_t current = rule.reset;
    for (uint32_t value : values) {
      bool refused = rule.refused(value);
      uint8_t resp = bench.write(rule.addr, value);
      bench.checks.expect(resp == (refused ? kg::RESP_SLVERR : kg::RESP_OKAY), "%s write 0x%08x: expected resp %u, seen %u",
                          rule.name, value, refused ? kg::RESP_SLVERR : kg::RESP_OKAY, resp);
      if (!refused) current = value & rule.mask;
      uint32_t seen = bench.read(rule.addr, &resp);
      bench.checks.expect(resp == kg::RESP_OKAY && seen == current, "%s after a write of 0x%08x: expected 0x%08x, seen 0x%08x resp %u",
                          rule.name, value, current, seen, resp);
    }
    kgt::write_ok(bench, rule.addr, rule.reset, rule.name);
    kgt::expect_read(bench, rule.addr, rule.reset, rule.name);
  }
  for (const kgm::RegisterReset& reg : kgm::monitor_read_only(build)) {
    kgt::expect_resp(bench, true, reg.addr, kg::RESP_SLVERR, reg.name);
    kgt::expect_read(bench, reg.addr, reg.value, reg.name);
  }
  for (uint32_t addr : kgm::monitor_missing(build)) {
    kgt::expect_resp(bench, false, addr, kg::RESP_SLVERR, "monitor register of band 1");
    kgt::expect_resp(bench, true, addr, kg::RESP_SLVERR, "monitor register of band 1");
  }
  // the status bits are write-one-to-clear and read zero with no window formed
  for (uint32_t offset : {kgm::mon::kDistortLo, kgm::mon::kDistortHi}) {
    kgt::write_ok(bench, KG_TRK_BASE + offset, 0xFFFFFFFF, "MON_DISTORT");
    kgt::expect_read(bench, KG_TRK_BASE + offset, 0, "MON_DISTORT");
  }
  kgt::expect_resp(bench, true, KG_TRK_BASE + kgm::mon::kCtrl, kg::RESP_SLVERR, "MON_CTRL partial", 0x1);
  kgt::expect_read(bench, KG_TRK_BASE + kgm::mon::kCtrl, kgm::mon::kCtrlReset, "MON_CTRL after a partial write");
  for (uint32_t offset : {0x094u, 0x098u, 0x09Cu, 0x0FCu, 0x100u}) {
    kgt::expect_resp(bench, false, KG_TRK_BASE + offset, kg::RESP_SLVERR, "undefined tracking offset");
    kgt::expect_resp(bench, true, KG_TRK_BASE + offset, kg::RESP_SLVERR, "undefined tracking offset");
  }
}

}  // namespace

KG_TEST(regs) {
  kgm::HostModel model(kgt::build());

  // a read waiting at the release is driven from the first edge that sees rst_n high, the
  // earliest cycle a master may present it in
  bench.core_reset(true);
  for (int b = 0; b < kg::kBands; b++) bench.fe_reset(b, true);
  bench.run(20);
  for (int b = 0; b < kg::kBands; b++) bench.fe_reset(b, false);
  int first = bench.lite.push_read(KG_ID);
  bench.core_reset(false);
  bench.run(1);
  bench.checks.expect(bench.top->s_axil_arvalid, "the read waiting at the release is not valid in the first cycle");
  if (bench.wait_op(first, 64)) {
    const kg::LiteOp& op = bench.lite.ops[first];
    bench.checks.expect(op.resp == kg::RESP_OKAY && op.rdata == KG_ID_VALUE,
                        "read in the first cycle after reset: resp %u data 0x%08x", op.resp, op.rdata);
  }

  kgt::check_reset_values(bench, "after reset");

  // refusals the host interface makes itself
  kgt::expect_resp(bench, false, KG_ID + 2, kg::RESP_SLVERR, "unaligned");
  kgt::expect_resp(bench, true, KG_IRQ_ENABLE + 1, kg::RESP_SLVERR, "unaligned");
  kgt::expect_resp(bench, true, KG_IRQ_ENABLE, kg::RESP_SLVERR, "partial", 0x7);
  kgt::expect_read(bench, KG_IRQ_ENABLE, 0, "IRQ_ENABLE after refused writes");
  for (uint32_t window = 9; window < 16; window++) {
    kgt::expect_resp(bench, false, window << 12, kg::RESP_SLVERR, "window");
    kgt::expect_resp(bench, true, (window << 12) | 0x10, kg::RESP_SLVERR, "window");
  }
  const uint32_t undefined[] = {0x02C, 0x030, 0x03C, 0x05C, 0x07C, 0x09C, 0x0A0, 0x100, 0xFFC};
  for (uint32_t offset : undefined) {
    kgt::expect_resp(bench, false, offset, kg::RESP_SLVERR, "undefined host offset");
    kgt::expect_resp(bench, true, offset, kg::RESP_SLVERR, "undefined host offset");
  }
  const uint32_t read_only[] = {KG_ID, KG_BUILD, KG_STATUS, KG_CYCLES_LO, KG_CYCLES_HI, KG_RB_TIMEOUTS,
                                KG_RING_BASE(0) + KG_RING_WR_INDEX, KG_RING_BASE(1) + KG_RING_STATUS,
                                KG_RING_BASE(2) + KG_RING_DROPS, kgm::mon::kIrqLevel};
  for (uint32_t offset : read_only) kgt::expect_resp(bench, true, offset, kg::RESP_SLVERR, "read-only");
  kgt::expect_read(bench, KG_ID, KG_ID_VALUE, "ID after a refused write");

  // ring registers
  for (unsigned r = 0; r < 3; r++) {
    uint32_t base = KG_RING_BASE(r);
    kgt::write_ok(bench, base + KG_RING_ADDR, 0x12345FFF, "BASE");
    kgt::expect_read(bench, base + KG_RING_ADDR, 0x12345FC0, "BASE keeps bits above 5");
    kgt::write_ok(bench, base + KG_RING_SIZE, 16, "SIZE");
    kgt::expect_read(bench, base + KG_RING_SIZE, 16, "SIZE 16");
    kgt::expect_resp(bench, true, base + KG_RING_SIZE, kg::RESP_OKAY, "SIZE 0");
    uint8_t resp = bench.write(base + KG_RING_SIZE, 17);
    bench.checks.expect(resp == kg::RESP_SLVERR, "SIZE 17 answered %u, expected SLVERR", resp);
    kgt::expect_read(bench, base + KG_RING_SIZE, 0, "SIZE kept after 17");
    kgt::write_ok(bench, base + KG_RING_SIZE, 0xFFFFFFE3, "SIZE with high bits");
    kgt::expect_read(bench, base + KG_RING_SIZE, 3, "SIZE ignores bits above 4");
    kgt::write_ok(bench, base + KG_RING_CTRL, KG_RING_CTRL_RESTART, "CTRL restart");
    kgt::expect_read(bench, base + KG_RING_CTRL, 0, "CTRL RESTART reads 0");
    kgt::expect_resp(bench, false, base + 0x1C, kg::RESP_SLVERR, "ring +0x1C");
    kgt::write_ok(bench, base + KG_RING_ADDR, 0, "BASE");
    kgt::write_ok(bench, base + KG_RING_SIZE, 0, "SIZE");
  }
  kgt::write_ok(bench, KG_CTRL, 0xFFFFFFFE, "CTRL without SOFT_RST");
  kgt::expect_read(bench, KG_CTRL, 0, "CTRL reads 0");

  // a write and a read offered in the same cycle: the read sees the write
  kgt::write_ok(bench, KG_IRQ_ENABLE, 0, "IRQ_ENABLE");
  int write = bench.lite.push_write(KG_IRQ_ENABLE, 0x00C0FFEE);
  int read = bench.lite.push_read(KG_IRQ_ENABLE);
  bench.lite.max_outstanding = 2;
  bench.wait_idle();
  const kg::LiteOp& w = bench.lite.ops[write];
  const kg::LiteOp& r = bench.lite.ops[read];
  uint32_t expected = r.accept_cycle < w.accept_cycle ? 0 : 0x00C0FFEE;
  bench.checks.expect(r.rdata == expected, "read meeting a write (accepted @%llu and @%llu): expected 0x%08x, seen 0x%08x",
                      static_cast<unsigned long long>(r.accept_cycle), static_cast<unsigned long long>(w.accept_cycle),
                      expected, r.rdata);
  bench.checks.expect(w.accept_cycle == r.accept_cycle, "same-cycle offer: write @%llu, read @%llu",
                      static_cast<unsigned long long>(w.accept_cycle), static_cast<unsigned long long>(r.accept_cycle));
  model.write(KG_IRQ_ENABLE, 0x00C0FFEE, 0xF);

  // random traffic on the host window with backpressure, split channels and overlapping requests
  for (unsigned ring = 0; ring < 3; ring++) model.ring[ring] = kgm::Ring();
  bench.lite.bready_chance = 0.5;
  bench.lite.rready_chance = 0.5;
  bench.lite.max_channel_delay = 4;
  const uint32_t targets[] = {KG_IRQ_ENABLE, KG_RING_BASE(0) + KG_RING_ADDR, KG_RING_BASE(1) + KG_RING_SIZE,
                              KG_RING_BASE(2) + KG_RING_RD_INDEX, KG_RING_BASE(0) + KG_RING_RD_INDEX,
                              KG_ID, KG_BUILD, 0x0030, KG_RING_BASE(1) + KG_RING_ADDR,
                              kgm::mon::kIrqLevelEn, kgm::mon::kIrqLevel};
  size_t first_random = bench.lite.ops.size();
  for (int i = 0; i < 400; i++) {
    uint32_t addr = targets[bench.random.range(0, 10)];
    uint32_t data = bench.random.u32();
    if (addr == KG_RING_BASE(1) + KG_RING_SIZE) data &= 0x1F;
    uint8_t strb = bench.random.chance(0.05) ? 0x3 : 0xF;
    if (bench.random.chance(0.5)) bench.lite.push_write(addr, data, strb);
    else bench.lite.push_read(addr);
    if (bench.random.chance(0.3)) bench.run(bench.random.range(1, 6));
  }
  bench.wait_idle(40000);
  replay_against_model(bench, model, first_random);
  bench.lite.max_channel_delay = 0;
  bench.lite.bready_chance = bench.lite.rready_chance = 1.0;

  // unit windows answer through the register bus
  kgt::write_ok(bench, KG_RS_BASE + KG_RS_SCALE0, 0x1234, "RS SCALE0");
  kgt::expect_read(bench, KG_RS_BASE + KG_RS_SCALE0, 0x1234, "RS SCALE0");
  kgt::write_ok(bench, KG_ACQ_BASE + KG_ACQ_JOB(3), 0xCAFEF00D, "ACQ JOB3");
  kgt::expect_read(bench, KG_ACQ_BASE + KG_ACQ_JOB(3), 0xCAFEF00D, "ACQ JOB3");
  kgt::write_ok(bench, KG_CG_BASE + KG_CG_DESC_WORD(63, 7), 0x5A5A0001, "CG descriptor 63 word 7");
  kgt::expect_read(bench, KG_CG_BASE + KG_CG_DESC_WORD(63, 7), 0x5A5A0001, "CG descriptor 63 word 7");
  kgt::write_ok(bench, KG_CG_BASE + KG_CG_CODEMEM(511), 0x80000001, "CG code memory 511");
  kgt::expect_read(bench, KG_CG_BASE + KG_CG_CODEMEM(511), 0x80000001, "CG code memory 511");
  kgt::expect_resp(bench, true, KG_CG_BASE + KG_CG_CODEMEM(0), kg::RESP_SLVERR, "CG partial", 0x1);
  kgt::expect_resp(bench, true, KG_ACQ_BASE + KG_ACQ_STATUS, kg::RESP_SLVERR, "ACQ read-only");
  kgt::expect_resp(bench, false, KG_ACQ_BASE + 0x0FC, kg::RESP_SLVERR, "ACQ undefined");
  kgt::expect_resp(bench, false, KG_RS_BASE + 0x0FC, kg::RESP_SLVERR, "RS undefined");
  kgt::expect_resp(bench, false, KG_FE_BASE(0) + 0x0FC, kg::RESP_SLVERR, "FE undefined");
  kgt::expect_resp(bench, true, KG_FE_BASE(0) + KG_FE_DROPS, kg::RESP_SLVERR, "FE read-only");
  check_header_offsets(bench);
  check_header_fields(bench);
  check_monitor_registers(bench);
  kgt::expect_read(bench, KG_RB_TIMEOUTS, 0, "no register bus time-out so far");
}
