#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>

#include "kg_model_mon.h"
#include "top_track_util.h"

using namespace kgtrack;

namespace {

constexpr uint32_t kDumpRing = 0x00600000;
constexpr unsigned kDumpRingLog2 = 10;
constexpr uint32_t kMeasRing = 0x00800000;
constexpr unsigned kMeasRingLog2 = 10;
constexpr uint64_t kStartBlock = 4;
constexpr uint32_t kEpochPeriod = 40920;
constexpr unsigned kEarly = 8;
constexpr unsigned kVeryEarly = 16;
constexpr unsigned kSamplesPerDump = 40920;

// monitor settings: windows of 16 dumps, a baseline of one window, and by default one
// deviation (--deviations N)
constexpr unsigned kWindowLog2 = 4;
constexpr unsigned kBaseLog2 = 0;
constexpr unsigned kSmooth = 6;
constexpr unsigned kDeviations = 1;
constexpr unsigned kShift = 5;
// tolerances in 2^-14: WA 0.06, ELA 0.16, RATIO 0.08, WRATIO 0.04
constexpr uint32_t kTol0 = 983u | (2621u << 16);
constexpr uint32_t kTol1 = 1311u | (655u << 16);

// the dumps of a channel are taken by the tracking unit within a few tens of cycles of their
// record's write address, and a measurement record's stat_mon is read a few cycles before
// its own, so a record or read this near an outcome of its channel may see either side of it
constexpr uint64_t kNear = 400;
constexpr uint64_t kPollCycles = 20000;
constexpr uint64_t kCyclesPerSample = 11;

constexpr double kL5ChipRate = 10.23e6;
constexpr unsigned kL5Length = 10230;

struct Plan {
  unsigned channel;
  unsigned band;
  unsigned satellite;  // index in the band file's truth
  bool distorted;
};
const Plan kPlan[] = {{3, 0, 0, true}, {4, 0, 1, false}, {33, 1, 0, true}, {34, 1, 1, false}};

// the L5-style descriptor of the generator: XA short-cycled after 8,190 chips, XB from xb_state
kgm::CodeDescriptor l5_code(unsigned xb_state) {
  kgm::CodeDescriptor desc;
  desc.word[0] = (12u << 4) | (12u << 8) | (kL5Length << 16);
  desc.word[1] = 0x1B00u | (8190u << 16);
  desc.word[2] = 0x18EDu;
  desc.word[3] = 0x1FFFu | ((xb_state & 0x1FFFu) << 16);
  desc.word[4] = 0x1000u | (0x1000u << 16);
  return desc;
}

// a string value after a position of the truth file
std::string json_string(const std::string& text, const char* key, size_t from) {
  size_t at = text.find(std::string("\"") + key + "\"", from);
  if (at == std::string::npos) return std::string();
  size_t open = text.find('"', text.find(':', at) + 1);
  size_t close = text.find('"', open + 1);
  return open == std::string::npos || close == std::string::npos ? std::string() : text.substr(open + 1, close - open - 1);
}

struct BandTruth {
  std::string text;
  std::vector<Satellite> sats;
  std::vector<size_t> positions;  // of each satellite's "prn" key
};

BandTruth band_truth(const std::string& json_path) {
  BandTruth truth;
  std::vector<uint8_t> bytes = kgt::read_file(json_path);
  truth.text.assign(bytes.begin(), bytes.end());
  truth.sats = read_truth(json_path);
  size_t at = truth.text.find("\"satellites\"");
  while (at != std::string::npos && truth.positions.size() < truth.sats.size()) {
    at = truth.text.find("\"prn\"", at + 1);
    if (at != std::string::npos) truth.positions.push_back(at);
  }
  return truth;
}

// a start at the first sample of the block from a satellite's truth, for a code of length chips
kgm::ChannelStart start_for(const Satellite& sat, double length, unsigned channel, unsigned band) {
  kgm::ChannelStart start;
  start.channel = channel;
  start.band = band;
  start.block = kStartBlock;
  start.early = kEarly;
  start.very_early = kVeryEarly;
  start.period = static_cast<unsigned>(length);
  double first = static_cast<double>(kStartBlock << 11);
  double chips = std::fmod((first - sat.delay) / kBandRate * sat.code_rate, length);
  if (chips < 0) chips += length;
  start.code_phase = phase_word(chips);
  start.code_rate = rate_word(sat.code_rate);
  start.carr_rate = rate_word(sat.doppler);
  double cycles = sat.cycles_at(first);
  start.carr_phase = static_cast<uint32_t>(std::llround((cycles - std::floor(cycles)) * kTwo32));
  return start;
}

// mean power E[I^2] of the ring values 2c + 1 when the requantizer holds the mean of
// |z_I| + |z_Q| at target / 16 levels, for Gaussian samples
double ring_power(uint32_t target) {
  double sigma = target / 32.0 * std::sqrt(M_PI / 2.0);
  auto cdf = [&](double x) { return 0.5 * std::erfc(-x / (sigma * std::sqrt(2.0))); };
  double power = 0;
  for (int c = -8; c <= 7; c++) {
    double lo = c == -8 ? -INFINITY : 2.0 * c, hi = c == 7 ? INFINITY : 2.0 * c + 2.0;
    double p = (std::isinf(hi) ? 1.0 : cdf(hi)) - (std::isinf(lo) ? 0.0 : cdf(lo));
    power += p * (2.0 * c + 1) * (2.0 * c + 1);
  }
  return power;
}

// every event of the run in core cycles, replayed into the monitor model in cycle order
struct Event {
  enum Kind { kWrite, kStart, kDump, kRecord, kDistortRead, kIrqCheck, kStateRead, kBefore, kAfter } kind;
  uint64_t cycle = 0;
  unsigned channel = 0;
  uint32_t offset = 0;
  uint32_t data = 0;
  kgm::Record record{};
  size_t index = 0;
};

struct Seen {
  uint64_t cycle;
  uint32_t offset;
  uint32_t value;
};

// the host's monitor traffic with the cycles it was answered in
class Host {
 public:
  explicit Host(kg::Bench& bench) : bench_(bench) {}

