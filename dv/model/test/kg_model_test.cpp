#include <cmath>
#include <complex>
#include <cstdio>
#include <random>
#include <fstream>
#include <iterator>
#include <set>
#include <string>

#include "kg_model.h"
#include "kg_regs.h"

namespace {

int passed = 0;
int failed = 0;

void expect(bool ok, const char* what, long detail = 0) {
  if (ok) {
    passed++;
    return;
  }
  failed++;
  std::printf("FAIL: %s (%ld)\n", what, detail);
}

void gold_codes(const char* generator_chips) {
  std::ifstream file(generator_chips);
  for (unsigned prn = 1; prn <= 32; prn++) {
    std::vector<uint8_t> chips = kgm::code_chips(kgm::CodeDescriptor::ca(prn), {});
    expect(chips.size() == 1023, "C/A period", static_cast<long>(chips.size()));
    std::set<long> side;
    long zero = 0;
    for (unsigned lag = 0; lag < 1023; lag++) {
      long sum = 0;
      for (unsigned n = 0; n < 1023; n++) sum += (chips[n] ^ chips[(n + lag) % 1023]) ? -1 : 1;
      if (lag == 0) zero = sum;
      else side.insert(sum);
    }
    bool gold = zero == 1023;
    for (long value : side) gold = gold && (value == -1 || value == 63 || value == -65);
    expect(gold, "Gold autocorrelation of the C/A descriptor", prn);

    std::string line;
    std::getline(file, line);
    std::string ours;
    for (uint8_t chip : chips) ours.push_back(static_cast<char>('0' + chip));
    expect(line == ours, "descriptor chips equal the generator's G1/G2 chips", prn);
  }
}

void acquisition_samples() {
  kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(7);
  std::vector<uint8_t> chips = kgm::code_chips(desc, {});
  std::vector<uint8_t> samples = kgm::acq_code_samples(desc, {}, 4096, 0, 8192);
  bool ok = true;
  for (unsigned k = 0; k < 8192; k++) ok = ok && samples[k] == chips[(static_cast<uint64_t>(k % 4096) * 1023) / 4096];
  expect(ok, "sample k of a period has chip floor(k L / N)");

  // a whole-chip start of 100 shifts the sequence by 100 chips
  std::vector<uint8_t> shifted = kgm::acq_code_samples(desc, {}, 16384, 100ull << 32, 16384);
  ok = true;
  for (unsigned k = 0; k < 16384; k++)
    ok = ok && shifted[k] == chips[(100 + (static_cast<uint64_t>(k) * 1023) / 16384) % 1023];
  expect(ok, "whole-chip start phase");

  // BOC inverts the second half of every chip, an overlay of 10 inverts period 1
  desc.word[0] |= 2;
  desc.word[6] = (2u << 20) | 2u;
  std::vector<uint8_t> boc = kgm::acq_code_samples(desc, {}, 16384, 0, 32768);
  ok = true;
  for (unsigned k = 0; k < 32768; k++) {
    uint64_t position = static_cast<uint64_t>(k) * 1023;
    uint64_t whole = position / 16384;
    bool second_half = (position % 16384) * 2 >= 16384;
    unsigned period = static_cast<unsigned>(whole / 1023);
    unsigned value = chips[whole % 1023] ^ (second_half ? 1 : 0) ^ (period == 1 ? 1 : 0);
    ok = ok && boc[k] == value;
  }
  expect(ok, "BOC and overlay");

  // a code memory descriptor reads chips from its first chip on
  kgm::CodeDescriptor memory;
  memory.word[0] = 1 | (40u << 16);
  memory.word[5] = 16380;
  std::vector<uint32_t> words(512, 0);
  words[511] = 0x50000000u;
  words[0] = 0x3u;
  std::vector<uint8_t> from_memory = kgm::code_chips(memory, words);
  expect(from_memory[0] == 1 && from_memory[1] == 0 && from_memory[2] == 1 && from_memory[3] == 0 &&
             from_memory[4] == 1 && from_memory[5] == 1 && from_memory[6] == 0,
         "code memory chips wrap at 16,384");
}

void host_rules() {
  kgm::HostModel host(kgm::Build::large());
  expect(host.read(KG_ID).data == KG_ID_VALUE, "ID");
  expect(host.read(KG_BUILD).data == 0x00E44002u, "BUILD word of the large build", host.read(KG_BUILD).data);
  expect(kgm::HostModel::refused_early(0x9000, false, 0xF, false), "window 9 refused");
  expect(kgm::HostModel::refused_early(0x5002, false, 0xF, false), "unaligned refused");
  expect(kgm::HostModel::refused_early(0x5000, true, 0x7, false), "partial refused");
  expect(kgm::HostModel::refused_early(0x5000, false, 0xF, true), "unit window during soft reset refused");
  expect(!kgm::HostModel::refused_early(0x0000, false, 0xF, true), "host window during soft reset served");
  expect(host.write(KG_RING_BASE(1) + KG_RING_SIZE, 17, 0xF).resp == kgm::SLVERR, "SIZE 17 refused");
  host.write(KG_RING_BASE(1) + KG_RING_SIZE, 2, 0xF);
  host.write(KG_RING_BASE(1) + KG_RING_CTRL, 1, 0xF);
  for (int i = 0; i < 4; i++) host.record_visible(1);
  expect(host.read(KG_RING_BASE(1) + KG_RING_STATUS).data == KG_RING_STATUS_FULL, "ring full at 2^SIZE");
  host.record_error(1, kgm::DECERR);
  expect(host.read(KG_RING_BASE(1) + KG_RING_STATUS).data == (KG_RING_STATUS_STOPPED | KG_RING_STATUS_FULL | (3u << 2)),
         "stopped with DECERR");
  expect(host.read(KG_RING_BASE(1) + KG_RING_DROPS).data == 1, "error record counted as a drop");
  expect(host.read(KG_RING_BASE(1) + KG_RING_DROPS).data == 0, "DROPS clears on read");
  expect((host.irq_status & (KG_IRQ_DUMP_RING_ERR | KG_IRQ_DUMP_DROP)) == (KG_IRQ_DUMP_RING_ERR | KG_IRQ_DUMP_DROP),
         "dump ring error and drop events");
}

void job_rules() {
  kgm::Build large = kgm::Build::large();
  kgm::Build small = kgm::Build::small();
  kgm::Job good = kgm::Job::make(1, 0, 0, 0, 3, 4, 77, 260, 0);
  expect(kgm::job_check(good, large) < 0 && kgm::job_check(good, small) < 0, "target job is valid");
  kgm::Job band1 = kgm::Job::make(1, 1, 0, 0, 3, 4, 77, 260, 0);
  expect(kgm::job_check(band1, large) < 0 && kgm::job_check(band1, small) == KG_RES_BAD_JOB, "band 1");
  kgm::Job fast = kgm::Job::make(1, 0, 1, 0, 3, 5, 7, 260, 0);
  expect(kgm::job_check(fast, large) == KG_RES_BAD_JOB, "five milliseconds at 16,384");
  kgm::Job load = kgm::Job::make(1, 0, 0, KG_JOB_SRC_LOAD, 3, 1, 7, 260, 0);
  load.word[4] = 0x1000;
  load.word[5] = 4097;
  expect(kgm::job_check(load, large) == KG_RES_BAD_JOB, "load above 4,096 words");
  load.word[5] = 4096;
  expect(kgm::job_check(load, large) < 0, "load of 4,096 words");
  load.word[4] = 0x1020;
  expect(kgm::job_check(load, large) == KG_RES_BAD_JOB, "load not 64-byte aligned");

  kgm::Job job = kgm::Job::make(0xA5, 1, 1, KG_JOB_SRC_REUSE, 0x2A, 1, 1, 1, 0);
  job.word[0] |= (17u << 24) | (1u << 31);
  kgm::Record record = kgm::early_result(job, KG_RES_REJECT_REUSE);
  expect(record[0] == (1u | (0xA5u << 8) | (1u << 16)), "early result word 0", record[0]);
  expect(record[1] == (0x2Au | (1u << 6) | (1u << 8) | (1u << 9) | (17u << 16)), "early result word 1", record[1]);
}

// double-precision transform, independent of the engine's structure
void reference_fft(std::vector<std::complex<double>>& x, bool inverse) {
  size_t n = x.size();
  for (size_t i = 1, j = 0; i < n; i++) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(x[i], x[j]);
  }
  for (size_t len = 2; len <= n; len <<= 1) {
    double angle = 2 * M_PI / static_cast<double>(len) * (inverse ? 1 : -1);
    for (size_t i = 0; i < n; i += len)
      for (size_t j = 0; j < len / 2; j++) {
        std::complex<double> w = std::polar(1.0, angle * static_cast<double>(j));
        std::complex<double> u = x[i + j], v = x[i + j + len / 2] * w;
        x[i + j] = u + v;
        x[i + j + len / 2] = u - v;
      }
  }
}

