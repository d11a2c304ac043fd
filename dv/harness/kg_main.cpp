#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "kg_bench.h"

int main(int argc, char** argv) {
  for (int i = 0; i < argc; i++) kg::command_line().push_back(argv[i]);
  std::string name;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc) name = argv[++i];
    else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0);
    else if (!std::strcmp(argv[i], "--list")) {
      for (const auto& test : kg::test_registry()) std::printf("%s\n", test.name);
      return 0;
    }
  }

  const kg::TestCase* chosen = nullptr;
  for (const auto& test : kg::test_registry())
    if (name == test.name) chosen = &test;
  if (!chosen) {
    std::fprintf(stderr, "no test named '%s' (use --list)\n", name.c_str());
    return 2;
  }

  kg::Bench bench(argc, argv, seed);
  std::printf("%s: seed %llu, %d bands\n", chosen->name, static_cast<unsigned long long>(seed), kg::kBands);
  chosen->body(bench);
  bench.simulation_error();
  std::printf("%s: %d passed, %d failed\n", chosen->name, bench.checks.passed, bench.checks.failed);
  return bench.checks.failed ? 1 : 0;
}
