#pragma once
#include <cmath>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "kg_top_util.h"

namespace kgtrack {

constexpr double kBandRate = 40.92e6;
constexpr double kTwo32 = 4294967296.0;
constexpr double kRatePerHz = kTwo32 / kBandRate;
constexpr double kL1Hz = 1575.42e6;
constexpr double kL5Hz = 1176.45e6;

// one satellite of a generator band file, from its truth
struct Satellite {
  unsigned prn = 0;
  double cn0 = 0, doppler = 0, delay = 0, code_rate = 0, phase = 0;

  double chips_at(double n) const {
    double chips = std::fmod((n - delay) / kBandRate * code_rate, 1023.0);
    return chips < 0 ? chips + 1023.0 : chips;
  }
  double cycles_at(double n) const { return doppler * n / kBandRate + phase / (2.0 * M_PI); }
};

// the first value of a key after a position in the truth file, or NaN
inline double json_number(const std::string& text, const char* key, size_t from = 0) {
  size_t at = text.find(std::string("\"") + key + "\"", from);
  if (at == std::string::npos) return NAN;
  return std::strtod(text.c_str() + text.find(':', at) + 1, nullptr);
}

// every satellite of a band file's JSON truth, in file order
inline std::vector<Satellite> read_truth(const std::string& json_path) {
  std::vector<uint8_t> bytes = kgt::read_file(json_path);
  std::string text(bytes.begin(), bytes.end());
  std::vector<Satellite> sats;
  size_t at = text.find("\"satellites\"");
  while (at != std::string::npos) {
    at = text.find("\"prn\"", at + 1);
    if (at == std::string::npos) break;
    Satellite sat;
    sat.prn = static_cast<unsigned>(json_number(text, "prn", at));
    sat.cn0 = json_number(text, "cn0_dbhz", at);
    sat.doppler = json_number(text, "doppler_hz", at);
    sat.delay = json_number(text, "delay_samples", at);
    sat.code_rate = json_number(text, "code_rate_chips_per_s", at);
    sat.phase = json_number(text, "carrier_phase_rad", at);
    if (std::isnan(sat.cn0) || std::isnan(sat.doppler) || std::isnan(sat.delay) || std::isnan(sat.code_rate) ||
        std::isnan(sat.phase))
      return {};
    sats.push_back(sat);
  }
  return sats;
}

inline uint32_t rate_word(double per_second) {
  return static_cast<uint32_t>(static_cast<int32_t>(std::llround(per_second / kBandRate * kTwo32)));
}

// code phase word (whole chips [47:32]) of a phase in chips
inline uint64_t phase_word(double chips) {
  double whole = std::floor(chips);
  return (static_cast<uint64_t>(whole) << 32) | static_cast<uint64_t>(std::floor((chips - whole) * kTwo32));
}

// a start from the truth of a satellite at the first sample of its block
inline kgm::ChannelStart start_from_truth(const Satellite& sat, unsigned channel, uint64_t block) {
  kgm::ChannelStart start;
  start.channel = channel;
  start.block = block;
  double first = static_cast<double>(block << 11);
  start.code_phase = phase_word(sat.chips_at(first));
  start.code_rate = rate_word(sat.code_rate);
  start.carr_rate = rate_word(sat.doppler);
  double cycles = sat.cycles_at(first);
  start.carr_phase = static_cast<uint32_t>(std::llround((cycles - std::floor(cycles)) * kTwo32));
  return start;
}

// the command staging registers and CMD; returns the response of the CMD write
inline uint8_t host_command(kg::Bench& bench, const kgm::ChannelStart& start, unsigned operation, unsigned descriptor,
                            uint32_t aiding, uint32_t timeline, unsigned overlay_phase = 0) {
  const uint32_t corr = KG_CORR_BASE;
  kgt::write_ok(bench, corr + KG_CORR_CMD_CODE_FRAC, static_cast<uint32_t>(start.code_phase), "CMD_CODE_FRAC");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CODE_CHIP, static_cast<uint32_t>(start.code_phase >> 32), "CMD_CODE_CHIP");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CODE_RATE, start.code_rate, "CMD_CODE_RATE");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CARR_PHASE, start.carr_phase, "CMD_CARR_PHASE");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CARR_RATE, start.carr_rate, "CMD_CARR_RATE");
  kgt::write_ok(bench, corr + KG_CORR_CMD_AIDING, aiding, "CMD_AIDING");
  kgt::write_ok(bench, corr + KG_CORR_CMD_BLOCK_LO, static_cast<uint32_t>(start.block), "CMD_BLOCK_LO");
  kgt::write_ok(bench, corr + KG_CORR_CMD_BLOCK_HI, static_cast<uint32_t>(start.block >> 32), "CMD_BLOCK_HI");
  kgt::write_ok(bench, corr + KG_CORR_CMD_CONFIG,
                KG_CORR_CMD_CONFIG_VALUE(descriptor, start.band, overlay_phase, start.early, start.very_early),
                "CMD_CONFIG");
  kgt::write_ok(bench, corr + KG_CORR_CMD_TIMELINE, timeline, "CMD_TIMELINE");
  return bench.write(corr + KG_CORR_CMD, start.channel | (operation << 8));
}

