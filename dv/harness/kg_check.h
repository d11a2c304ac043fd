#pragma once
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

namespace kg {

// failures seen by any part of the bench, counted by the running test
class Checks {
 public:
  int passed = 0;
  int failed = 0;
  int printed = 0;
  int print_limit = 40;
  uint64_t cycle = 0;

  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    failed++;
    if (printed++ >= print_limit) return;
    va_list args;
    va_start(args, fmt);
    std::fprintf(stdout, "FAIL @%llu: ", static_cast<unsigned long long>(cycle));
    std::vfprintf(stdout, fmt, args);
    std::fprintf(stdout, "\n");
    va_end(args);
  }

  bool expect(bool ok, const char* fmt, ...) __attribute__((format(printf, 3, 4))) {
    if (ok) {
      passed++;
      return true;
    }
    failed++;
    if (printed++ >= print_limit) return false;
    va_list args;
    va_start(args, fmt);
    std::fprintf(stdout, "FAIL @%llu: ", static_cast<unsigned long long>(cycle));
    std::vfprintf(stdout, fmt, args);
    std::fprintf(stdout, "\n");
    va_end(args);
    return false;
  }

  bool expect_eq(uint64_t seen, uint64_t expected, const char* what) {
    return expect(seen == expected, "%s: expected 0x%llx, seen 0x%llx", what,
                  static_cast<unsigned long long>(expected), static_cast<unsigned long long>(seen));
  }
};

class Random {
 public:
  explicit Random(uint64_t seed = 1) : engine_(seed) {}
  void seed(uint64_t seed) { engine_.seed(seed); }
  uint32_t u32() { return static_cast<uint32_t>(engine_()); }
  uint64_t u64() { return engine_(); }
  // uniform in [lo, hi]
  int range(int lo, int hi) {
    if (hi <= lo) return lo;
    return lo + static_cast<int>(engine_() % static_cast<uint64_t>(hi - lo + 1));
  }
  bool chance(double p) { return p > 0.0 && std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < p; }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(engine_); }

 private:
  std::mt19937_64 engine_;
};

}  // namespace kg
