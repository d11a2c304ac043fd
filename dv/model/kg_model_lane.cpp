#include <algorithm>
#include <cmath>

#include "kg_model.h"
#include "kg_regs.h"

namespace kgm {

namespace {

int level(unsigned nibble) {
  int code = (nibble & 0x8) ? static_cast<int>(nibble) - 16 : static_cast<int>(nibble);
  return 2 * code + 1;
}

int64_t floor_div(int64_t num, int64_t den) {
  int64_t q = num / den;
  if ((num % den != 0) && ((num < 0) != (den < 0))) q--;
  return q;
}

struct CarrierTable {
  int c[64];
  int s[64];
  CarrierTable() {
    for (int k = 0; k < 64; k++) {
      c[k] = static_cast<int>(std::floor(31.0 * std::cos(2.0 * M_PI * k / 64.0) + 0.5));
      s[k] = static_cast<int>(std::floor(31.0 * std::sin(2.0 * M_PI * k / 64.0) + 0.5));
    }
  }
};

// chip value of a tap along the continuous sequence; period index 0 holds the start phase
unsigned tap_value(const std::vector<uint8_t>& chips, const CodeDescriptor& desc, int64_t tap, uint64_t periods) {
  const int64_t period = static_cast<int64_t>(chips.size());
  int64_t whole = tap >> 32;
  int64_t index = whole - floor_div(whole, period) * period;
  unsigned value = chips[static_cast<size_t>(index)];
  unsigned length = desc.overlay_length();
  if (length) {
    int64_t p = static_cast<int64_t>(periods) + floor_div(whole, period);
    int64_t bit = p - floor_div(p, length) * length;
    if (bit < 20 && ((desc.word[6] >> bit) & 1)) value ^= 1;
  }
  if (desc.boc() && (static_cast<uint64_t>(tap) & 0x80000000ull)) value ^= 1;
  return value;
}

}  // namespace

LaneRun lane_run(const LaneStart& start, const CodeDescriptor& desc, const std::vector<uint32_t>& code_memory,
                 const std::vector<uint8_t>& codes, const std::vector<uint8_t>& flags, uint64_t end,
                 const std::vector<uint64_t>& latch_samples, const DumpHandler& handler) {
  static const CarrierTable table;
  LaneRun out;
  const std::vector<uint8_t> chips = code_chips(desc, code_memory);
  const uint64_t period_units = static_cast<uint64_t>(chips.size()) << 32;
  const int early = static_cast<int>(std::min(start.early, 24u));
  const int very_early = static_cast<int>(std::min(start.very_early, 24u));
  const int offsets[5] = {very_early, early, 0, -early, -very_early};

  std::vector<unsigned> block_flags(codes.size() / 2048 + 1, 0);
  for (size_t n = 0; n < codes.size() && n < flags.size(); n++) block_flags[n >> 11] |= flags[n] & 0xF;

  uint64_t phase = start.code_phase;
  uint64_t carrier = start.carr_phase;
  uint32_t code_rate = start.code_rate;
  uint32_t carr_rate = start.carr_rate;
  bool pending = false;
  LaneUpdate update;
  uint32_t periods = 0;
  int32_t acc[10] = {};
  const uint64_t first_sample = start.block << 11;
  uint64_t opened = first_sample;
  size_t next_latch = 0;
  // the start's overlay phase, 0 when at or above the overlay length
  const unsigned overlay_length = desc.overlay_length();
  const uint64_t overlay_start = overlay_length && start.overlay_phase < overlay_length ? start.overlay_phase : 0;
  uint64_t last_dump = 0;

  for (uint64_t n = first_sample; n < end && n < codes.size(); n++) {
    if (n > first_sample) {
      phase += code_rate & 0x7FFFFFFFu;
      carrier += static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(carr_rate)));
      if (phase >= period_units) {
        // code epoch: close the dump, then apply a due update
        phase -= period_units;
        periods++;
        Record record{};
        unsigned dump_flags = 0;
        for (uint64_t b = opened >> 11; b <= (n - 1) >> 11; b++) dump_flags |= block_flags[b];
        record[0] = KG_REC_TYPE_DUMP | (start.channel << 8) | (start.band << 14) | ((start.generation & 0xFF) << 16) |
                    (dump_flags << 24);
        record[1] = periods;
        record[2] = static_cast<uint32_t>(n >> 11);
        record[3] = static_cast<uint32_t>(n & 2047);
        for (int w = 0; w < 10; w++) record[4 + w] = static_cast<uint32_t>(acc[w]);
        record[14] = code_rate;
        record[15] = carr_rate;
        out.dumps.push_back(record);
        for (int32_t& a : acc) a = 0;
        opened = n;
        last_dump = n;
        if (pending && static_cast<uint16_t>(periods - 1 - update.tag) < 0x8000) {
          code_rate = update.code_rate;
          carr_rate = update.carr_rate;
          pending = false;
        }
        LaneUpdate next;
        if (handler && handler(record, next)) {
          update = next;
          pending = true;
        }
      }
    }