void fft_accuracy() {
  std::mt19937 random(7);
  std::uniform_int_distribution<int> value(-(1 << 20), (1 << 20) - 1);
  for (unsigned size : {4096u, 16384u}) {
    for (bool inverse : {false, true}) {
      std::vector<kgm::Complex> input(size);
      std::vector<std::complex<double>> reference(size);
      for (unsigned i = 0; i < size; i++) {
        input[i] = {value(random), value(random)};
        reference[i] = {static_cast<double>(input[i].re), static_cast<double>(input[i].im)};
      }
      unsigned exponent = 0;
      std::vector<kgm::Complex> output = kgm::fft_engine(input, inverse, 0x3FFF, exponent);
      reference_fft(reference, inverse);
      double signal = 0, noise = 0;
      for (unsigned i = 0; i < size; i++) {
        std::complex<double> seen(std::ldexp(static_cast<double>(output[i].re), static_cast<int>(exponent)),
                                  std::ldexp(static_cast<double>(output[i].im), static_cast<int>(exponent)));
        signal += std::norm(reference[i]);
        noise += std::norm(seen - reference[i]);
      }
      double sqnr = 10 * std::log10(signal / noise);
      std::printf("fft model %u points %s: exponent %u, SQNR %.1f dB\n", size, inverse ? "inverse" : "forward", exponent,
                  sqnr);
      expect(exponent == (size == 4096 ? 12u : 14u), "exponent counts halving stages", exponent);
      expect(sqnr >= 60.0, "fft model SQNR against double precision", static_cast<long>(sqnr));
    }
  }
}