  // a request takes effect a few cycles before its response is offered
  void write(uint32_t offset, uint32_t data, const char* what) {
    kgt::write_ok(bench_, KG_TRK_BASE + offset, data, what);
    writes.push_back({effect_cycle(), offset, data});
  }
  uint32_t read(uint32_t offset) {
    uint32_t value = bench_.read(KG_TRK_BASE + offset);
    reads.push_back({effect_cycle(), offset, value});
    return value;
  }
  // MON_DISTORT as one 64-bit value, low word first
  uint64_t distort() {
    uint64_t low = read(kgm::mon::kDistortLo);
    return low | (static_cast<uint64_t>(read(kgm::mon::kDistortHi)) << 32);
  }

  std::vector<Seen> writes;
  std::vector<Seen> reads;

 private:
  kg::Bench& bench_;

  uint64_t effect_cycle() const {
    uint64_t response = bench_.lite.ops.back().response_cycle;
    return response > 2 ? response - 2 : 0;
  }
};

struct RingEntry {
  kgm::Record record{};
  uint64_t cycle = 0;
};

std::vector<RingEntry> ring_entries(kg::Bench& bench, uint32_t base, unsigned size_log2) {
  std::vector<RingEntry> entries;
  for (const kg::WriteRecord* write : kgt::ring_writes(bench, base, size_log2)) {
    if (write->resp != kg::RESP_OKAY || write->data.size() < 64) continue;
    RingEntry entry;
    for (unsigned w = 0; w < 16; w++)
      entry.record[w] = write->data[4 * w] | (write->data[4 * w + 1] << 8) | (write->data[4 * w + 2] << 16) |
                        (static_cast<uint32_t>(write->data[4 * w + 3]) << 24);
    entry.cycle = write->aw_cycle;
    entries.push_back(entry);
  }
  return entries;
}

kgm::MonWords words_of(const uint32_t word[3]) { return kgm::MonWords{word[0], word[1], word[2]}; }

std::string words_text(const kgm::MonWords& words) {
  char text[40];
  std::snprintf(text, sizeof text, "%08x %08x %08x", words[0], words[1], words[2]);
  return text;
}

double metric(uint32_t word, unsigned half) { return static_cast<int16_t>(word >> (16 * half)) / 16384.0; }

// a run of the monitor: its channels, their starts and samples, and its register settings
struct MonitorSetup {
  std::vector<Plan> plans;
  std::vector<kgm::ChannelStart> starts;
  std::vector<unsigned> descriptors;
  std::vector<std::vector<uint8_t>> samples;
  unsigned samples_per_dump = kSamplesPerDump;
  unsigned shift = kShift;
  uint32_t tol[2] = {kTol0, kTol1};
  uint32_t lim[2] = {kgm::mon::kLimReset, kgm::mon::kLimReset};
  uint32_t ctrl = 0;
  uint32_t epoch_period = kEpochPeriod;
  // windows every channel must have formed by the end, and whether the run waits for them
  unsigned min_windows = 2;
  bool wait_windows = false;
};

// the monitor's registers, the starts, the samples until DISTORT is read on every distorted
// channel, the W1C, and every record, read and irq edge against the model
void run_monitor(kg::Bench& bench, const MonitorSetup& setup) {
  const kgm::Build build = kgt::build();
  const unsigned bands = static_cast<unsigned>(kg::kBands);
  const std::vector<Plan>& plans = setup.plans;
  const std::vector<kgm::ChannelStart>& starts = setup.starts;
  const std::vector<unsigned>& descriptors = setup.descriptors;
  const std::vector<std::vector<uint8_t>>& samples = setup.samples;
  Host host(bench);

  // MON_NOISE from the requantizer's set-point: 2 N P G 2^(-2 SH) for dumps of N samples
  uint32_t target = bench.read(KG_IC_BASE(0) + KG_IC_REQ_TARGET) & 0xFFFF;
  const double carrier_gain = 960.4;
  double power = ring_power(target);
  double scale = std::ldexp(1.0, 2 * static_cast<int>(setup.shift));
  uint32_t noise = static_cast<uint32_t>(std::llround(2.0 * setup.samples_per_dump * power * carrier_gain / scale));
  std::printf("track_mon: REQ_TARGET %u, ring power %.3f, MON_NOISE %u for SH %u\n", target, power, noise, setup.shift);
  host.write(kgm::mon::kShift, setup.shift | (setup.shift << 8), "MON_SHIFT");
  host.write(kgm::mon::kNoise0, noise, "MON_NOISE0");
  if (bands > 1) host.write(kgm::mon::kNoise1, noise, "MON_NOISE1");
  host.write(kgm::mon::kTol0, setup.tol[0], "MON_TOL0");
  host.write(kgm::mon::kTol1, setup.tol[1], "MON_TOL1");
  if (setup.lim[0] != kgm::mon::kLimReset || setup.lim[1] != kgm::mon::kLimReset) {
    host.write(kgm::mon::kLim0Band0, setup.lim[0], "MON_LIM0_0");
    host.write(kgm::mon::kLim1Band0, setup.lim[1], "MON_LIM1_0");
    if (bands > 1) host.write(kgm::mon::kLim0Band1, setup.lim[0], "MON_LIM0_1");
    if (bands > 1) host.write(kgm::mon::kLim1Band1, setup.lim[1], "MON_LIM1_1");
  }
  uint64_t enable = 0;
  for (const Plan& plan : plans) enable |= 1ull << plan.channel;
  host.write(kgm::mon::kDistortEnLo, static_cast<uint32_t>(enable), "MON_DISTORT_EN_LO");
  host.write(kgm::mon::kDistortEnHi, static_cast<uint32_t>(enable >> 32), "MON_DISTORT_EN_HI");
  host.write(kgm::mon::kCtrl, setup.ctrl, "MON_CTRL");
  kgt::write_ok(bench, KG_HOST_BASE + kgm::mon::kIrqLevelEn, 1, "IRQ_LEVEL_EN");
  kgt::expect_read(bench, KG_HOST_BASE + kgm::mon::kIrqLevel, 0, "IRQ_LEVEL before any window");
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kDumpRingLog2, true);
  kgt::setup_ring(bench, KG_RING_MEAS, kMeasRing, kMeasRingLog2, true);

