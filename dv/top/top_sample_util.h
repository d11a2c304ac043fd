#pragma once
#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "kg_top_util.h"

namespace kgs {

constexpr double kBandRate = 40.92e6;
constexpr uint32_t kBlock = 2048;

// the first value of a key in a truth file, or NaN
inline double truth_number(const std::string& json_path, const char* key) {
  std::vector<uint8_t> bytes = kgt::read_file(json_path);
  std::string text(bytes.begin(), bytes.end());
  size_t at = text.find(std::string("\"") + key + "\"");
  if (at == std::string::npos) return NAN;
  return std::strtod(text.c_str() + text.find(':', at) + 1, nullptr);
}

// float32 I and Q levels written by the generator's analog command
inline std::vector<float> read_analog(const std::string& path) {
  std::vector<uint8_t> bytes = kgt::read_file(path);
  std::vector<float> levels(bytes.size() / sizeof(float));
  if (!levels.empty()) std::memcpy(levels.data(), bytes.data(), levels.size() * sizeof(float));
  return levels;
}

inline uint64_t fe_count(kg::Bench& bench, int band) {
  uint32_t lo = bench.read(KG_FE_BASE(band) + KG_FE_COUNT_LO);
  uint32_t hi = bench.read(KG_FE_BASE(band) + KG_FE_COUNT_HI);
  return (static_cast<uint64_t>(hi & 0xFFFF) << 32) | lo;
}

inline int code_of(unsigned nibble) { return (nibble & 0x8) ? static_cast<int>(nibble) - 16 : static_cast<int>(nibble); }

inline bool saturated(uint8_t sample) {
  int i = code_of(sample & 0xF), q = code_of(sample >> 4);
  return i == -8 || i == 7 || q == -8 || q == 7;
}

inline uint8_t pack(int i, int q) { return static_cast<uint8_t>((i & 0xF) | ((q & 0xF) << 4)); }

// the front end's blanking on a gapless stream: the ring code and the flags of every sample
struct Blanking {
  bool enable = false;
  unsigned threshold = 30;
  unsigned holdoff = 0;
  unsigned hold = 0;

  // returns the flags; a blanked sample has its code replaced by zero, the code of y = 0
  unsigned step(uint8_t& sample) {
    unsigned flags = saturated(sample) ? kgm::FLAG_SAT : 0;
    int li = 2 * code_of(sample & 0xF) + 1, lq = 2 * code_of(sample >> 4) + 1;
    unsigned magnitude = static_cast<unsigned>(std::abs(li) + std::abs(lq));
    bool trigger = enable && magnitude >= threshold;
    bool blanked = trigger || hold != 0;
    if (!enable) hold = 0;
    else if (trigger) hold = holdoff;
    else if (hold) hold--;
    if (blanked) {
      flags |= kgm::FLAG_BLANK;
      sample = 0;
    }
    return flags;
  }
};

// a channel started by a host command at the first sample of a block, with fixed rates
inline void start_channel(kg::Bench& bench, const kgm::ChannelStart& start, unsigned descriptor) {
  const uint32_t corr = KG_CORR_BASE;
  uint32_t timeline = bench.read(KG_FE_BASE(start.band) + KG_FE_TIMELINE) & 0xFF;
  kgt::write_ok(bench, corr + KG_CORR_CMD_CODE_FRAC, static_cast<uint32_t>(start.code_phase), "CMD_CODE_FRAC");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CODE_CHIP, static_cast<uint32_t>(start.code_phase >> 32), "CMD_CODE_CHIP");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CODE_RATE, start.code_rate, "CMD_CODE_RATE");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CARR_PHASE, start.carr_phase, "CMD_CARR_PHASE");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CARR_RATE, start.carr_rate, "CMD_CARR_RATE");
  kgt::write_ok(bench, corr + KG_CORR_CMD_AIDING, 0, "CMD_AIDING");
  kgt::write_ok(bench, corr + KG_CORR_CMD_BLOCK_LO, static_cast<uint32_t>(start.block), "CMD_BLOCK_LO");
  kgt::write_ok(bench, corr + KG_CORR_CMD_BLOCK_HI, static_cast<uint32_t>(start.block >> 32), "CMD_BLOCK_HI");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CONFIG, descriptor | (start.early << 16) | (start.very_early << 24),
                "CMD_CONFIG");
  kgt::write_ok(bench, corr + KG_CORR_CMD_TIMELINE, timeline, "CMD_TIMELINE");
  kgt::write_ok(bench, corr + KG_CORR_CMD, start.channel | (KG_CORR_OP_START << 8), "CMD start");
}

// C/A start values of a satellite of the generator's truth at a block
inline kgm::ChannelStart ca_start(unsigned channel, unsigned band, uint64_t block, double delay, double code_rate,
                                  double doppler, double phase) {
  kgm::ChannelStart start;
  start.channel = channel;
  start.band = band;
  start.block = block;
  double sample = static_cast<double>(block * kBlock);
  double chips = std::fmod((sample - delay) / kBandRate * code_rate, 1023.0);
  if (chips < 0) chips += 1023.0;
  start.code_phase = (static_cast<uint64_t>(chips) << 32) |
                     static_cast<uint64_t>(std::floor((chips - std::floor(chips)) * 4294967296.0));
  start.code_rate = static_cast<uint32_t>(std::llround(code_rate / kBandRate * 4294967296.0));
  start.carr_rate = static_cast<uint32_t>(static_cast<int32_t>(std::llround(doppler / kBandRate * 4294967296.0)));
  double cycles = doppler * sample / kBandRate + phase / (2.0 * M_PI);
  start.carr_phase = static_cast<uint32_t>(std::llround((cycles - std::floor(cycles)) * 4294967296.0));
  return start;
}

inline std::vector<kgm::Record> ring_records(kg::Bench& bench, uint32_t base, unsigned size_log2, uint32_t first,
                                             uint32_t count) {
  std::vector<kgm::Record> records;
  for (uint32_t i = first; i < first + count; i++)
    records.push_back(kgt::read_record(bench, base + 64u * (i & ((1u << size_log2) - 1))));
  return records;
}

// the flags a dump must carry: every block from the block of the previous closing epoch (or
// the start) to the block before the closing epoch's sample
inline unsigned dump_flags(const std::vector<unsigned>& block_flags, uint64_t opening, uint64_t closing) {
  unsigned flags = 0;
  if (closing == 0) return 0;
  for (uint64_t b = opening / kBlock; b <= (closing - 1) / kBlock && b < block_flags.size(); b++) flags |= block_flags[b];
  return flags;
}

inline uint64_t closing_sample(const kgm::Record& dump) { return static_cast<uint64_t>(dump[2]) * kBlock + (dump[3] & 0x7FF); }

}  // namespace kgs
