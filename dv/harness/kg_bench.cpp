#include "kg_bench.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

namespace kg {

std::vector<TestCase>& test_registry() {
  static std::vector<TestCase> tests;
  return tests;
}

std::vector<std::string>& command_line() {
  static std::vector<std::string> args;
  return args;
}

Bench::Bench(int argc, char** argv, uint64_t seed_value)
    : random(seed_value),
      context(new VerilatedContext),
      lite(checks, random),
      mem(checks, random),
      fe(kBands),
      seed(seed_value),
      fe_next_fs_(kBands, 0),
      fe_level_(kBands, false),
      fe_reset_(kBands, true) {
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  top.reset(new Vkg_top(context.get(), "top"));
  core_half_fs_ = static_cast<uint64_t>(kFemtoPerSecond / kCoreRate / 2.0 + 0.5);
  for (int b = 0; b < kBands; b++) {
    fe[b].band = b;
    fe_next_fs_[b] = fe[b].half_period_fs() / 3 + 7919ull * (b + 1);
  }
  core_next_fs_ = core_half_fs_;

  // power-on: every reset input is high at time zero and falls before the first clock edge,
  // as a power-on reset circuit drives it, so every flop reset from these inputs sees an
  // edge. A flop behind a reset synchronizer that powers up asserted sees none and keeps its
  // random value until the first edge of its clock.
  top->clk = 0;
  top->rst_n = 1;
  top->fe_clk = 0;
  top->fe_rst_n = (1u << kBands) - 1;
  top->fe_valid = 0;
  top->fe_i = 0;
  top->fe_q = 0;
  top->time_mark = 0;
  pps_level_ = false;
  lite.in_reset = true;
  mem.in_reset = true;
  lite.drive(top.get());
  mem.post_edge(top.get());
  top->eval();
  top->rst_n = 0;
  top->fe_rst_n = 0;
  for (FeDriver& port : fe) {
    port.in_reset = true;
    port.core_hold = true;
  }
  top->eval();
}

Bench::~Bench() {
  top->final();
}

// Every failed assertion counts as a failure and the run goes on, so that one test reports
// every fault it meets. A failed assertion stops through $stop, which raises both the error
// and the finish flag; $finish alone ends the run.
bool Bench::simulation_error() {
  if (context->gotError()) {
    checks.fail("an assertion failed or the design called $stop at core edge %llu",
                static_cast<unsigned long long>(checks.cycle));
    context->gotError(false);
    context->gotFinish(false);
  }
  if (context->gotFinish() && !error_reported_) {
    error_reported_ = true;
    checks.fail("the design called $finish");
  }
  return error_reported_;
}

void Bench::core_rise_before() {
  lite.pre_edge(top.get());
  mem.pre_edge(top.get());
}

void Bench::core_rise_after() {
  checks.cycle++;
  lite.post_edge(top.get());
  mem.post_edge(top.get());
  if (!core_reset_) {
    if (top->epoch_pulse) epoch_cycles.push_back(checks.cycle);
    if (top->irq) irq_cycles++;
  }
  for (auto& monitor : core_monitors) monitor();
}

void Bench::step() {
  uint64_t next = core_next_fs_;
  for (int b = 0; b < kBands; b++) next = std::min(next, fe_next_fs_[b]);
  now_fs = next;
  context->time(now_fs / 1000);

  bool core_edge = core_next_fs_ == next;
  bool core_rise = core_edge && !core_level_;
  std::vector<int> fe_rises;
  if (core_rise) core_rise_before();
  for (int b = 0; b < kBands; b++) {
    if (fe_next_fs_[b] == next && !fe_level_[b]) {
      fe[b].pre_edge(top.get());
      fe_rises.push_back(b);
    }
  }

  if (core_edge) {
    core_level_ = !core_level_;
    top->clk = core_level_;
    core_next_fs_ += core_half_fs_;
  }
  unsigned fe_clk = top->fe_clk;
  for (int b = 0; b < kBands; b++) {
    if (fe_next_fs_[b] != next) continue;
    fe_level_[b] = !fe_level_[b];
    fe_clk = fe_level_[b] ? (fe_clk | (1u << b)) : (fe_clk & ~(1u << b));
    fe_next_fs_[b] += fe[b].half_period_fs();
  }
  top->fe_clk = fe_clk;
  top->eval();

  if (core_rise || !fe_rises.empty()) {
    if (core_rise) core_rise_after();
    for (int b : fe_rises) fe[b].post_edge(top.get());
    top->eval();
  }
  pps_sample(!fe_rises.empty() && fe_rises[0] == 0);
  simulation_error();
}

// pps_out leaves band 0's clock domain; a change is expected only at its rising edges, or
// at once when a reset is asserted
void Bench::pps_sample(bool fe0_edge) {
  bool level = top->pps_out != 0;
  // at power-on the output flop keeps its random start value until band 0's reset
  // synchronizer has seen its clock, as the flops of every synchronized reset do
  if (fe[0].edges < 4) {
    pps_level_ = level;
    return;
  }
  if (level && (fe_reset_[0] || core_reset_)) pps_high_in_reset++;
  if (level == pps_level_) return;
  pps_level_ = level;
  PulseEdge edge;
  edge.rise = level;
  edge.fe_edge = fe[0].edges;
  edge.cycle = checks.cycle;
  edge.accepted = fe0_edge && fe[0].accepted_last();
  edge.index = fe[0].delivered > 0 ? fe[0].delivered - 1 : 0;
  if (!fe0_edge && !(fe_reset_[0] || core_reset_)) edge.accepted = false;
  pps_edges.push_back(edge);
}

void Bench::run(uint64_t core_cycles) {
  uint64_t end = checks.cycle + core_cycles;
  while (checks.cycle < end && !error_reported_) step();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t max_cycles, const char* what) {
  uint64_t end = checks.cycle + max_cycles;
  while (!done()) {
    if (error_reported_) return false;
    if (checks.cycle >= end) {
      checks.fail("time-out after %llu cycles waiting for %s", static_cast<unsigned long long>(max_cycles), what);
      return false;
    }
    step();
  }
  return true;
}

void Bench::run_fe(int band, uint64_t fe_edges) {
  uint64_t end = fe[band].edges + fe_edges;
  while (fe[band].edges < end && !error_reported_) step();
}

void Bench::core_reset(bool asserted, bool with_memory) {
  core_reset_ = asserted;
  top->rst_n = asserted ? 0 : 1;
  for (FeDriver& port : fe) {
    port.core_hold = asserted;
    if (!asserted) port.restart_count();
  }
  lite.in_reset = asserted;
  if (asserted) lite.reset();
  if (with_memory) {
    mem_reset_ = asserted;
    mem.in_reset = asserted;
    if (asserted) mem.reset();
  }
  if (asserted) {
    lite.drive(top.get());
    if (with_memory) mem.post_edge(top.get());
  }
  top->eval();
}

void Bench::fe_reset(int band, bool asserted) {
  fe_reset_[band] = asserted;
  fe[band].in_reset = asserted;
  unsigned value = top->fe_rst_n;
  value = asserted ? (value & ~(1u << band)) : (value | (1u << band));
  top->fe_rst_n = value;
  if (!asserted) fe[band].restart_count();
  top->eval();
}

// the reset inputs stay low for reset_cycles core cycles and at least eight edges of every
// front-end clock, then the front-end resets are released and the core reset with them
void Bench::power_on(uint64_t reset_cycles) {
  core_reset(true);
  for (int b = 0; b < kBands; b++) fe_reset(b, true);
  run(reset_cycles);
  for (int b = 0; b < kBands; b++) run_fe(b, 8);
  for (int b = 0; b < kBands; b++) fe_reset(b, false);
  core_reset(false);
}

bool Bench::wait_op(int id, uint64_t max_cycles) {
  return run_until([&] { return lite.ops[id].done; }, max_cycles, "an AXI4-Lite response");
}

bool Bench::wait_idle(uint64_t max_cycles) {
  return run_until([&] { return lite.idle(); }, max_cycles, "the AXI4-Lite driver to drain");
}

uint32_t Bench::read(uint32_t addr, uint8_t* resp, uint64_t max_cycles) {
  int id = lite.push_read(addr);
  if (!wait_op(id, max_cycles)) {
    if (resp) *resp = 0xFF;
    return 0xDEADBEEF;
  }
  if (resp) *resp = lite.ops[id].resp;
  return lite.ops[id].rdata;
}

uint8_t Bench::write(uint32_t addr, uint32_t data, uint8_t strb, uint64_t max_cycles) {
  int id = lite.push_write(addr, data, strb);
  if (!wait_op(id, max_cycles)) return 0xFF;
  return lite.ops[id].resp;
}

void Bench::fe_start(int band, const std::vector<uint8_t>& samples, bool loop) {
  fe[band].samples = samples;
  fe[band].position = 0;
  fe[band].loop = loop;
  fe[band].enabled = true;
}

void Bench::set_fe_clock(int band, double hz, unsigned burst) {
  fe[band].clock_hz = hz;
  fe[band].burst = burst;
}

}  // namespace kg
