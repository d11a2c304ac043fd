#include <chrono>
#include <cstdlib>

#include "kg_top_util.h"

// core cycles per second of the top level with every band streaming samples
KG_TEST(simrate) {
  std::string text = kgt::option("--cycles");
  uint64_t cycles = text.empty() ? 200000 : std::strtoull(text.c_str(), nullptr, 0);
  bench.power_on();
  std::vector<uint8_t> samples(40920);
  for (uint8_t& s : samples) s = static_cast<uint8_t>(bench.random.u32());
  for (int b = 0; b < kg::kBands; b++) bench.fe_start(b, samples);
  bench.run(1000);

  auto start = std::chrono::steady_clock::now();
  bench.run(cycles);
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("simrate: %d bands, %llu core cycles in %.2f s, %.0f core cycles per second\n", kg::kBands,
              static_cast<unsigned long long>(cycles), seconds, cycles / seconds);
  bench.checks.expect(seconds > 0.0, "measured a time");
}
