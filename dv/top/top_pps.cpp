#include <cmath>
#include <map>

#include "kg_top_util.h"
#include "top_sample_util.h"

namespace {

constexpr uint32_t kMeasRing = 0x00700000;
constexpr unsigned kRingLog2 = 2;
constexpr unsigned kChannel = 5;
constexpr unsigned kDescriptor = 7;
constexpr uint64_t kStartBlock = 4;

// pulses at the smallest period with a fraction, each with a pulse epoch
constexpr uint64_t kStartInt = 14000;
constexpr uint32_t kStartFrac = 0x60000000u;
constexpr uint32_t kPeriodInt = 8192;
constexpr uint32_t kPeriodFrac = 0x9E3779B9u;
constexpr uint32_t kWidth = 300;
// band 0 samples before the time mark rises, in the block of pulse 3 (38,578), after it
constexpr uint64_t kMarkAfter = 38700;

// pulse k's time in 2^-32 samples, in exact integer arithmetic
unsigned __int128 pulse_time(uint64_t k) {
  unsigned __int128 start = (static_cast<unsigned __int128>(kStartInt) << 32) | kStartFrac;
  unsigned __int128 period = (static_cast<unsigned __int128>(kPeriodInt) << 32) | kPeriodFrac;
  return start + k * period;
}

}  // namespace

