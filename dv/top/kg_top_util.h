#pragma once
#include <cstdio>
#include <string>
#include <vector>

#include "kg_bench.h"
#include "kg_model.h"

namespace kgt {

inline kgm::Build build() { return kg::kBands == 2 ? kgm::Build::large() : kgm::Build::small(); }

inline void expect_read(kg::Bench& bench, uint32_t addr, uint32_t expected, const char* what) {
  uint8_t resp = 0;
  uint32_t seen = bench.read(addr, &resp);
  bench.checks.expect(resp == kg::RESP_OKAY && seen == expected, "%s at 0x%04x: expected 0x%08x OKAY, seen 0x%08x resp %u",
                      what, addr, expected, seen, resp);
}

inline void expect_resp(kg::Bench& bench, bool write, uint32_t addr, uint8_t expected, const char* what,
                        uint8_t strb = 0xF) {
  uint8_t resp = write ? bench.write(addr, 0, strb) : 0;
  if (!write) bench.read(addr, &resp);
  bench.checks.expect(resp == expected, "%s %s at 0x%04x: expected resp %u, seen %u", what, write ? "write" : "read",
                      addr, expected, resp);
}

inline void write_ok(kg::Bench& bench, uint32_t addr, uint32_t data, const char* what) {
  uint8_t resp = bench.write(addr, data);
  bench.checks.expect(resp == kg::RESP_OKAY, "%s write at 0x%04x answered %u", what, addr, resp);
}

// every register with a reset value in the specification; the requantizer scale and the
// correlator's block counts follow the samples, so they are skipped while samples flow
inline void check_reset_values(kg::Bench& bench, const char* when, bool samples_flowing = false) {
  for (const kgm::RegisterReset& reg : kgm::reset_values(build())) {
    if (samples_flowing && (reg.addr & 0xF3FF) == KG_IC_BASE(0) + KG_IC_REQ_SCALE) continue;
    if (samples_flowing && (reg.addr & ~0x4u) == KG_CORR_BASE + KG_CORR_BAND_BLOCK(0)) continue;
    uint8_t resp = 0;
    uint32_t seen = bench.read(reg.addr, &resp);
    bench.checks.expect(resp == kg::RESP_OKAY && seen == reg.value, "%s: %s at 0x%04x expected 0x%08x, seen 0x%08x resp %u",
                        when, reg.name, reg.addr, reg.value, seen, resp);
  }
}

inline void setup_ring(kg::Bench& bench, unsigned ring, uint32_t base, unsigned size_log2, bool enable) {
  write_ok(bench, KG_RING_BASE(ring) + KG_RING_ADDR, base, "ring BASE");
  write_ok(bench, KG_RING_BASE(ring) + KG_RING_SIZE, size_log2, "ring SIZE");
  write_ok(bench, KG_RING_BASE(ring) + KG_RING_CTRL, enable ? KG_RING_CTRL_ENABLE : 0, "ring CTRL");
}

inline kgm::Record read_record(kg::Bench& bench, uint64_t addr) {
  kgm::Record record{};
  for (unsigned w = 0; w < 16; w++) record[w] = bench.mem.peek32(addr + 4 * w);
  return record;
}

// writes the staging words and pushes; returns the push response
inline uint8_t push_job(kg::Bench& bench, const kgm::Job& job) {
  for (unsigned w = 0; w < 8; w++) write_ok(bench, KG_ACQ_BASE + KG_ACQ_JOB(w), job.word[w], "job staging");
  return bench.write(KG_ACQ_BASE + KG_ACQ_JOB_PUSH, 1);
}

inline void write_descriptor(kg::Bench& bench, unsigned index, const kgm::CodeDescriptor& desc) {
  for (unsigned w = 0; w < 8; w++) write_ok(bench, KG_CG_BASE + KG_CG_DESC_WORD(index, w), desc.word[w], "descriptor");
}

// compare one record with the model's, word by word under a mask
inline void expect_record(kg::Bench& bench, const kgm::Record& seen, const kgm::Record& expected, uint16_t mask,
                          const char* what) {
  for (unsigned w = 0; w < 16; w++) {
    if (!((mask >> w) & 1)) continue;
    bench.checks.expect(seen[w] == expected[w], "%s word %u: expected 0x%08x, seen 0x%08x", what, w, expected[w],
                        seen[w]);
  }
}

// words 12 to 15 of a measurement record: the monitor state of the model, and word 15 zero
inline bool expect_monitor_words(kg::Bench& bench, const kgm::Record& seen, const kgm::MonWords& expected,
                                 const char* what) {
  bool equal = seen[12] == expected[0] && seen[13] == expected[1] && seen[14] == expected[2] && seen[15] == 0;
  bench.checks.expect(equal, "%s words 12 to 15: expected %08x %08x %08x 00000000, seen %08x %08x %08x %08x", what,
                      expected[0], expected[1], expected[2], seen[12], seen[13], seen[14], seen[15]);
  return equal;
}

// writes of the memory model into one ring's entries
inline std::vector<const kg::WriteRecord*> ring_writes(kg::Bench& bench, uint32_t base, unsigned size_log2) {
  std::vector<const kg::WriteRecord*> found;
  uint64_t end = static_cast<uint64_t>(base) + (64ull << size_log2);
  for (const kg::WriteRecord& write : bench.mem.writes)
    if (write.addr >= base && write.addr < end) found.push_back(&write);
  return found;
}

inline std::vector<uint8_t> read_file(const std::string& path) {
  std::vector<uint8_t> bytes;
  FILE* file = std::fopen(path.c_str(), "rb");
  if (!file) return bytes;
  int c;
  while ((c = std::fgetc(file)) != EOF) bytes.push_back(static_cast<uint8_t>(c));
  std::fclose(file);
  return bytes;
}

// a command-line value such as --snapshot PATH
inline std::string option(const char* name) {
  const std::vector<std::string>& args = kg::command_line();
  for (size_t i = 0; i + 1 < args.size(); i++)
    if (args[i] == name) return args[i + 1];
  return std::string();
}

}  // namespace kgt