    while (next_latch < latch_samples.size() && latch_samples[next_latch] < n) next_latch++;
    if (next_latch < latch_samples.size() && latch_samples[next_latch] == n) {
      Latch latch;
      latch.sample = n;
      latch.code_phase = phase;
      latch.carr_phase = carrier;
      latch.code_rate = code_rate;
      latch.carr_rate = carr_rate;
      latch.periods = periods;
      latch.dumps_before = out.dumps.size();
      latch.last_dump_sample = last_dump;
      out.latches.push_back(latch);
      next_latch++;
    }

    int i = level(codes[n] & 0xF), q = level(codes[n] >> 4);
    unsigned entry = static_cast<unsigned>(((static_cast<uint64_t>(static_cast<uint32_t>(carrier)) + (1u << 25)) >> 26) & 63);
    int wiped_i = i * table.c[entry] + q * table.s[entry];
    int wiped_q = q * table.c[entry] - i * table.s[entry];
    for (int t = 0; t < 5; t++) {
      int64_t tap = static_cast<int64_t>(phase) + static_cast<int64_t>(offsets[t]) * (1ll << 28);
      bool negative = tap_value(chips, desc, tap, overlay_start + periods) != 0;
      acc[2 * t] = static_cast<int32_t>(static_cast<uint32_t>(acc[2 * t]) +
                                        static_cast<uint32_t>(negative ? -wiped_i : wiped_i));
      acc[2 * t + 1] = static_cast<int32_t>(static_cast<uint32_t>(acc[2 * t + 1]) +
                                            static_cast<uint32_t>(negative ? -wiped_q : wiped_q));
    }
  }
  return out;
}

DumpHandler tracking_handler(TrackingChannel& tracking, TrackingLog& log) {
  return [&tracking, &log](const Record& dump, LaneUpdate& update) {
    TrackingChannel::Update next = tracking.dump(dump);
    log.lock_after.push_back(tracking.lock_flags());
    log.cn0_after.push_back(tracking.cn0());
    update.code_rate = next.code_rate;
    update.carr_rate = next.carr_rate;
    update.tag = next.tag;
    return !next.stop;
  };
}

Record measurement(const LaneStart& start, const Latch& latch, uint32_t epoch_count, bool time_mark, unsigned cn0,
                   unsigned lock, const MonWords& monitor) {
  Record record{};
  record[0] = KG_REC_TYPE_MEAS | (start.channel << 8) | (start.band << 14) | ((start.generation & 0xFF) << 16);
  record[1] = epoch_count;
  record[2] = static_cast<uint32_t>(latch.sample);
  record[3] = static_cast<uint32_t>((latch.sample >> 32) & 0xFFFF) | (time_mark ? 1u << 16 : 0);
  record[4] = static_cast<uint32_t>(latch.code_phase);
  record[5] = static_cast<uint32_t>(latch.code_phase >> 32) & 0xFFFF;
  record[6] = static_cast<uint32_t>(latch.carr_phase);
  record[7] = static_cast<uint32_t>(latch.carr_phase >> 32);
  record[8] = latch.carr_rate;
  record[9] = latch.code_rate;
  record[10] = (cn0 & 0xFFFF) | ((lock & 0xFF) << 16);
  record[11] = latch.periods;
  for (unsigned w = 0; w < 3; w++) record[12 + w] = monitor[w];
  return record;
}

}  // namespace kgm