  std::vector<uint64_t> start_cycles;
  for (size_t i = 0; i < starts.size(); i++) {
    uint32_t timeline = bench.read(KG_FE_BASE(starts[i].band) + KG_FE_TIMELINE) & 0xFF;
    uint8_t resp = host_command(bench, starts[i], KG_CORR_OP_START, descriptors[i], 0, timeline);
    bench.checks.expect(resp == kg::RESP_OKAY, "start of channel %u answered %u", starts[i].channel, resp);
    start_cycles.push_back(bench.cycle());
  }
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_PERIOD, setup.epoch_period, "PERIOD");
  kgt::write_ok(bench, KG_MEAS_BASE + KG_MEAS_CTRL, KG_MEAS_CTRL_PERIODIC, "MEAS CTRL");
  bench.write(KG_IRQ_STATUS, 0xFFFFFFFF);

  // irq edges, cycle by cycle
  std::vector<std::pair<uint64_t, bool>> irq_edges;
  bool irq_level = bench.top->irq;
  bench.checks.expect(!irq_level, "irq low before the samples");
  bench.core_monitors.push_back([&] {
    bool level = bench.top->irq;
    if (level != irq_level) irq_edges.push_back({bench.cycle(), level});
    irq_level = level;
  });

  uint64_t first_cycle = bench.cycle();
  for (unsigned band = 0; band < bands; band++) bench.fe_start(static_cast<int>(band), samples[band], false);
  auto band_ms = [&](uint64_t cycle) { return (cycle - first_cycle) / (kCyclesPerSample * 40920.0); };

  // run until MON_DISTORT shows both distorted channels or the files end
  uint64_t wanted = 0;
  for (const Plan& plan : plans)
    if (plan.distorted) wanted |= 1ull << plan.channel;
  std::map<unsigned, uint64_t> first_seen;
  uint64_t distort = 0;
  uint64_t progress = 0;
  auto samples_left = [&] {
    for (unsigned band = 0; band < bands; band++)
      if (bench.fe[band].position < samples[band].size()) return true;
    return false;
  };
  while ((distort & wanted) != wanted && samples_left()) {
    bench.run(kPollCycles);
    if (band_ms(bench.cycle()) >= progress + 10.0) {
      progress += 10;
      std::printf("track_mon: %llu ms of band at cycle %llu\n", static_cast<unsigned long long>(progress),
                  static_cast<unsigned long long>(bench.cycle()));
      std::fflush(stdout);
    }
    distort = host.distort();
    for (const Plan& plan : plans)
      if (((distort >> plan.channel) & 1) && !first_seen.count(plan.channel)) first_seen[plan.channel] = bench.cycle();
  }
  // then, where asked, until every channel has formed its windows, MON_DISTORT read alongside
  auto windows_formed = [&] {
    for (const Plan& plan : plans) {
      host.write(kgm::mon::kSel, plan.channel, "MON_SEL");
      if ((host.read(kgm::mon::kState) >> 16) < setup.min_windows) return false;
    }
    return true;
  };
  while (setup.wait_windows && !windows_formed() && samples_left()) {
    bench.run(kPollCycles);
    distort = host.distort();
    for (const Plan& plan : plans)
      if (((distort >> plan.channel) & 1) && !first_seen.count(plan.channel)) first_seen[plan.channel] = bench.cycle();
  }
  for (const Plan& plan : plans) {
    bool flagged = first_seen.count(plan.channel);
    bench.checks.expect(flagged == plan.distorted, "channel %u (%s): MON_DISTORT %s by %.2f ms", plan.channel,
                        plan.distorted ? "distorted" : "clean", flagged ? "set" : "clear", band_ms(bench.cycle()));
    if (flagged)
      std::printf("track_mon: channel %u DISTORT first read at %.2f ms of band (cycle %llu)\n", plan.channel,
                  band_ms(first_seen[plan.channel]), static_cast<unsigned long long>(first_seen[plan.channel]));
  }

  // a measurement record of each flagged channel with DISTORT, written before the W1C
  auto records_flagged = [&] {
    uint64_t seen = 0;
    for (const RingEntry& entry : ring_entries(bench, kMeasRing, kMeasRingLog2))
      if (entry.record[14] & 4) seen |= 1ull << record_channel(entry.record);
    return seen;
  };
  for (unsigned polls = 0; (records_flagged() & distort & wanted) != (distort & wanted) && polls < 200; polls++)
    bench.run(kPollCycles);
  bench.checks.expect((records_flagged() & distort & wanted) == (distort & wanted),
                      "a measurement record with DISTORT of every flagged channel, 0x%016llx of 0x%016llx",
                      static_cast<unsigned long long>(records_flagged()), static_cast<unsigned long long>(distort & wanted));
  distort = host.distort();

  // irq through IRQ_LEVEL, then low after a W1C of MON_DISTORT
  bool irq_flagged = bench.top->irq;
  uint32_t level = bench.read(KG_HOST_BASE + kgm::mon::kIrqLevel);
  bench.checks.expect(irq_flagged && level == 1, "with DISTORT set and enabled: irq %d, IRQ_LEVEL %u", irq_flagged, level);
  uint64_t clear_issued = bench.cycle();
  host.write(kgm::mon::kDistortLo, 0xFFFFFFFF, "MON_DISTORT_LO W1C");
  host.write(kgm::mon::kDistortHi, 0xFFFFFFFF, "MON_DISTORT_HI W1C");
  uint64_t cleared = bench.cycle();
  bench.run(16);
  bool irq_after = bench.top->irq;
  level = bench.read(KG_HOST_BASE + kgm::mon::kIrqLevel);
  uint64_t after = host.distort();
  bench.checks.expect(!irq_after && level == 0 && after == 0,
                      "16 cycles after the W1C: irq %d, IRQ_LEVEL %u, MON_DISTORT 0x%016llx", irq_after, level,
                      static_cast<unsigned long long>(after));

  // the samples stop, L1 first so that the last epoch's L5 latches are served, and the
  // records in flight are written
  bench.fe[0].end = bench.fe[0].position;
  bench.run(3 * 2048 * kCyclesPerSample);
  if (bands > 1) bench.fe[1].end = bench.fe[1].position;
  bench.run(60000);
  bench.core_monitors.pop_back();
  uint64_t end_cycle = bench.cycle();
  kgt::expect_read(bench, KG_RING_BASE(KG_RING_DUMP) + KG_RING_DROPS, 0, "dump ring DROPS");
  kgt::expect_read(bench, KG_RING_BASE(KG_RING_MEAS) + KG_RING_DROPS, 0, "measurement ring DROPS");
  kgt::expect_read(bench, KG_CORR_BASE + KG_CORR_CNT_DEADLINE, 0, "CNT_DEADLINE");
  std::vector<uint32_t> final_state(build.channels);
  for (const Plan& plan : plans) {
    host.write(kgm::mon::kSel, plan.channel, "MON_SEL");
    for (uint32_t offset : {kgm::mon::kMetric0, kgm::mon::kMetric1, kgm::mon::kBase0, kgm::mon::kBase1, kgm::mon::kState})
      host.read(offset);
    final_state[plan.channel] = host.reads.back().value;
  }
  for (uint32_t offset : {kgm::mon::kStale, kgm::mon::kOverrun, kgm::mon::kWindows}) host.read(offset);
  host.distort();

  // the run's events in cycle order, dumps at the cycle of their write address
  std::vector<RingEntry> dumps = ring_entries(bench, kDumpRing, kDumpRingLog2);
  std::vector<RingEntry> records = ring_entries(bench, kMeasRing, kMeasRingLog2);
  uint32_t dump_count = bench.read(KG_RING_BASE(KG_RING_DUMP) + KG_RING_WR_INDEX);
  uint32_t record_count = bench.read(KG_RING_BASE(KG_RING_MEAS) + KG_RING_WR_INDEX);
  bench.checks.expect(dump_count == dumps.size() && dump_count < (1u << kDumpRingLog2) && dump_count > 0,
                      "%u dumps visible, %zu written, ring of %u", dump_count, dumps.size(), 1u << kDumpRingLog2);
  bench.checks.expect(record_count == records.size() && record_count < (1u << kMeasRingLog2) && record_count > 0,
                      "%u measurement records visible, %zu written", record_count, records.size());

  std::vector<Event> events;
  for (const Seen& write : host.writes) events.push_back({Event::kWrite, write.cycle, 0, write.offset, write.value});
  for (size_t i = 0; i < starts.size(); i++) events.push_back({Event::kStart, start_cycles[i], starts[i].channel});
  for (size_t i = 0; i < dumps.size(); i++) {
    Event event{Event::kDump, dumps[i].cycle, record_channel(dumps[i].record)};
    event.record = dumps[i].record;
    events.push_back(event);
  }
  auto by_cycle = [](const Event& a, const Event& b) { return a.cycle < b.cycle; };

  // first pass: the outcomes and their cycles
  std::vector<kgm::MonModel::Outcome> outcomes;
  {
    kgm::MonModel model(static_cast<int>(build.channels), static_cast<int>(build.bands));
    std::vector<Event> feed = events;
    std::stable_sort(feed.begin(), feed.end(), by_cycle);
    for (const Event& event : feed) {
      if (event.kind == Event::kWrite) model.write(event.cycle, event.offset, event.data);
      if (event.kind == Event::kStart) model.start_spacings(event.cycle, static_cast<int>(event.channel), 1, kEarly, kVeryEarly);
      if (event.kind == Event::kDump) model.dump(event.cycle, event.record.data());
    }
    outcomes = model.take_outcomes(end_cycle + 100000);
  }

  // second pass: the state on either side of every outcome, at every record and every read
  for (size_t i = 0; i < outcomes.size(); i++) {
    events.push_back({Event::kBefore, outcomes[i].cycle, static_cast<unsigned>(outcomes[i].chan), 0, 0, {}, i});
    events.push_back({Event::kAfter, outcomes[i].cycle + 1, static_cast<unsigned>(outcomes[i].chan), 0, 0, {}, i});
  }
  for (size_t i = 0; i < records.size(); i++) {
    Event event{Event::kRecord, records[i].cycle > 4 ? records[i].cycle - 4 : 0, record_channel(records[i].record)};
    event.index = i;
    events.push_back(event);
  }
  for (size_t i = 0; i < host.reads.size(); i++) {
    Event event{host.reads[i].offset == kgm::mon::kDistortLo || host.reads[i].offset == kgm::mon::kDistortHi
                    ? Event::kDistortRead
                    : Event::kStateRead,
                host.reads[i].cycle, 0, host.reads[i].offset};
    event.index = i;
    events.push_back(event);
  }
  // irq: at every edge of the design, and every 20,000 cycles
  for (size_t i = 0; i < irq_edges.size(); i++) {
    events.push_back({Event::kIrqCheck, irq_edges[i].first > kNear ? irq_edges[i].first - kNear : 0, 0, 0, 0, {}, i});
    events.push_back({Event::kIrqCheck, irq_edges[i].first + kNear, 1, 0, 0, {}, i});
  }
  std::vector<uint64_t> checkpoints;
  for (uint64_t c = first_cycle; c < end_cycle; c += kPollCycles) checkpoints.push_back(c);
  for (size_t i = 0; i < checkpoints.size(); i++) events.push_back({Event::kIrqCheck, checkpoints[i], 2, 0, 0, {}, i});
  std::stable_sort(events.begin(), events.end(), by_cycle);

  std::vector<kgm::MonWords> before(outcomes.size()), after_words(outcomes.size());
  std::vector<std::pair<uint64_t, uint64_t>> distort_around(outcomes.size());
  std::vector<kgm::MonWords> record_expected(records.size());
  std::vector<uint64_t> read_expected(host.reads.size());
  std::vector<uint32_t> state_expected(host.reads.size());
  std::vector<std::pair<bool, bool>> edge_model(irq_edges.size());
  std::vector<bool> checkpoint_model(checkpoints.size());
  kgm::MonModel model(static_cast<int>(build.channels), static_cast<int>(build.bands));
  auto distort_mask = [&](uint64_t cycle) {
    uint64_t mask = 0;
    for (const Plan& plan : plans)
      if (model.channel(cycle, static_cast<int>(plan.channel)).distort) mask |= 1ull << plan.channel;
    return mask;
  };
  uint64_t latched_high = 0;
  for (const Event& event : events) {
    uint32_t word[3];
    switch (event.kind) {
      case Event::kWrite:
        model.write(event.cycle, event.offset, event.data);
        break;
      case Event::kStart:
        model.start_spacings(event.cycle, static_cast<int>(event.channel), 1, kEarly, kVeryEarly);
        break;
      case Event::kDump:
        model.dump(event.cycle, event.record.data());
        break;
      case Event::kBefore:
        model.stat(event.cycle, static_cast<int>(event.channel), word);
        before[event.index] = words_of(word);
        distort_around[event.index].first = distort_mask(event.cycle);
        break;
      case Event::kAfter:
        model.stat(event.cycle, static_cast<int>(event.channel), word);
        after_words[event.index] = words_of(word);
        distort_around[event.index].second = distort_mask(event.cycle);
        break;
      case Event::kRecord:
        model.stat(event.cycle, static_cast<int>(event.channel), word);
        record_expected[event.index] = words_of(word);
        break;
      case Event::kDistortRead:
        if (event.offset == kgm::mon::kDistortLo) {
          uint64_t mask = distort_mask(event.cycle);
          latched_high = mask >> 32;
          read_expected[event.index] = mask;
        } else {
          read_expected[event.index] = latched_high << 32;
        }
        break;
      case Event::kStateRead: {
        uint32_t data = 0;
        model.read(event.cycle, event.offset, &data);
        state_expected[event.index] = data;
        break;
      }
      case Event::kIrqCheck:
        if (event.channel == 0) edge_model[event.index].first = model.irq(event.cycle);
        else if (event.channel == 1) edge_model[event.index].second = model.irq(event.cycle);
        else checkpoint_model[event.index] = model.irq(event.cycle);
        break;
    }
  }

  // outcomes of a channel near a cycle
  auto near_outcomes = [&](unsigned channel, uint64_t cycle) {
    std::vector<size_t> found;
    for (size_t i = 0; i < outcomes.size(); i++)
      if (static_cast<unsigned>(outcomes[i].chan) == channel && outcomes[i].cycle + kNear >= cycle &&
          outcomes[i].cycle <= cycle + kNear)
        found.push_back(i);
    return found;
  };

  // measurement records: words 12 to 14 against the model, 15 zero
  unsigned record_exact = 0, record_near = 0, record_differing = 0;
  std::map<unsigned, size_t> first_distort_record;
  for (size_t i = 0; i < records.size(); i++) {
    const kgm::Record& record = records[i].record;
    unsigned channel = record_channel(record);
    kgm::MonWords seen{record[12], record[13], record[14]};
    bool ok = seen == record_expected[i];
    if (ok) record_exact++;
    else {
      for (size_t o : near_outcomes(channel, records[i].cycle))
        if (seen == before[o] || seen == after_words[o]) ok = true;
      if (ok) record_near++;
    }
    if (!ok || record[15] != 0) {
      if (record_differing++ < 6)
        bench.checks.fail("record of channel %u at epoch %u (cycle %llu, %.3f ms): words 12 to 15 %s %08x, model %s",
                          channel, record[1], static_cast<unsigned long long>(records[i].cycle), band_ms(records[i].cycle),
                          words_text(seen).c_str(), record[15], words_text(record_expected[i]).c_str());
    }
    if ((record[14] & 4) && !first_distort_record.count(channel)) first_distort_record[channel] = i;
    bool latched = (record[0] & 0xF) == KG_REC_TYPE_MEAS && record_status(record) == KG_LATCH_OK;
    bench.checks.expect(latched, "record %zu: word 0 0x%08x", i, record[0]);
  }
  bench.checks.expect(record_differing == 0,
                      "%u of %zu measurement records differ from the model in words 12 to 15 (%u exact, %u beside an outcome)",
                      record_differing, records.size(), record_exact, record_near);

  // MON_DISTORT reads and the read-back registers
  unsigned read_differing = 0;
  for (size_t i = 0; i < host.reads.size(); i++) {
    const Seen& read = host.reads[i];
    bool distort_read = read.offset == kgm::mon::kDistortLo || read.offset == kgm::mon::kDistortHi;
    uint32_t expected = distort_read ? static_cast<uint32_t>(read.offset == kgm::mon::kDistortLo ? read_expected[i]
                                                                                                  : read_expected[i] >> 32)
                                     : state_expected[i];
    bool ok = read.value == expected;
    if (!ok && distort_read) {
      for (const Plan& plan : plans)
        for (size_t o : near_outcomes(plan.channel, read.cycle)) {
          uint64_t around[2] = {distort_around[o].first, distort_around[o].second};
          for (uint64_t mask : around)
            if (read.value == static_cast<uint32_t>(read.offset == kgm::mon::kDistortLo ? mask : mask >> 32)) ok = true;
        }
    }
    if (!ok && read_differing++ < 6)
      bench.checks.fail("read of tracking offset 0x%03x at cycle %llu (%.3f ms): 0x%08x, model 0x%08x", read.offset,
                        static_cast<unsigned long long>(read.cycle), band_ms(read.cycle), read.value, expected);
  }
  bench.checks.expect(read_differing == 0, "%u of %zu monitor register reads differ from the model", read_differing,
                      host.reads.size());

  // irq: each edge of the design beside a change of the model's mon_irq, and the same level at
  // every checkpoint away from an edge
  for (size_t i = 0; i < irq_edges.size(); i++) {
    bool rises = irq_edges[i].second;
    bench.checks.expect(edge_model[i].first != rises && edge_model[i].second == rises,
                        "irq %s at cycle %llu (%.3f ms): the model's mon_irq is %d before and %d after", rises ? "rise" : "fall",
                        static_cast<unsigned long long>(irq_edges[i].first), band_ms(irq_edges[i].first), edge_model[i].first,
                        edge_model[i].second);
    std::printf("track_mon: irq %s at cycle %llu, %.3f ms of band\n", rises ? "rises" : "falls",
                static_cast<unsigned long long>(irq_edges[i].first), band_ms(irq_edges[i].first));
  }
  unsigned checkpoint_differing = 0;
  for (size_t i = 0; i < checkpoints.size(); i++) {
    bool design = false, near_edge = false;
    for (const auto& edge : irq_edges) {
      if (edge.first <= checkpoints[i]) design = edge.second;
      if (edge.first + kNear >= checkpoints[i] && edge.first <= checkpoints[i] + kNear) near_edge = true;
    }
    if (!near_edge && design != checkpoint_model[i]) checkpoint_differing++;
  }
  bench.checks.expect(checkpoint_differing == 0, "irq differs from the model's mon_irq at %u of %zu checkpoints",
                      checkpoint_differing, checkpoints.size());
  bool fell_after_clear = false;
  for (const auto& edge : irq_edges)
    if (!edge.second && edge.first >= clear_issued && edge.first <= cleared + 16) fell_after_clear = true;
  bench.checks.expect(fell_after_clear, "irq falls between the W1C writes (cycle %llu) and 16 cycles after them (%llu)",
                      static_cast<unsigned long long>(clear_issued), static_cast<unsigned long long>(cleared + 16));

  // the figures: each channel's outcomes, the first record with DISTORT, the final state
  for (const Plan& plan : plans) {
    unsigned windows = 0, deviations = 0;
    double set_ms = -1;
    for (const kgm::MonModel::Outcome& outcome : outcomes) {
      if (static_cast<unsigned>(outcome.chan) != plan.channel || outcome.stale) continue;
      windows++;
      deviations += outcome.deviation ? 1 : 0;
      if (outcome.distort && set_ms < 0) set_ms = band_ms(outcome.cycle);
      std::printf("track_mon: ch %u outcome at %.3f ms: WA %+.4f ELA %+.4f RATIO %.4f WRATIO %.4f%s%s count %u\n",
                  plan.channel, band_ms(outcome.cycle), outcome.metric[0] / 16384.0, outcome.metric[1] / 16384.0,
                  outcome.metric[2] / 16384.0, outcome.metric[3] / 16384.0, outcome.weak ? " weak" : "",
                  outcome.deviation ? " deviation" : "", outcome.deviations);
    }
    std::printf("track_mon: ch %u %s: %u windows, %u deviations, DISTORT set by the model at %.3f ms\n", plan.channel,
                plan.distorted ? "distorted" : "clean", windows, deviations, set_ms);
    auto found = first_distort_record.find(plan.channel);
    bench.checks.expect((found != first_distort_record.end()) == plan.distorted, "channel %u: a record with DISTORT %s",
                        plan.channel, found != first_distort_record.end() ? "seen" : "not seen");
    if (found != first_distort_record.end()) {
      const kgm::Record& record = records[found->second].record;
      std::printf("track_mon: ch %u first record with DISTORT: epoch %u, %.3f ms, words 12 to 14 %08x %08x %08x "
                  "(WA %+.4f ELA %+.4f RATIO %.4f WRATIO %.4f, count %u, windows %u)\n",
                  plan.channel, record[1], band_ms(records[found->second].cycle), record[12], record[13], record[14],
                  metric(record[12], 0), metric(record[12], 1), metric(record[13], 0), metric(record[13], 1),
                  (record[14] >> 8) & 0xFF, record[14] >> 16);
    }
    uint32_t state = final_state[plan.channel];
    bench.checks.expect((state & 3) == 3 && (state >> 16) >= setup.min_windows,
                        "channel %u at the end: MON_STATE 0x%08x, MON_VALID and BASE_VALID with %u windows or more",
                        plan.channel, state, setup.min_windows);
  }
  std::printf("track_mon: %zu records against the model (%u exact, %u beside an outcome), %zu monitor register reads, "
              "%zu irq edges and %zu irq checkpoints\n",
              records.size(), record_exact, record_near, host.reads.size(), irq_edges.size(), checkpoints.size());
  std::printf("track_mon: %zu dumps, %zu records, %zu outcomes, irq high for %llu cycles, W1C at %.3f ms, %llu cycles\n",
              dumps.size(), records.size(), outcomes.size(), static_cast<unsigned long long>(bench.irq_cycles),
              band_ms(cleared), static_cast<unsigned long long>(bench.cycle()));
}
}  // namespace