// DC removal off and the requantizer frozen at its reset scale, so the ring holds the port's codes
inline void raw_ring_codes(kg::Bench& bench, unsigned band) {
  kgt::write_ok(bench, KG_FE_BASE(band) + KG_FE_DC_CTRL, 0, "DC_CTRL");
  kgt::write_ok(bench, KG_IC_BASE(band) + KG_IC_REQ_CTRL, KG_IC_REQ_CTRL_FREEZE | KG_IC_REQ_CTRL_SHIFT(8), "REQ_CTRL");
  kgt::write_ok(bench, KG_IC_BASE(band) + KG_IC_REQ_SCALE, 32, "REQ_SCALE");
}

// noise bandwidth of the sampled third-order loop with its poles at -w0, when the update made
// from dump k sets the rate of dump k + 2 and each dump sees the mean phase of its millisecond
inline double sampled_bandwidth(double w0, double dump_time = 1e-3) {
  const int steps = 20000;
  std::vector<double> rate(steps + 3, 0.0);
  double phase = 0, c1 = 0, c2 = 0, sum = 0;
  for (int k = 0; k < steps; k++) {
    double replica = phase + 0.5 * dump_time * rate[k];
    phase += dump_time * rate[k];
    double error = (k == 0 ? 1.0 : 0.0) - replica;
    c2 += w0 * w0 * w0 * dump_time * dump_time * error;
    c1 += c2 + 3.0 * w0 * w0 * dump_time * error;
    rate[k + 2] = c1 + 3.0 * w0 * error;
    sum += replica * replica;
  }
  return sum / (2.0 * dump_time);
}

// mantissa and shift of a coefficient register for a gain in rate words per cycle
inline uint32_t coefficient(double gain) {
  int shift = 0;
  while (gain * std::ldexp(1.0, shift + 1) < 65535.0 && shift < 31) shift++;
  return KG_TRK_COEF(static_cast<uint32_t>(std::llround(gain * std::ldexp(1.0, shift))), shift);
}

struct LoopWords {
  double w0 = 0;
  uint32_t k1 = 0, k2 = 0, k3 = 0, kd1 = 0;
};

// a PLL of the given noise bandwidth with its three poles at -w0 and a first-order DLL, 1 ms dumps
inline LoopWords loop_words(double pll_hz, double dll_hz) {
  const double dump_time = 1e-3;
  LoopWords words;
  double w0 = pll_hz * 32.0 / 33.0;
  for (int i = 0; i < 4; i++) w0 *= pll_hz / sampled_bandwidth(w0);
  words.w0 = w0;
  words.k1 = coefficient(3.0 * w0 * kRatePerHz);
  words.k2 = coefficient(3.0 * w0 * w0 * dump_time * kRatePerHz);
  words.k3 = coefficient(w0 * w0 * w0 * dump_time * dump_time * kRatePerHz);
  words.kd1 = coefficient(4.0 * dll_hz * kRatePerHz);
  return words;
}

// closes the loops: Costas PLL and DLL, no FLL terms, PLL mode after the first dump
inline void setup_loops(kg::Bench& bench, const LoopWords& words) {
  kgt::write_ok(bench, KG_TRK_BASE + KG_TRK_CTRL, 0, "TRK CTRL");
  kgt::write_ok(bench, KG_TRK_BASE + KG_TRK_MODE, (500u << 16) | 1u, "TRK MODE");
  kgt::write_ok(bench, KG_TRK_BASE + KG_TRK_K1, words.k1, "K1");
  kgt::write_ok(bench, KG_TRK_BASE + KG_TRK_K2, words.k2, "K2");
  kgt::write_ok(bench, KG_TRK_BASE + KG_TRK_K3, words.k3, "K3");
  kgt::write_ok(bench, KG_TRK_BASE + KG_TRK_KD1, words.kd1, "KD1");
}

