#pragma once
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

namespace kgsnap {

// float32 I and Q levels of an analog file, empty where it cannot be read
inline std::vector<float> read_floats(const std::string& path) {
  std::vector<float> values;
  FILE* file = std::fopen(path.c_str(), "rb");
  if (!file) return values;
  std::fseek(file, 0, SEEK_END);
  long bytes = std::ftell(file);
  std::fseek(file, 0, SEEK_SET);
  values.resize(static_cast<size_t>(bytes) / sizeof(float));
  size_t got = std::fread(values.data(), sizeof(float), values.size(), file);
  std::fclose(file);
  values.resize(got);
  return values;
}

// the bench's converter: levels to a 4-bit code pair at a gain word, saturating at -8 and +7
inline uint8_t quantize(double i, double q, unsigned word) {
  double g = std::pow(10.0, (static_cast<double>(word) - 32.0) * 0.5 / 20.0);
  auto code = [g](double x) {
    double c = std::floor(x * g / 2.0);
    c = c < -8.0 ? -8.0 : (c > 7.0 ? 7.0 : c);
    return static_cast<unsigned>(static_cast<int>(c)) & 0xF;
  };
  return static_cast<uint8_t>(code(i) | (code(q) << 4));
}

}  // namespace kgsnap
