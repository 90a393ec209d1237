// Bench that runs lm_top beside the reference model and simple port agents.
#pragma once

#include <cstdint>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "harness.h"
#include "lm_model.h"

namespace lm {

class model_bench {
 public:
  model_bench(int argc, char** argv, uint32_t seed);

  Harness& h() { return harness_; }
  model& ref() { return model_; }
  std::mt19937& rng() { return rng_; }

  // APB through the ports; the model sees the same transfers
  bool write(uint32_t addr, uint32_t data, uint32_t strobe = 0xf);
  uint32_t read(uint32_t addr, bool* error = nullptr);
  // Read a register and compare it with the model's value at completion
  void compare_read(uint32_t addr);

  void reset(unsigned hold = 4);
  void step(uint64_t cycles = 1) { harness_.step(cycles); }
  bool step_to_tick();
  uint64_t intervals_done() const { return ticks_; }

  // AGENTS
  // Clock generators and regulators acknowledge after a random latency in
  // [lo, hi] cycles, a negative hi never acknowledges.
  void set_clk_latency(int lo, int hi) { clk_lo_ = lo, clk_hi_ = hi; }
  void set_vr_latency(int lo, int hi) { vr_lo_ = lo, vr_hi_ = hi; }
  // Fixed latency of one agent, used instead of the random one when >= 0
  std::vector<int> vr_fixed, clk_fixed;
  // Per-core activity of the running interval: the counts each core gathers
  std::vector<std::vector<uint32_t>> activity;    // cores x events, added per interval
  std::vector<uint32_t> tel_volt, tel_curr;        // telemetry per rail
  int tel_cycle = 200;                             // cycle in the interval of the valid pulse
  bool tel_enable = true;
  bool trace_apb = false;

  // Verdict: model checks, harness checks, assertion failures
  int finish(const std::string& name);
  bool model_ok() const { return model_.ok(); }
  void print_mismatches(size_t limit = 10) const;

 private:
  void on_edge();
  void drive_agents();

  Harness harness_;
  model model_;
  std::mt19937 rng_;
  uint64_t ticks_ = 0;
  uint32_t count_in_interval_ = 0;
  bool agent_snap_ = false;
  uint32_t agent_idx_ = 0;

  int clk_lo_ = 1, clk_hi_ = 6, vr_lo_ = 2, vr_hi_ = 20;
  std::vector<int> clk_wait_, vr_wait_;
  std::vector<bool> clk_seen_, vr_seen_;
  std::vector<std::vector<uint32_t>> running_, snapshot_;
};

}  // namespace lm
