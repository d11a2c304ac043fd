#include <cmath>
#include <complex>
#include <cstdio>
#include <random>
#include <fstream>
#include <iterator>
#include <set>
#include <sstream>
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

  // a soft reset ends every queued job, flushed or not, with status 7 in queue order
  kgm::JobQueueModel queue;
  for (unsigned tag = 0; tag < 5; tag++) queue.push(kgm::Job::make(tag, 0, 0, 0, 3, 1, 1, 100, 0));
  queue.flush();
  queue.push(kgm::Job::make(9, 0, 0, 0, 3, 1, 1, 100, 0));
  std::vector<kgm::Job> aborted = queue.soft_reset();
  bool order = aborted.size() == 6;
  for (size_t i = 0; order && i < aborted.size(); i++) order = aborted[i].tag() == (i < 5 ? i : 9u);
  expect(order && queue.queue.empty() && queue.jobs_in == 0, "soft reset takes every queued job in order",
         static_cast<long>(aborted.size()));
  record = kgm::soft_reset_result(job);
  expect(record[0] == (1u | (0xA5u << 8) | (7u << 16)), "soft reset result word 0", record[0]);
  bool zeros = true;
  for (unsigned w = 2; w < 16; w++) zeros = zeros && record[w] == 0;
  expect(zeros, "soft reset result words 2 to 15 zero");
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


// at the 16,384 rate the engine takes {schedule[11:0], 11}: SCHED_CODE 0x7F halves nine stages
void search_schedule() {
  kgm::Job job = kgm::Job::make(1, 0, 1, KG_JOB_SRC_LOAD, 3, 1, 1, 500, 0);
  std::vector<uint8_t> snapshot(16384, 0x11);
  kgm::AcqSettings settings;
  settings.sched_code = 0x7F;
  kgm::Record record = kgm::search_result(job, kgm::CodeDescriptor::ca(3), {}, snapshot, settings);
  expect(((record[14] >> 24) & 0x3F) == 9, "code transform exponent at the 16,384 rate", (record[14] >> 24) & 0x3F);
  job = kgm::Job::make(1, 0, 0, KG_JOB_SRC_LOAD, 3, 1, 1, 500, 0);
  record = kgm::search_result(job, kgm::CodeDescriptor::ca(3), {}, snapshot, settings);
  expect(((record[14] >> 24) & 0x3F) == 7, "code transform exponent at the 4,096 rate", (record[14] >> 24) & 0x3F);
}

// whitespace-separated integers of every line of a vector file
std::vector<std::vector<long long>> read_lines(const std::string& path) {
  std::vector<std::vector<long long>> lines;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream words(line);
    std::vector<long long> values;
    long long v;
    while (words >> v) values.push_back(v);
    lines.push_back(values);
  }
  return lines;
}

