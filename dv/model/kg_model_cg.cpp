#include "kg_model.h"

namespace kgm {

namespace {

// one Fibonacci register of the descriptor, reloaded after its short cycle
struct Lfsr {
  unsigned length = 1;
  uint32_t taps = 0;
  uint32_t init = 0;
  uint32_t mask = 0;
  unsigned short_cycle = 0;
  uint32_t state = 0;
  unsigned steps = 0;

  uint32_t valid_bits() const { return length >= 32 ? 0xFFFFFFFFu : (1u << length) - 1; }
  void reload() {
    state = init & valid_bits();
    steps = 0;
  }
  unsigned output() const { return __builtin_parity(state & mask & valid_bits()); }
  void step() {
    unsigned feedback = __builtin_parity(state & taps & valid_bits());
    state = ((state << 1) | feedback) & valid_bits();
    steps++;
    if (short_cycle && steps == short_cycle) reload();
  }
};

}  // namespace

unsigned CodeDescriptor::period() const {
  unsigned length = word[0] >> 16;
  if (length == 0) return 1;
  return length > 10230 ? 10230 : length;
}

CodeDescriptor CodeDescriptor::ca(unsigned prn) {
  static const unsigned select[33][2] = {
      {0, 0},  {2, 6}, {3, 7}, {4, 8}, {5, 9}, {1, 9}, {2, 10}, {1, 8}, {2, 9}, {3, 10}, {2, 3},
      {3, 4},  {5, 6}, {6, 7}, {7, 8}, {8, 9}, {9, 10}, {1, 4}, {2, 5}, {3, 6}, {4, 7},  {5, 8},
      {6, 9},  {1, 3}, {4, 6}, {5, 7}, {6, 8}, {7, 9}, {8, 10}, {1, 6}, {2, 7}, {3, 8}, {4, 9}};
  CodeDescriptor desc;
  desc.word[0] = (9u << 4) | (9u << 8) | (1023u << 16);
  desc.word[1] = (1u << 2) | (1u << 9);
  desc.word[2] = (1u << 1) | (1u << 2) | (1u << 5) | (1u << 7) | (1u << 8) | (1u << 9);
  desc.word[3] = 0x3FFu | (0x3FFu << 16);
  desc.word[4] = (1u << 9) | (((1u << (select[prn][0] - 1)) | (1u << (select[prn][1] - 1))) << 16);
  return desc;
}

std::vector<uint8_t> code_chips(const CodeDescriptor& desc, const std::vector<uint32_t>& code_memory) {
  unsigned period = desc.period();
  std::vector<uint8_t> chips(period);
  if (desc.kind() == 1) {
    unsigned first = desc.word[5] & 0x3FFF;
    for (unsigned n = 0; n < period; n++) {
      unsigned chip = (first + n) % 16384;
      uint32_t word = chip / 32 < code_memory.size() ? code_memory[chip / 32] : 0;
      chips[n] = (word >> (chip % 32)) & 1;
    }
    return chips;
  }
  Lfsr g1, g2;
  g1.length = desc.g1_length();
  g1.taps = desc.word[1] & 0xFFFF;
  g1.short_cycle = desc.word[1] >> 16;
  g1.init = desc.word[3] & 0xFFFF;
  g1.mask = desc.word[4] & 0xFFFF;
  g2.length = desc.g2_length();
  g2.taps = desc.word[2] & 0xFFFF;
  g2.short_cycle = desc.word[2] >> 16;
  g2.init = desc.word[3] >> 16;
  g2.mask = desc.word[4] >> 16;
  g1.reload();
  g2.reload();
  for (unsigned n = 0; n < period; n++) {
    chips[n] = static_cast<uint8_t>(g1.output() ^ g2.output());
    g1.step();
    g2.step();
  }
  return chips;
}

std::vector<uint8_t> acq_code_samples(const CodeDescriptor& desc, const std::vector<uint32_t>& code_memory,
                                      unsigned samples_per_ms, uint64_t phase, size_t count) {
  std::vector<uint8_t> chips = code_chips(desc, code_memory);
  uint64_t period = desc.period();
  uint64_t whole = (phase >> 32) & 0xFFFF;
  if (whole >= period) whole = 0;
  // position in chips with 32 fraction bits, advanced exactly by L/N per sample
  unsigned __int128 start = (static_cast<unsigned __int128>(whole) << 32) | (phase & 0xFFFFFFFFu);
  std::vector<uint8_t> samples(count);
  for (size_t k = 0; k < count; k++) {
    // X(k) = start + k L / N, kept as a numerator over N to stay exact
    unsigned __int128 numerator = start * samples_per_ms + (static_cast<unsigned __int128>(k) * period << 32);
    unsigned __int128 scaled = numerator / samples_per_ms;
    uint64_t chip_position = static_cast<uint64_t>(scaled >> 32);
    uint64_t fraction = static_cast<uint64_t>(scaled & 0xFFFFFFFFu);
    uint64_t p = chip_position / period;
    uint64_t chip = chip_position - p * period;
    bool second_half = fraction >= 0x80000000ull;
    unsigned length = desc.overlay_length();
    unsigned overlay = length ? ((desc.word[6] & 0xFFFFFu) >> (p % length)) & 1 : 0;
    unsigned value = chips[chip] ^ overlay ^ (desc.boc() && second_half ? 1u : 0u);
    samples[k] = static_cast<uint8_t>(value & 1);
  }
  return samples;
}

}  // namespace kgm