// The correlation-shape monitor on live samples of both bands. On L1 channel 3 tracks a
// satellite at 50 dB-Hz, and after its baseline window a second replica of the same code
// appears 0.25 chip behind it, 3 dB stronger, in phase and at the same carrier frequency. On
// L5 channel 33 tracks a satellite of an L5-style code at 50 dB-Hz, and a replica 3 dB
// stronger appears 0.2 chip behind it and drifts away at 2 chip/s (230 Hz below its
// carrier). Channels 4 and 34 track clean satellites on the same bands. Every channel is
// started by a host command with its truth and runs with the loops at their reset
// coefficients, so its rates stay those of the truth.
//
// Every dump and measurement record the DMA engine writes is replayed, with the starts and
// the register traffic, into the monitor model at the cycle of its write address. Words 12 to
// 14 of every record, every MON_DISTORT read and the irq output must agree with the model;
// near an outcome of the record's channel either side of the outcome is accepted. DISTORT
// must be set on channels 3 and 33 and never on 4 and 34, raise irq through IRQ_LEVEL, and a
// W1C of MON_DISTORT must take irq low. The one-band build runs the L1 half alone.
KG_TEST(track_mon) {
  const unsigned bands = static_cast<unsigned>(kg::kBands);
  MonitorSetup setup;
  std::vector<Plan>& plans = setup.plans;
  for (const Plan& plan : kPlan)
    if (plan.band < bands) plans.push_back(plan);
  if (!bench.checks.expect(plans.size() == 2 * bands, "%zu channels planned for %u bands", plans.size(), bands)) return;
  std::vector<std::vector<uint8_t>>& samples = setup.samples;
  samples.resize(bands);
  std::vector<BandTruth> truths(bands);
  for (unsigned band = 0; band < bands; band++) {
    std::string path = kgt::option(band == 0 ? "--band" : "--band5");
    samples[band] = kgt::read_file(path);
    truths[band] = band_truth(path + ".json");
    if (!bench.checks.expect(samples[band].size() >= 1000000 && truths[band].sats.size() == 3 &&
                                 truths[band].positions.size() == 3,
                             "band %u file '%s' with two satellites and a replica", band, path.c_str()))
      return;
  }

  bench.power_on();
  bench.mem.set_latency(1, 8);

  // codes, with the generator's first chips against the model's
  std::vector<kgm::ChannelStart>& starts = setup.starts;
  std::vector<unsigned>& descriptors = setup.descriptors;
  for (const Plan& plan : plans) {
    const BandTruth& truth = truths[plan.band];
    const Satellite& sat = truth.sats[plan.satellite];
    size_t at = truth.positions[plan.satellite];
    kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(sat.prn ? sat.prn : 1);
    double length = 1023;
    if (plan.band == 1) {
      double state = json_number(truth.text, "l5_xb_state", at);
      bench.checks.expect(!std::isnan(state), "channel %u: the truth names the L5 code's XB state", plan.channel);
      desc = l5_code(static_cast<unsigned>(state));
      length = kL5Length;
    }
    std::vector<uint8_t> chips = kgm::code_chips(desc, {});
    std::string first;
    for (size_t i = 0; i < 32 && i < chips.size(); i++) first += static_cast<char>('0' + chips[i]);
    std::string expected = json_string(truth.text, "first_chips", at);
    bench.checks.expect(first == expected, "channel %u: descriptor chips %s, generator %s", plan.channel, first.c_str(),
                        expected.c_str());
    kgt::write_descriptor(bench, plan.channel, desc);
    descriptors.push_back(plan.channel);
    starts.push_back(start_for(sat, length, plan.channel, plan.band));
  }

  std::string deviations_option = kgt::option("--deviations");
  unsigned deviations = deviations_option.empty() ? kDeviations : static_cast<unsigned>(std::stoul(deviations_option));
  setup.ctrl = kgm::mon::ctrl(true, kWindowLog2, kBaseLog2, kSmooth, deviations);
  run_monitor(bench, setup);
}

