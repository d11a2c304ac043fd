#pragma once
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vkg_top.h"
#include "kg_axi_mem.h"
#include "kg_axil.h"
#include "kg_check.h"
#include "kg_fe_drv.h"
#include "kg_regs.h"
#include "verilated.h"

#ifndef KG_NB
#error "KG_NB must give the band count of the build"
#endif

namespace kg {

constexpr int kBands = KG_NB;

// the top level with its clocks, resets, register driver, memory and front ends
class Bench {
 public:
  Checks checks;
  Random random;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vkg_top> top;
  LiteDriver lite;
  AxiMem mem;
  std::vector<FeDriver> fe;
  uint64_t now_fs = 0;
  uint64_t seed = 1;
  std::vector<uint64_t> epoch_cycles;
  // pps_out as band 0's clock edges leave it: each rise and fall with the index of the
  // sample that the edge accepted (the count of band 0's accepted samples since its reset,
  // less one) and the core cycle, and the level seen while a reset is asserted
  struct PulseEdge {
    bool rise = false;
    uint64_t index = 0;
    uint64_t fe_edge = 0;
    uint64_t cycle = 0;
    bool accepted = false;  // the edge accepted a sample
  };
  std::vector<PulseEdge> pps_edges;
  uint64_t pps_high_in_reset = 0;
  uint64_t irq_cycles = 0;
  std::vector<std::function<void()>> core_monitors;

  Bench(int argc, char** argv, uint64_t seed);
  ~Bench();

  uint64_t cycle() const { return checks.cycle; }

  // time
  void step();
  void run(uint64_t core_cycles);
  bool run_until(const std::function<bool()>& done, uint64_t max_cycles, const char* what);
  void run_fe(int band, uint64_t fe_edges);

  // resets
  void core_reset(bool asserted, bool with_memory = true);
  void fe_reset(int band, bool asserted);
  void power_on(uint64_t reset_cycles = 16);

  // register access through AXI4-Lite, blocking with a time-out
  uint32_t read(uint32_t addr, uint8_t* resp = nullptr, uint64_t max_cycles = 2000);
  uint8_t write(uint32_t addr, uint32_t data, uint8_t strb = 0xF, uint64_t max_cycles = 2000);
  bool wait_op(int id, uint64_t max_cycles = 2000);
  bool wait_idle(uint64_t max_cycles = 2000);

  // front-end clocks and samples
  void fe_start(int band, const std::vector<uint8_t>& samples, bool loop = true);
  void set_fe_clock(int band, double hz, unsigned burst = 1);

  bool core_in_reset() const { return core_reset_; }
  bool fe_in_reset(int band) const { return fe_reset_[band]; }
  bool simulation_error();

 private:
  uint64_t core_half_fs_;
  uint64_t core_next_fs_ = 0;
  bool core_level_ = false;
  std::vector<uint64_t> fe_next_fs_;
  std::vector<bool> fe_level_;
  bool core_reset_ = true;
  bool mem_reset_ = true;
  std::vector<bool> fe_reset_;
  bool error_reported_ = false;
  bool pps_level_ = false;

  void pps_sample(bool fe0_edge);

  void core_rise_before();
  void core_rise_after();
};

// a top-level test, run by name
struct TestCase {
  const char* name;
  void (*body)(Bench& bench);
};

std::vector<TestCase>& test_registry();
std::vector<std::string>& command_line();

struct TestRegistration {
  TestRegistration(const char* name, void (*body)(Bench&)) { test_registry().push_back({name, body}); }
};

#define KG_TEST(name)                                                  \
  static void test_##name(kg::Bench& bench);                           \
  static kg::TestRegistration register_##name(#name, &test_##name);    \
  static void test_##name(kg::Bench& bench)

}  // namespace kg