// the records of a ring, oldest first, up to its size
inline std::vector<kgm::Record> ring_records(kg::Bench& bench, uint32_t base, unsigned size_log2, uint32_t count) {
  std::vector<kgm::Record> records;
  uint32_t first = count > (1u << size_log2) ? count - (1u << size_log2) : 0;
  for (uint32_t i = first; i < count; i++)
    records.push_back(kgt::read_record(bench, base + 64u * (i & ((1u << size_log2) - 1))));
  return records;
}

// Every time mark makes a time record in the measurement ring. The time records are taken out
// of a ring's records and checked as the marks' records: kind mark, MARKS counting up from 1
// and timestamps in the order of the marks. The number of marks is left to the caller.
inline std::vector<kgm::Record> take_mark_records(kg::Bench& bench, std::vector<kgm::Record>& records) {
  std::vector<kgm::Record> marks, rest;
  for (const kgm::Record& record : records)
    ((record[0] & 0xF) == KG_REC_TYPE_TIME ? marks : rest).push_back(record);
  records.swap(rest);
  uint64_t last = 0;
  for (size_t i = 0; i < marks.size(); i++) {
    uint64_t stamp = marks[i][2] | (static_cast<uint64_t>(marks[i][3] & 0xFFFF) << 32);
    bench.checks.expect(KG_TIME_KIND(marks[i][0]) == KG_TIME_KIND_MARK && marks[i][1] == i + 1 && (i == 0 || stamp > last),
                        "time record %zu of the marks: word 0 0x%08x, MARKS %u, timestamp %llu after %llu", i, marks[i][0],
                        marks[i][1], static_cast<unsigned long long>(stamp), static_cast<unsigned long long>(last));
    last = stamp;
  }
  return marks;
}

inline uint32_t ring_index(kg::Bench& bench, unsigned ring) {
  return bench.read(KG_RING_BASE(ring) + KG_RING_WR_INDEX);
}

inline unsigned record_channel(const kgm::Record& record) { return (record[0] >> 8) & 0x3F; }
inline unsigned record_generation(const kgm::Record& record) { return (record[0] >> 16) & 0xFF; }
inline unsigned record_status(const kgm::Record& record) { return (record[0] >> 24) & 7; }
inline uint64_t record_epoch_index(const kgm::Record& record) {
  return record[2] | (static_cast<uint64_t>(record[3] & 0xFFFF) << 32);
}
inline double record_chips(const kgm::Record& record) { return (record[5] & 0xFFFF) + record[4] / kTwo32; }

// a capture job on band 0 at 4,096 samples per millisecond, four non-coherent milliseconds,
// nine bins of 500 Hz about the centre, the dwell and a handoff to the channel
inline kgm::Job capture_job(unsigned tag, unsigned descriptor, int32_t centre_hz, unsigned channel, bool check_gen,
                            unsigned generation) {
  kgm::Job job = kgm::Job::make(tag, 0, 0, KG_JOB_SRC_CAPTURE, descriptor, 4, 9, 500, centre_hz);
  job.word[0] |= (1u << 22) | (channel << 24) | (1u << 31);
  job.word[1] = (job.word[1] & 0x00FFFFFFu) | (0x60u << 24);
  job.word[6] = (generation & 0xFF) | (check_gen ? 1u << 8 : 0);
  return job;
}

// handoff rates of a coarse Doppler D (result word 3) with the reset CODE_RATE(0) and CODE_AID(0)
inline uint32_t handoff_code_rate(int32_t doppler) {
  return static_cast<uint32_t>(107374182ll + ((static_cast<int64_t>(doppler) * 4467 + (1ll << 23)) >> 24));
}
inline uint32_t handoff_carr_rate(int32_t doppler) {
  return static_cast<uint32_t>((static_cast<int64_t>(doppler) * 6878665 + (1ll << 23)) >> 24);
}

inline double rate_hz(uint32_t word) { return static_cast<int32_t>(word) / kRatePerHz; }

}  // namespace kgtrack