namespace {

constexpr double kFastChipRate = 10.23e6;
constexpr unsigned kCaLength = 1023;
constexpr unsigned kFastSamplesPerDump = 4092;
constexpr uint32_t kShortEpochPeriod = 8192;
constexpr unsigned kShortShift = 3;
constexpr double kNoiseSigma = 3.07;
constexpr size_t kShortSamples = 130000;
// limits of band 0: |WA| 0.1 and |ELA| 0.2, RATIO and WRATIO unlimited, in 2^-14
constexpr uint32_t kShortLim0 = 1638u | (3277u << 16);
constexpr uint32_t kShortLim1 = 0x7FFF7FFF;

// C/A chips, 0 for +1, from the G1 and G2 registers with G2's two phase-select stages
std::vector<uint8_t> ca_chips(unsigned select0, unsigned select1) {
  unsigned g1[11], g2[11];
  for (unsigned stage = 1; stage <= 10; stage++) g1[stage] = g2[stage] = 1;
  std::vector<uint8_t> chips(kCaLength);
  for (unsigned n = 0; n < kCaLength; n++) {
    chips[n] = static_cast<uint8_t>(g1[10] ^ g2[select0] ^ g2[select1]);
    unsigned feed1 = g1[3] ^ g1[10];
    unsigned feed2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
    for (unsigned stage = 10; stage > 1; stage--) {
      g1[stage] = g1[stage - 1];
      g2[stage] = g2[stage - 1];
    }
    g1[1] = feed1;
    g2[1] = feed2;
  }
  return chips;
}

struct Signal {
  const std::vector<uint8_t>* chips;
  Satellite sat;
};

// band samples at 40.92 Msps: complex Gaussian noise of kNoiseSigma levels per component and
// the signals at their C/N0 against it, quantized to 4-bit codes as the band files hold them
std::vector<uint8_t> band_samples(const std::vector<Signal>& signals, size_t count, uint64_t seed) {
  std::mt19937_64 random(seed);
  std::normal_distribution<double> gauss(0.0, kNoiseSigma);
  std::vector<uint8_t> samples(count);
  auto code = [](double level) {
    return static_cast<int>(std::min(7.0, std::max(-8.0, std::floor(level / 2.0))));
  };
  for (size_t k = 0; k < count; k++) {
    double re = gauss(random), im = gauss(random);
    for (const Signal& signal : signals) {
      const Satellite& sat = signal.sat;
      double amplitude = std::sqrt(std::pow(10.0, sat.cn0 / 10.0) * 2.0 * kNoiseSigma * kNoiseSigma / kBandRate);
      double chips = (static_cast<double>(k) - sat.delay) / kBandRate * sat.code_rate;
      long long index = static_cast<long long>(std::floor(chips)) % kCaLength;
      if (index < 0) index += kCaLength;
      double sign = (*signal.chips)[static_cast<size_t>(index)] ? -1.0 : 1.0;
      double angle = 2.0 * M_PI * sat.doppler * static_cast<double>(k) / kBandRate + sat.phase;
      re += amplitude * sign * std::cos(angle);
      im += amplitude * sign * std::sin(angle);
    }
    samples[k] = static_cast<uint8_t>((code(re) & 0xF) | ((code(im) & 0xF) << 4));
  }
  return samples;
}

Satellite fast_satellite(unsigned prn, double cn0, double doppler, double delay, double phase) {
  Satellite sat;
  sat.prn = prn;
  sat.cn0 = cn0;
  sat.doppler = doppler;
  sat.delay = delay;
  sat.phase = phase;
  sat.code_rate = kFastChipRate * (1.0 + doppler / kL1Hz);
  return sat;
}

}  // namespace

