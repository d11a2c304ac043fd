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

// chip of a tap at phase T (whole chips in [63:32] of a signed value) along the periodic sequence
unsigned tap_chip(const std::vector<uint8_t>& chips, int64_t tap, unsigned period) {
  int64_t whole = tap >> 32;
  int64_t index = whole % static_cast<int64_t>(period);
  if (index < 0) index += period;
  return chips[static_cast<size_t>(index)];
}

}  // namespace

unsigned sample_flags(uint8_t sample) {
  unsigned i = sample & 0xF, q = sample >> 4;
  bool saturated = i == 0x8 || i == 0x7 || q == 0x8 || q == 0x7;
  return saturated ? FLAG_SAT : 0;
}

ChannelModel::ChannelModel(const ChannelStart& start, const std::vector<uint8_t>& chips)
    : start_(start), chips_(chips) {}

uint64_t ChannelModel::code_phase_at(uint64_t sample) const {
  uint64_t period_units = static_cast<uint64_t>(start_.period) << 32;
  unsigned __int128 advance = static_cast<unsigned __int128>(sample - start_sample()) * (start_.code_rate & 0x7FFFFFFFu);
  return static_cast<uint64_t>((start_.code_phase + advance) % period_units);
}

int64_t ChannelModel::carrier_phase_at(uint64_t sample) const {
  int64_t rate = static_cast<int32_t>(start_.carr_rate);
  uint64_t phase = static_cast<uint64_t>(start_.carr_phase) +
                   static_cast<uint64_t>(static_cast<int64_t>(sample - start_sample()) * rate);
  return static_cast<int64_t>(phase);
}

std::vector<Record> ChannelModel::dumps(const std::vector<uint8_t>& ring, uint64_t end) const {
  static const CarrierTable table;
  std::vector<Record> out;
  const uint64_t period_units = static_cast<uint64_t>(start_.period) << 32;
  const uint32_t code_rate = start_.code_rate & 0x7FFFFFFFu;
  // very early, early, prompt, late and very late in sixteenths of a chip
  const int offsets[5] = {static_cast<int>(std::min(start_.very_early, 24u)),
                          static_cast<int>(std::min(start_.early, 24u)), 0,
                          -static_cast<int>(std::min(start_.early, 24u)),
                          -static_cast<int>(std::min(start_.very_early, 24u))};

  // flag word of every block
  std::vector<unsigned> block_flags(ring.size() / 2048 + 1, 0);
  for (size_t n = 0; n < ring.size(); n++) block_flags[n >> 11] |= sample_flags(ring[n]);

  uint64_t phase = start_.code_phase;
  uint64_t carrier = start_.carr_phase;
  int64_t carr_rate = static_cast<int32_t>(start_.carr_rate);
  uint32_t k_count = 0;
  int32_t acc[10] = {};
  uint64_t first = start_sample();
  for (uint64_t n = start_sample(); n < end && n < ring.size(); n++) {
    if (n > start_sample()) {
      phase += code_rate;
      if (phase >= period_units) {
        phase -= period_units;
        k_count++;
        Record record{};
        unsigned flags = 0;
        for (uint64_t b = first >> 11; b <= (n - 1) >> 11; b++) flags |= block_flags[b];
        record[0] = KG_REC_TYPE_DUMP | (start_.channel << 8) | (start_.band << 14) | (start_.generation << 16) |
                    (flags << 24);
        record[1] = k_count;
        record[2] = static_cast<uint32_t>(n >> 11);
        record[3] = static_cast<uint32_t>(n & 2047);
        for (int w = 0; w < 10; w++) record[4 + w] = static_cast<uint32_t>(acc[w]);
        record[14] = start_.code_rate;
        record[15] = start_.carr_rate;
        out.push_back(record);
        for (int32_t& a : acc) a = 0;
        first = n;
      }
      carrier += static_cast<uint64_t>(carr_rate);
    }

    int i = level(ring[n] & 0xF), q = level(ring[n] >> 4);
    uint32_t low = static_cast<uint32_t>(carrier);
    unsigned entry = static_cast<unsigned>(((static_cast<uint64_t>(low) + (1u << 25)) >> 26) & 63);
    int wiped_i = i * table.c[entry] + q * table.s[entry];
    int wiped_q = q * table.c[entry] - i * table.s[entry];
    for (int t = 0; t < 5; t++) {
      int64_t tap = static_cast<int64_t>(phase) + static_cast<int64_t>(offsets[t]) * (1ll << 28);
      bool negative = tap_chip(chips_, tap, start_.period) != 0;
      acc[2 * t] = static_cast<int32_t>(static_cast<uint32_t>(acc[2 * t]) + static_cast<uint32_t>(negative ? -wiped_i : wiped_i));
      acc[2 * t + 1] =
          static_cast<int32_t>(static_cast<uint32_t>(acc[2 * t + 1]) + static_cast<uint32_t>(negative ? -wiped_q : wiped_q));
    }
  }
  return out;
}

Record ChannelModel::latch(uint64_t epoch_sample, uint32_t epoch_count, bool time_mark, unsigned cn0,
                           unsigned lock, const MonWords& monitor) const {
  Record record{};
  uint64_t code = code_phase_at(epoch_sample);
  int64_t carrier = carrier_phase_at(epoch_sample);
  record[0] = KG_REC_TYPE_MEAS | (start_.channel << 8) | (start_.band << 14) | (start_.generation << 16);
  record[1] = epoch_count;
  record[2] = static_cast<uint32_t>(epoch_sample);
  record[3] = static_cast<uint32_t>((epoch_sample >> 32) & 0xFFFF) | (time_mark ? 1u << 16 : 0);
  record[4] = static_cast<uint32_t>(code);
  record[5] = static_cast<uint32_t>(code >> 32) & 0xFFFF;
  record[6] = static_cast<uint32_t>(static_cast<uint64_t>(carrier));
  record[7] = static_cast<uint32_t>(static_cast<uint64_t>(carrier) >> 32);
  record[8] = start_.carr_rate;
  record[9] = start_.code_rate;
  record[10] = (cn0 & 0xFFFF) | ((lock & 0xFF) << 16);
  uint64_t period_units = static_cast<uint64_t>(start_.period) << 32;
  unsigned __int128 unwrapped = static_cast<unsigned __int128>(epoch_sample - start_sample()) *
                                    (start_.code_rate & 0x7FFFFFFFu) + start_.code_phase;
  record[11] = static_cast<uint32_t>(unwrapped / period_units);
  for (unsigned w = 0; w < 3; w++) record[12 + w] = monitor[w];
  return record;
}

}  // namespace kgm