std::vector<uint8_t> read_bytes(const std::string& path) {
  std::ifstream file(path, std::ios::binary);
  return std::vector<uint8_t>((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
}

// the front end and the requantizer sample by sample, with the final register values
void fe_vectors(const std::string& folder) {
  for (int index = 0; index < 4; index++) {
    std::string name = folder + "/fe_" + std::to_string(index) + ".txt";
    std::vector<std::vector<long long>> lines = read_lines(name);
    if (lines.size() < 3 || lines[0].size() != 15) {
      expect(false, "front-end vector file", index);
      continue;
    }
    const std::vector<long long>& st = lines[0];
    kgm::FeSettings fe_settings;
    fe_settings.dc_enable = st[0];
    fe_settings.dc_shift = static_cast<unsigned>(st[1]);
    fe_settings.blank_enable = st[2];
    fe_settings.blank_threshold = static_cast<unsigned>(st[3]);
    fe_settings.blank_holdoff = static_cast<unsigned>(st[4]);
    fe_settings.agc_enable = st[5];
    fe_settings.agc_window = static_cast<unsigned>(st[6]);
    fe_settings.agc_setpoint = static_cast<uint32_t>(st[7]);
    fe_settings.agc_gain = static_cast<unsigned>(st[8]);
    fe_settings.agc_level = static_cast<unsigned>(st[9]);
    fe_settings.agc_manual = static_cast<unsigned>(st[10]);
    fe_settings.hist_window = static_cast<unsigned>(st[11]);
    kgm::ReqSettings req_settings;
    req_settings.shift = static_cast<unsigned>(st[12]);
    req_settings.freeze = st[13];
    req_settings.target = static_cast<unsigned>(st[14]);
    kgm::FrontEndModel fe(fe_settings);
    kgm::RequantizerModel requantizer(req_settings);
    fe.start_histogram();
    size_t count = static_cast<size_t>(lines[1][0]);
    long mismatches = 0;
    for (size_t n = 0; n < count && n + 2 < lines.size(); n++) {
      const std::vector<long long>& v = lines[n + 2];
      kgm::BandSample out = v[0] ? fe.gap() : fe.sample(static_cast<uint8_t>(v[1]));
      uint8_t code = requantizer.code(out);
      if (out.i != v[2] || out.q != v[3] || static_cast<long long>(out.flags) != v[4] || code != v[5]) {
        if (mismatches++ < 3)
          std::printf("fe case %d sample %zu: model %d %d %u %u, reference %lld %lld %lld %lld\n", index, n, out.i, out.q,
                      out.flags, code, v[2], v[3], v[4], v[5]);
      }
    }
    expect(mismatches == 0, "front end and requantizer against the reference, sample by sample", mismatches);
    const std::vector<long long>& fin = lines[count + 2];
    bool final_ok = fin.size() == 40 && fe.dc_i == fin[0] && fe.dc_q == fin[1] && fe.agc_acc == fin[2] &&
                    fe.agc_count == fin[3] && fe.sats == fin[4] && fe.blanks == fin[5] && requantizer.acc == fin[38] &&
                    fe.hist_done == (fin[39] != 0);
    for (unsigned k = 0; k < 16 && fin.size() == 40; k++)
      final_ok = final_ok && fe.hist_i[k] == fin[6 + k] && fe.hist_q[k] == fin[22 + k];
    expect(final_ok, "DC estimates, AGC, counters, histogram and scale at the end", index);
  }
}

// both notches sample by sample into the requantizer's input, and their state at the end
void notch_vectors(const std::string& folder) {
  for (int index = 0; index < 6; index++) {
    std::vector<std::vector<long long>> lines = read_lines(folder + "/notch_" + std::to_string(index) + ".txt");
    if (lines.size() < 4 || lines[0].size() != 6) {
      expect(false, "notch vector file", index);
      continue;
    }
    const std::vector<long long>& h = lines[0];
    kgm::NotchShared shared;
    shared.engage = static_cast<int>(h[2]);
    shared.release = static_cast<int>(h[3]);
    shared.hold = static_cast<unsigned>(h[4]);
    shared.settle = static_cast<unsigned>(h[5]);
    kgm::NotchModel notch0(static_cast<uint32_t>(h[0]), shared), notch1(static_cast<uint32_t>(h[1]), shared);
    uint32_t floor = 0;
    size_t count = static_cast<size_t>(lines[1][0]);
    long mismatches = 0;
    unsigned settled = 0;
    for (size_t n = 0; n < count && n + 2 < lines.size(); n++) {
      const std::vector<long long>& v = lines[n + 2];
      kgm::BandSample in;
      in.i = static_cast<int>(v[0]);
      in.q = static_cast<int>(v[1]);
      in.flags = static_cast<unsigned>(v[2]);
      kgm::BandSample out = kgm::notch_cascade(notch0, notch1, floor, in);
      settled += (out.flags & kgm::FLAG_SETTLE) ? 1 : 0;
      if (out.i != v[3] || out.q != v[4] || static_cast<long long>(out.flags) != v[5]) {
        if (mismatches++ < 3)
          std::printf("notch case %d sample %zu: model %d %d %u, reference %lld %lld %lld\n", index, n, out.i, out.q,
                      out.flags, v[3], v[4], v[5]);
      }
    }
    expect(mismatches == 0, "notch outputs and flags against the reference", mismatches);
    bool state_ok = lines.size() >= count + 4;
    const kgm::NotchModel* notches[2] = {&notch0, &notch1};
    for (int k = 0; k < 2 && state_ok; k++) {
      const std::vector<long long>& s = lines[count + 2 + k];
      const kgm::NotchModel& m = *notches[k];
      state_ok = s.size() == 13 && m.z_i == s[0] && m.z_q == s[1] && m.u_i == s[2] && m.u_q == s[3] && m.n == s[4] &&
                 m.a == s[5] && floor == s[6] && m.count == s[7] && m.engaged == (s[8] != 0) && m.settle == s[9] &&
                 m.depth == s[10] && m.frequency() == s[11] && m.status() == s[12];
    }
    expect(state_ok, "notch state, FREQ and STATUS at the end", index);
    if (index == 0) expect(settled > 0 && notch0.engages > 0, "a notch engaged and flagged settling samples", settled);
  }
}

// the capture from the 8-bit stream to the snapshot, its flags, origin and clip count
void rs_vectors(const std::string& folder) {
  for (int index = 0; index < 3; index++) {
    std::string base = folder + "/rs_" + std::to_string(index);
    std::vector<std::vector<long long>> lines = read_lines(base + ".txt");
    std::vector<uint8_t> input = read_bytes(base + "_in.bin");
    std::vector<uint8_t> output = read_bytes(base + "_out.bin");
    if (lines.empty() || lines[0].size() != 10 || output.size() != 2 * 65536) {
      expect(false, "resampler vector files", index);
      continue;
    }
    const std::vector<long long>& h = lines[0];
    unsigned rate = static_cast<unsigned>(h[0]);
    uint64_t first = static_cast<uint64_t>(h[4]);
    size_t total = static_cast<size_t>(h[5]);
    expect(input.size() == 3 * total, "resampler input size", index);
    std::vector<kgm::BandSample> stream(total);
    for (size_t n = 0; n < total && 3 * n + 2 < input.size(); n++) {
      stream[n].i = static_cast<int8_t>(input[3 * n]);
      stream[n].q = static_cast<int8_t>(input[3 * n + 1]);
      stream[n].flags = input[3 * n + 2];
    }
    expect(kgm::centre_rate_word(static_cast<int32_t>(h[1])) == static_cast<uint32_t>(h[2]), "centre rate word", index);
    expect(kgm::capture_span(rate) == static_cast<size_t>(h[9]), "band samples of a capture", index);
    kgm::Capture cap = kgm::capture(stream, first, rate, static_cast<uint32_t>(h[2]), static_cast<uint32_t>(h[3]));
    long mismatches = 0;
    for (size_t j = 0; j < 65536; j++)
      if (cap.snapshot[j] != output[2 * j] || cap.flags[j] != output[2 * j + 1]) {
        if (mismatches++ < 3)
          std::printf("rs case %d sample %zu: model %02x flags %x, reference %02x flags %x\n", index, j, cap.snapshot[j],
                      cap.flags[j], output[2 * j], output[2 * j + 1]);
      }
    expect(mismatches == 0, "snapshot samples and flags against the reference", mismatches);
    expect(cap.ms_flags_lo == static_cast<uint32_t>(h[6]) && cap.ms_flags_hi == static_cast<uint32_t>(h[7]),
           "millisecond flags", index);
    expect(cap.clip_count == static_cast<uint32_t>(h[8]), "clip count", static_cast<long>(cap.clip_count));
    uint64_t origin = (first << 16) + (rate ? (2u << 16) + 0x8000u : (9u << 16) + 0x8000u);
    expect(cap.origin == origin, "origin S + 9.5 or S + 2.5", index);
  }

  // a constant input through the mixer at phase zero comes out scaled by 127/128, and a
  // linear ramp through the interpolator is reproduced exactly
  int mi = 0, mq = 0;
  kgm::mixer(100, -50, 0, mi, mq);
  expect(std::abs(mi - 99) <= 1 && std::abs(mq + 50) <= 2, "mixer near phase zero", mi);
  bool ramp = true;
  for (unsigned mu = 0; mu < 65536; mu += 4099)
    ramp = ramp && kgm::farrow(10, 20, 30, 40, mu) == 6 * 20 + ((60 * static_cast<int>(mu)) >> 16);
  expect(ramp, "interpolator on a ramp");
}

// a channel's dumps and latches, with scripted NCO updates at chosen tags
void lane_vectors(const std::string& folder) {
  for (int index = 0; index < 3; index++) {
    std::string base = folder + "/lane_" + std::to_string(index);
    std::vector<std::vector<long long>> lines = read_lines(base + ".txt");
    std::vector<uint8_t> input = read_bytes(base + "_in.bin");
    if (lines.empty() || lines[0].size() != 16) {
      expect(false, "lane vector file", index);
      continue;
    }
    const std::vector<long long>& h = lines[0];
    kgm::LaneStart start;
    start.channel = static_cast<unsigned>(h[0]);
    start.band = static_cast<unsigned>(h[1]);
    start.generation = static_cast<unsigned>(h[2]);
    start.block = static_cast<uint64_t>(h[3]);
    start.code_phase = static_cast<uint64_t>(h[4]);
    start.code_rate = static_cast<uint32_t>(h[5]);
    start.carr_phase = static_cast<uint32_t>(h[6]);
    start.carr_rate = static_cast<uint32_t>(h[7]);
    start.early = static_cast<unsigned>(h[8]);
    start.very_early = static_cast<unsigned>(h[9]);
    start.overlay_phase = static_cast<unsigned>(h[15]);
    kgm::CodeDescriptor desc = kgm::CodeDescriptor::ca(5);
    if (h[10]) desc.word[0] |= 2;
    desc.word[6] = static_cast<uint32_t>(h[11]) | (static_cast<uint32_t>(h[12]) << 20);
    size_t total = static_cast<size_t>(h[13]);
    std::vector<uint8_t> codes(total), flags(total);
    for (size_t n = 0; n < total && 2 * n + 1 < input.size(); n++) {
      codes[n] = input[2 * n];
      flags[n] = input[2 * n + 1];
    }
    size_t at = 1;
    size_t updates = static_cast<size_t>(lines[at++][0]);
    std::vector<std::vector<long long>> script(lines.begin() + at, lines.begin() + at + updates);
    at += updates;
    size_t latch_count = static_cast<size_t>(lines[at++][0]);
    std::vector<std::vector<long long>> latches(lines.begin() + at, lines.begin() + at + latch_count);
    at += latch_count;
    size_t dump_count = static_cast<size_t>(lines[at++][0]);
    std::vector<uint64_t> latch_samples;
    for (const auto& l : latches) latch_samples.push_back(static_cast<uint64_t>(l[0]));

    kgm::DumpHandler handler = [&script](const kgm::Record& dump, kgm::LaneUpdate& update) {
      for (const auto& s : script)
        if (static_cast<uint32_t>(s[0]) == dump[1]) {
          update.tag = static_cast<uint16_t>(dump[1] + s[1]);
          update.code_rate = static_cast<uint32_t>(s[2]);
          update.carr_rate = static_cast<uint32_t>(s[3]);
          return true;
        }
      return false;
    };
    kgm::LaneRun run = kgm::lane_run(start, desc, {}, codes, flags, static_cast<uint64_t>(h[14]), latch_samples, handler);
    expect(run.dumps.size() == dump_count, "dump count", static_cast<long>(run.dumps.size()));
    long mismatches = 0;
    for (size_t d = 0; d < dump_count && d < run.dumps.size() && at + d < lines.size(); d++)
      for (unsigned w = 0; w < 16; w++)
        if (static_cast<long long>(run.dumps[d][w]) != lines[at + d][w]) {
          if (mismatches++ < 3)
            std::printf("lane case %d dump %zu word %u: model 0x%08x, reference 0x%08llx\n", index, d, w,
                        run.dumps[d][w], lines[at + d][w]);
        }
    expect(mismatches == 0, "dump words against the reference", mismatches);
    bool latches_ok = run.latches.size() == latch_count;
    for (size_t l = 0; latches_ok && l < latch_count; l++) {
      const kgm::Latch& m = run.latches[l];
      const std::vector<long long>& r = latches[l];
      latches_ok = m.sample == static_cast<uint64_t>(r[0]) && m.code_phase == static_cast<uint64_t>(r[1]) &&
                   m.carr_phase == static_cast<uint64_t>(r[2]) && m.code_rate == static_cast<uint32_t>(r[3]) &&
                   m.carr_rate == static_cast<uint32_t>(r[4]) && m.dumps_before == static_cast<size_t>(r[5]) &&
                   m.periods == static_cast<uint32_t>(r[6]);
    }
    expect(latches_ok, "latched phases and rates against the reference", index);
  }
}

// the tracking arithmetic dump by dump
void trk_vectors(const std::string& folder) {
  for (int index = 0; index < 2; index++) {
    std::vector<std::vector<long long>> lines = read_lines(folder + "/trk_" + std::to_string(index) + ".txt");
    if (lines.size() < 3 || lines[0].size() != 20) {
      expect(false, "tracking vector file", index);
      continue;
    }
    const std::vector<long long>& h = lines[0];
    kgm::TrkSettings settings;
    settings.ctrl = static_cast<uint32_t>(h[0]);
    settings.mode = static_cast<uint32_t>(h[1]);
    settings.pli_shift = static_cast<unsigned>(h[2]);
    settings.pli_on = static_cast<int32_t>(h[3]);
    settings.pli_off = static_cast<int32_t>(h[4]);
    settings.cn0_ctrl = static_cast<uint32_t>(h[5]);
    settings.cn0_offset = static_cast<int32_t>(h[6]);
    settings.cn0_thresh = static_cast<uint32_t>(h[7]);
    settings.bitsync = static_cast<uint32_t>(h[8]);
    for (int c = 0; c < 7; c++) settings.coef[c] = static_cast<uint32_t>(h[9 + c]);
    kgm::TrkConfig config;
    config.band = static_cast<unsigned>(h[16]);
    config.code_rate = static_cast<uint32_t>(h[17]);
    config.carr_rate = static_cast<uint32_t>(h[18]);
    config.aiding = static_cast<uint32_t>(h[19]);
    kgm::TrackingChannel channel(settings, config);
    size_t count = static_cast<size_t>(lines[1][0]);
    long mismatches = 0;
    unsigned seen_flags = 0;
    for (size_t d = 0; d < count && d + 2 < lines.size(); d++) {
      const std::vector<long long>& v = lines[d + 2];
      kgm::Record dump{};
      for (unsigned w = 0; w < 16; w++) dump[w] = static_cast<uint32_t>(v[w]);
      kgm::TrackingChannel::Update update = channel.dump(dump);
      const kgm::TrkTrace& t = channel.trace;
      long long model[14] = {update.code_rate, update.carr_rate, update.stop, channel.lock_flags(), channel.cn0(),
                             t.shift, t.theta, t.mag_p, t.mag_e, t.mag_l, t.ep16, t.ef16, t.d16, t.pli};
      seen_flags |= channel.lock_flags();
      for (unsigned k = 0; k < 14; k++)
        if (model[k] != v[16 + k]) {
          if (mismatches++ < 5)
            std::printf("trk case %d dump %zu field %u: model %lld, reference %lld\n", index, d, k, model[k], v[16 + k]);
        }
    }
    expect(mismatches == 0, "tracking rates, flags, C/N0 and intermediate values against the reference", mismatches);
    expect((seen_flags & 0xBF) == 0xBF || index == 1, "lock, mode, slip, bit sync and C/N0 flags all seen", seen_flags);
  }
}

void cn0_below_offset() {
  expect(kgm::cn0_estimate(1256, 2876261, 2562) == 2209, "C/N0 of a window with Pc 528 and Pn 728 at offset 2562",
         static_cast<long>(kgm::cn0_estimate(1256, 2876261, 2562)));
  expect(kgm::cn0_estimate(1256, 2876261, 7680) == 7327, "C/N0 of the same window at offset 7680",
         static_cast<long>(kgm::cn0_estimate(1256, 2876261, 7680)));
  expect(kgm::cn0_estimate(1256, 2876261, 0) == 0, "C/N0 below zero clamps to 0");
  expect(kgm::cn0_estimate(1256, 3155072, 2562) == 0, "C/N0 of a window with z = 0");
  expect(kgm::cn0_estimate(1256, 3200000, 2562) == 0, "C/N0 of a window with z < 0");
}

// the chirp stage on decimated windows, and the window's wipe-off and decimation
void chirp_vectors(const std::string& folder) {
  std::vector<std::vector<long long>> count_line = read_lines(folder + "/chirp_count.txt");
  if (!count_line.size() || count_line[0].empty()) {
    expect(false, "chirp vector count");
    return;
  }
  unsigned flips = 0;
  for (long long index = 0; index < count_line[0][0]; index++) {
    std::vector<std::vector<long long>> lines = read_lines(folder + "/chirp_" + std::to_string(index) + ".txt");
    if (lines.size() != 7 || lines[0].size() != 3 || lines[1].size() != 2 * static_cast<size_t>(lines[0][0]) ||
        lines[2].size() != 9 || lines[4].size() != 1024 || lines[5].size() != 512 ||
        lines[6].size() != 4 * static_cast<size_t>(lines[0][0] / 64) + 2) {
      expect(false, "chirp vector file", static_cast<long>(index));
      continue;
    }
    kgm::ChirpWindow window;
    window.rate = static_cast<unsigned>(lines[0][1]);
    window.delay = static_cast<unsigned>(lines[0][2]);
    window.decimated.resize(static_cast<size_t>(lines[0][0]));
    for (size_t n = 0; n < window.decimated.size(); n++) window.decimated[n] = {lines[1][2 * n], lines[1][2 * n + 1]};
    size_t ms = window.decimated.size() / 64;
    for (size_t s = 0; s <= ms; s++) window.segments.push_back({lines[6][2 * s], lines[6][2 * s + 1]});
    for (size_t s = ms + 1; s <= 2 * ms; s++) window.alternates.push_back({lines[6][2 * s], lines[6][2 * s + 1]});
    kgm::ChirpResult out = kgm::chirp_transform(window);
    long long fields[9] = {out.flip, out.flip_boundary, out.scale_bits, out.e_h, out.e_g, out.e_i, out.peak,
                           out.delta, out.offset};
    long mismatches = 0;
    for (unsigned k = 0; k < 9; k++)
      if (fields[k] != lines[2][k] && mismatches++ < 5)
        std::printf("chirp case %lld field %u: model %lld, reference %lld\n", index, k, fields[k], lines[2][k]);
    std::vector<int64_t> steps = out.flip_test;
    steps.insert(steps.end(), out.flip_across.begin(), out.flip_across.end());
    bool tests_equal = steps.size() == lines[3].size();
    for (size_t m = 0; tests_equal && m < lines[3].size(); m++) tests_equal = steps[m] == lines[3][m];
    expect(tests_equal, "chirp flip steps t_m and q_m against the reference", static_cast<long>(index));
    long outputs = 0;
    for (unsigned j = 0; j < 512; j++)
      outputs += out.outputs[j].re != lines[4][2 * j] || out.outputs[j].im != lines[4][2 * j + 1] ||
                 out.powers[j] != static_cast<uint64_t>(lines[5][j]);
    expect(mismatches == 0, "chirp flip, boundary, scale, exponents, peak, delta and offset", static_cast<long>(index));
    expect(outputs == 0, "chirp outputs Z(j) and powers against the reference", outputs);
    flips += out.flip;
  }
  expect(flips >= 1, "a chirp case flags a flip", flips);

  for (int index = 0; index < 3; index++) {
    std::string base = folder + "/chirp_window_" + std::to_string(index);
    std::vector<std::vector<long long>> lines = read_lines(base + ".txt");
    std::vector<uint8_t> snapshot = read_bytes(base + "_snapshot.bin");
    std::vector<uint8_t> code = read_bytes(base + "_code.bin");
    if (lines.size() != 3 || lines[0].size() != 3 || snapshot.size() != 65536) {
      expect(false, "chirp window vector file", index);
      continue;
    }
    kgm::ChirpWindow window = kgm::chirp_window(snapshot, code, static_cast<unsigned>(lines[0][0]),
                                                static_cast<uint32_t>(lines[0][1]), static_cast<unsigned>(lines[0][2]));
    const std::vector<kgm::Complex>& y = window.decimated;
    bool equal = 2 * y.size() == lines[1].size();
    for (size_t n = 0; equal && n < y.size(); n++) equal = y[n].re == lines[1][2 * n] && y[n].im == lines[1][2 * n + 1];
    expect(equal, "chirp window wipe-off, despreading and decimation against the reference", index);
    std::vector<kgm::Complex> parts = window.segments;
    parts.insert(parts.end(), window.alternates.begin(), window.alternates.end());
    bool split = 2 * parts.size() == lines[2].size();
    for (size_t s = 0; split && s < parts.size(); s++)
      split = parts[s].re == lines[2][2 * s] && parts[s].im == lines[2][2 * s + 1];
    expect(split, "chirp window segment sums and alternates against the reference", index);
  }
}

// the CORDIC against atan2 and the magnitude within the bounds of the tracking section
void cordic_bounds() {
  std::mt19937 random(11);
  std::uniform_int_distribution<int> value(-(1 << 21), 1 << 21);
  double gain = 1.0;
  for (int i = 0; i < 20; i++) gain *= std::sqrt(1.0 + std::ldexp(1.0, -2 * i));
  double e = std::sqrt(2.0) * 20 * gain + 1;
  double rest = std::atan(std::ldexp(1.0, -19));
  bool ok = true;
  for (int n = 0; n < 2000; n++) {
    int x = value(random), y = value(random);
    double magnitude = std::hypot(x, y);
    kgm::CordicOut out = kgm::cordic_vector(x, y);
    ok = ok && std::fabs(out.x - gain * magnitude) <= e + gain * magnitude * rest;
    if (gain * magnitude > 4 * e) {
      double bound = (rest + std::asin(e / (gain * magnitude - e))) * 4294967296.0 / (2 * M_PI) + 10;
      double error = std::fmod(out.z - std::atan2(y, x) * 4294967296.0 / (2 * M_PI) + 3.0 * 4294967296.0, 4294967296.0);
      error = std::min(error, 4294967296.0 - error);
      ok = ok && error <= bound;
    }
  }
  expect(ok, "CORDIC vectoring within its bounds");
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
  search_schedule();

  // the vectors of model_vectors.py sit beside the generator's chips
  std::string chips_path = argv[1];
  std::string folder = chips_path.substr(0, chips_path.find_last_of('/') + 1) + "vectors";
  std::ifstream done(folder + "/done");
  expect(done.good(), "model vectors present");
  fe_vectors(folder);
  notch_vectors(folder);
  rs_vectors(folder);
  lane_vectors(folder);
  trk_vectors(folder);
  cn0_below_offset();
  chirp_vectors(folder);
  cordic_bounds();
  std::printf("model: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