// A replica present from the start, caught by the band's limits in the first window, at the
// smallest window of 16 dumps. The test forms its own L1 samples: C/A codes at 10.23 Mchip/s,
// so that a dump spans 0.1 ms and a window 1.6 ms. Channel 3 tracks satellite 11 at 55 dB-Hz
// with a replica of the same code 3 dB stronger and 0.25 chip behind it, in phase and at its
// carrier frequency, from the first sample. Channel 4 tracks satellite 23 at 55 dB-Hz alone.
// With B = 0 and N = 1 the first window that is not weak sets the baseline, and one beyond
// the limits of WA (0.1) or ELA (0.2) sets DISTORT. The rest is the run of track_mon: words 12
// to 14 of every record, every MON_DISTORT and read-back register read and the irq output
// against the model, DISTORT on channel 3 alone, its interrupt and the W1C.
KG_TEST(track_mon_limits) {
  MonitorSetup setup;
  setup.plans = {{3, 0, 0, true}, {4, 0, 1, false}};
  std::vector<uint8_t> chips11 = ca_chips(3, 4), chips23 = ca_chips(1, 3);
  Satellite distorted = fast_satellite(11, 55.0, 1800.0, 5000.3, 0.4);
  Satellite replica = distorted;
  replica.cn0 = 58.0;
  replica.delay = distorted.delay + 0.25 * kBandRate / distorted.code_rate;
  Satellite clean = fast_satellite(23, 55.0, -2600.0, 21000.0, 1.7);
  setup.samples.push_back(
      band_samples({{&chips11, distorted}, {&chips11, replica}, {&chips23, clean}}, kShortSamples, bench.seed));
  std::printf("track_mon_limits: %zu band samples, %.3f ms, seed %llu\n", setup.samples[0].size(),
              setup.samples[0].size() / 40920.0, static_cast<unsigned long long>(bench.seed));

  bench.power_on();
  bench.mem.set_latency(1, 8);

  // the model's chips of each descriptor against the registers above
  const Satellite* sats[2] = {&distorted, &clean};
  const std::vector<uint8_t>* expected[2] = {&chips11, &chips23};
  for (unsigned i = 0; i < 2; i++) {
    const Plan& plan = setup.plans[i];
    kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(sats[i]->prn);
    std::vector<uint8_t> model_chips = kgm::code_chips(desc, {});
    bench.checks.expect(model_chips == *expected[i], "channel %u: the descriptor's %zu chips of satellite %u",
                        plan.channel, model_chips.size(), sats[i]->prn);
    kgt::write_descriptor(bench, plan.channel, desc);
    setup.descriptors.push_back(plan.channel);
    setup.starts.push_back(start_for(*sats[i], kCaLength, plan.channel, plan.band));
  }

  setup.samples_per_dump = kFastSamplesPerDump;
  setup.shift = kShortShift;
  setup.lim[0] = kShortLim0;
  setup.lim[1] = kShortLim1;
  setup.ctrl = kgm::mon::ctrl(true, kWindowLog2, kBaseLog2, kSmooth, kDeviations);
  setup.epoch_period = kShortEpochPeriod;
  setup.min_windows = 1;
  setup.wait_windows = true;
  run_monitor(bench, setup);
}