// pulses at a short period through pps_out and the DMA engine, with pulse epochs on a
// started channel, a time mark, a host that stops reading the ring until it is full and an
// error response on one ring entry
KG_TEST(pps) {
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  double prn = kgs::truth_number(path + ".json", "prn");
  double delay = kgs::truth_number(path + ".json", "delay_samples");
  double code_rate = kgs::truth_number(path + ".json", "code_rate_chips_per_s");
  double doppler = kgs::truth_number(path + ".json", "doppler_hz");
  if (!bench.checks.expect(samples.size() >= 90000 && !std::isnan(prn) && !std::isnan(delay), "band file '%s' with its truth",
                           path.c_str()))
    return;

  bench.power_on();
  bench.mem.set_latency(2, 20);
  bench.mem.set_backpressure(0.8);
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(static_cast<unsigned>(prn));
  kgt::write_descriptor(bench, kDescriptor, desc);
  kgt::setup_ring(bench, KG_RING_MEAS, kMeasRing, kRingLog2, true);

  // one channel started at block 4, so that every pulse epoch gives one measurement record
  kgm::ChannelStart start = kgs::ca_start(kChannel, 0, kStartBlock, delay, code_rate, doppler, 0.0);
  start.carr_phase = 0;
  kgs::start_channel(bench, start, kDescriptor);

  // the schedule: width before period, the refusals of the two, then START and the arm
  const uint32_t meas = KG_MEAS_BASE;
  kgt::expect_resp(bench, true, meas + KG_PPS_STATUS, kg::RESP_SLVERR, "PPS_STATUS");
  bench.checks.expect(bench.write(meas + KG_PPS_PERIOD_INT, kPeriodInt) == kg::RESP_SLVERR,
                      "PERIOD_INT 8192 with the reset width refused");
  kgt::write_ok(bench, meas + KG_PPS_WIDTH, kWidth, "WIDTH");
  bench.checks.expect(bench.write(meas + KG_PPS_PERIOD_INT, 8191) == kg::RESP_SLVERR, "PERIOD_INT 8191 refused");
  kgt::write_ok(bench, meas + KG_PPS_PERIOD_FRAC, kPeriodFrac, "PERIOD_FRAC");
  kgt::write_ok(bench, meas + KG_PPS_PERIOD_INT, kPeriodInt, "PERIOD_INT");
  kgt::write_ok(bench, meas + KG_PPS_START_FRAC, kStartFrac, "START_FRAC");
  kgt::write_ok(bench, meas + KG_PPS_START_LO, static_cast<uint32_t>(kStartInt), "START_LO");
  kgt::write_ok(bench, meas + KG_PPS_START_HI, 0, "START_HI");
  kgt::write_ok(bench, meas + KG_PPS_IRQ_EN, KG_PPS_IRQ_PULSE | KG_PPS_IRQ_MARK | KG_PPS_IRQ_TIME_ERR, "PPS_IRQ_EN");
  kgt::write_ok(bench, meas + KG_PPS_CTRL, KG_PPS_CTRL_ARM | KG_PPS_CTRL_PULSE_EPOCH, "PPS_CTRL arm");
  bench.checks.expect(bench.write(meas + KG_MEAS_CTRL, KG_MEAS_CTRL_PERIODIC) == kg::RESP_SLVERR,
                      "CTRL.PERIODIC refused in pulse-epoch mode");
  kgt::expect_read(bench, meas + KG_PPS_NEXT_LO, static_cast<uint32_t>(kStartInt), "NEXT_LO after the arm");

  // an error response on ring entry 2, once
  kg::MemFault fault;
  fault.lo = kMeasRing + 64u * 2;
  fault.hi = fault.lo + 64;
  fault.count = 1;
  bench.mem.faults.push_back(fault);

  bench.fe_start(0, samples, false);
  // every pulse whose fall lies before the last sample the run waits for
  uint64_t end_sample = samples.size() - 100;
  uint64_t pulses = 0;
  while (static_cast<uint64_t>(pulse_time(pulses) >> 32) + kWidth < end_sample) pulses++;

  // the host reads the ring every 20,000 cycles, but not between samples 40,000 and 70,000,
  // which fills the ring of four entries, and restarts it after the error response
  std::vector<kgm::Record> read_out;
  uint32_t rd_index = 0;
  bool mark_raised = false, restarted = false, full_seen = false;
  uint64_t mark_index = 0;
  while (bench.fe[0].delivered < end_sample && !bench.simulation_error()) {
    uint64_t until = bench.cycle() + 20000;
    while (bench.cycle() < until && bench.fe[0].delivered < end_sample) {
      if (!mark_raised && bench.fe[0].delivered >= kMarkAfter) {
        // the next edge of band 0 samples the mark; the timestamp names the next accepted sample
        bench.run_until([&] { return bench.fe[0].delivered > kMarkAfter; }, 100, "a sample before the mark");
        mark_index = bench.fe[0].delivered;
        bench.top->time_mark = 1;
        mark_raised = true;
      }
      if (mark_raised && bench.fe[0].delivered > kMarkAfter + 40) bench.top->time_mark = 0;
      bench.step();
    }
    uint64_t now = bench.fe[0].delivered;
    uint32_t ring_status = bench.read(KG_RING_BASE(KG_RING_MEAS) + KG_RING_STATUS);
    if ((ring_status & KG_RING_STATUS_STOPPED) && !restarted) {
      kgt::write_ok(bench, KG_RING_BASE(KG_RING_MEAS) + KG_RING_CTRL, KG_RING_CTRL_ENABLE | KG_RING_CTRL_RESTART,
                    "ring RESTART");
      restarted = true;
    }
    if (ring_status & KG_RING_STATUS_FULL) full_seen = true;
    if (now >= 40000 && now < 70000) continue;
    uint32_t wr = bench.read(KG_RING_BASE(KG_RING_MEAS) + KG_RING_WR_INDEX);
    while (rd_index != wr) {
      read_out.push_back(kgt::read_record(bench, kMeasRing + 64u * (rd_index & ((1u << kRingLog2) - 1))));
      rd_index++;
    }
    kgt::write_ok(bench, KG_RING_BASE(KG_RING_MEAS) + KG_RING_RD_INDEX, rd_index, "ring RD_INDEX");
  }
  bench.run(30000);
  uint32_t wr = bench.read(KG_RING_BASE(KG_RING_MEAS) + KG_RING_WR_INDEX);
  while (rd_index != wr) {
    read_out.push_back(kgt::read_record(bench, kMeasRing + 64u * (rd_index & ((1u << kRingLog2) - 1))));
    rd_index++;
  }

  // the edges of pps_out: each pulse rises at the edge that accepts its index and falls at
  // the edge that accepts the index plus the width
  std::vector<kg::Bench::PulseEdge> rises, falls;
  for (const kg::Bench::PulseEdge& e : bench.pps_edges) (e.rise ? rises : falls).push_back(e);
  uint64_t fired = 0;
  for (uint64_t k = 0; k < pulses && k < rises.size(); k++) {
    uint64_t index = static_cast<uint64_t>(pulse_time(k) >> 32);
    bench.checks.expect(rises[k].accepted && rises[k].index == index,
                        "pulse %llu: rises after the edge that accepted sample %llu (accepted %d), expected %llu",
                        static_cast<unsigned long long>(k), static_cast<unsigned long long>(rises[k].index),
                        rises[k].accepted, static_cast<unsigned long long>(index));
    if (k < falls.size())
      bench.checks.expect(falls[k].accepted && falls[k].index == index + kWidth,
                          "pulse %llu: falls after sample %llu, expected %llu", static_cast<unsigned long long>(k),
                          static_cast<unsigned long long>(falls[k].index),
                          static_cast<unsigned long long>(index + kWidth));
    fired++;
  }
  bench.checks.expect(rises.size() == pulses && falls.size() == pulses, "%zu rises and %zu falls of pps_out, %llu pulses",
                      rises.size(), falls.size(), static_cast<unsigned long long>(pulses));
  bench.checks.expect(bench.pps_high_in_reset == 0, "pps_out high in reset");

  // the records: one fired time record per pulse, in order, the mark, and one measurement
  // record per pulse epoch at the pulse's index
  std::vector<kgm::Record> time_records, meas_records;
  for (const kgm::Record& r : read_out) {
    if ((r[0] & 0xF) == KG_REC_TYPE_TIME) time_records.push_back(r);
    else if ((r[0] & 0xF) == KG_REC_TYPE_MEAS) meas_records.push_back(r);
    else bench.checks.fail("a record of type %u in the measurement ring", r[0] & 0xF);
  }
  uint64_t k = 0;
  bool mark_seen = false;
  for (const kgm::Record& r : time_records) {
    unsigned kind = KG_TIME_KIND(r[0]);
    if (kind == KG_TIME_KIND_MARK) {
      bench.checks.expect(!mark_seen && r[1] == 1 && r[2] == static_cast<uint32_t>(mark_index) && r[3] == 0,
                          "mark record: MARKS %u, timestamp %u, expected 1 and %llu", r[1], r[2],
                          static_cast<unsigned long long>(mark_index));
      mark_seen = true;
      continue;
    }
    unsigned __int128 t = pulse_time(k);
    uint64_t index = static_cast<uint64_t>(t >> 32);
    uint32_t expected[8] = {KG_REC_TYPE_TIME, static_cast<uint32_t>(k), static_cast<uint32_t>(index),
                            static_cast<uint32_t>(index >> 32), static_cast<uint32_t>(t), kPeriodFrac, kPeriodInt,
                            kWidth};
    bool same = true;
    for (unsigned w = 0; w < 16; w++) same = same && r[w] == (w < 8 ? expected[w] : 0u);
    bench.checks.expect(same, "time record of pulse %llu: %08x %08x %08x %08x %08x %08x %08x %08x",
                        static_cast<unsigned long long>(k), r[0], r[1], r[2], r[3], r[4], r[5], r[6], r[7]);
    k++;
  }
  bench.checks.expect(k == pulses && mark_seen, "%llu pulse records and %d mark records, expected %llu and 1",
                      static_cast<unsigned long long>(k), mark_seen, static_cast<unsigned long long>(pulses));
  kgm::ChannelModel model(start, kgm::code_chips(desc, {}));
  const unsigned lock = KG_LOCK_FLL | KG_LOCK_SLIP | KG_LOCK_TRACKING;
  std::map<uint64_t, const kgm::Record*> by_index;
  for (const kgm::Record& r : meas_records) by_index[r[2] | (static_cast<uint64_t>(r[3] & 0xFFFF) << 32)] = &r;
  uint32_t epochs = bench.read(meas + KG_MEAS_EPOCH_COUNT);
  bench.checks.expect(epochs == pulses, "EPOCH_COUNT %u, expected one per pulse, %llu", epochs,
                      static_cast<unsigned long long>(pulses));
  uint32_t drops = bench.read(KG_RING_BASE(KG_RING_MEAS) + KG_RING_DROPS);
  uint64_t found = 0;
  for (uint64_t p = 0; p < pulses; p++) {
    uint64_t index = static_cast<uint64_t>(pulse_time(p) >> 32);
    auto it = by_index.find(index);
    if (it == by_index.end()) continue;
    found++;
    kgm::Record expected = model.latch(index, static_cast<uint32_t>(p + 1), false, 0, lock);
    expected[3] |= KG_MEAS_W3_BY_PULSE;
    char what[64];
    std::snprintf(what, sizeof what, "measurement record at pulse %llu", static_cast<unsigned long long>(p));
    kgt::expect_record(bench, *it->second, expected, 0xF3FF, what);
  }
  bench.checks.expect(found + drops >= pulses && found > 0 && meas_records.size() == found,
                      "%llu measurement records at pulse indices, %u dropped, %zu in the ring, %llu pulses",
                      static_cast<unsigned long long>(found), drops, meas_records.size(),
                      static_cast<unsigned long long>(pulses));

  // counters and interrupts
  kgt::expect_read(bench, meas + KG_MEAS_REFUSED, 0, "REFUSED");
  kgt::expect_read(bench, meas + KG_PPS_PULSES, static_cast<uint32_t>(pulses), "PULSES");
  kgt::expect_read(bench, meas + KG_PPS_MISSES, 0, "MISSES");
  kgt::expect_read(bench, meas + KG_PPS_MARKS, 1, "MARKS");
  kgt::expect_read(bench, meas + KG_PPS_OVERRUNS, 0, "OVERRUNS");
  kgt::expect_read(bench, meas + KG_PPS_MARK_LO, static_cast<uint32_t>(mark_index), "MARK_LO");
  kgt::expect_read(bench, meas + KG_PPS_IRQ, KG_PPS_IRQ_PULSE | KG_PPS_IRQ_MARK, "PPS_IRQ");
  // the TIME level bit is enabled last, so that irq is checked once all pulses are in
  kgt::write_ok(bench, KG_IRQ_LEVEL_EN, KG_IRQ_LEVEL_TIME, "IRQ_LEVEL_EN");
  bench.run(10);
  uint32_t level = bench.read(KG_IRQ_LEVEL);
  bench.checks.expect((level & KG_IRQ_LEVEL_TIME) && bench.top->irq, "IRQ_LEVEL 0x%08x and irq %d with TIME enabled",
                      level, bench.top->irq);
  bench.checks.expect(restarted, "the error response stopped the ring and the host restarted it");
  bench.checks.expect(full_seen && drops > 0, "the ring was full (%d) and measurement records were dropped (%u)",
                      full_seen, drops);
  kgt::expect_read(bench, meas + KG_PPS_STATUS, KG_PPS_STATUS_ARMED, "PPS_STATUS at the end");
  std::printf("pps: %llu pulses, %zu time records, %zu measurement records, %u dropped, ring %s\n",
              static_cast<unsigned long long>(pulses), time_records.size(), meas_records.size(), drops,
              restarted ? "restarted" : "never stopped");
}