// the search on a generated snapshot finds the generator's delay and Doppler bin
void search_on_snapshot(const char* path, unsigned delay, unsigned bin) {
  std::ifstream file(path, std::ios::binary);
  std::vector<uint8_t> snapshot((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  expect(snapshot.size() >= 8192, "snapshot file read", static_cast<long>(snapshot.size()));
  kgm::Job job = kgm::Job::make(0x21, 0, 0, KG_JOB_SRC_LOAD, 5, 2, 3, 500, 0);
  kgm::AcqSettings settings;
  settings.sched_code = settings.sched_fwd = settings.sched_inv = 0x3;
  kgm::Record record = kgm::search_result(job, kgm::CodeDescriptor::ca(3), {}, snapshot, settings);
  std::printf("search model: words 0-8 %08x %08x %08x %08x %08x %08x %08x %08x %08x, 14 %08x\n", record[0], record[1],
              record[2], record[3], record[4], record[5], record[6], record[7], record[8], record[14]);
  expect((record[2] & 0xFFFF) == delay, "search model code phase", record[2] & 0xFFFF);
  expect((record[1] >> 24) == bin, "search model bin", record[1] >> 24);
  expect(record[0] & (1u << 19), "search model detects", record[0]);
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::printf("model: 0 passed, 1 failed\n");
    return 1;
  }
  gold_codes(argv[1]);
  acquisition_samples();
  host_rules();
  job_rules();
  fft_accuracy();
  if (argc >= 3) search_on_snapshot(argv[2], 1000, 2);
  std::printf("model: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
