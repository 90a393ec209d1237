#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_loops.h"
#include "verilated.h"
#include "../alloc/alloc_model.h"
#include "limit_model.h"

namespace loops {

// PORT ACCESS
template <typename T>
inline void put(T& port, int lsb, int width, uint64_t value) {
  const uint64_t mask = (width >= 64) ? ~0ull : ((1ull << width) - 1);
  uint64_t p = static_cast<uint64_t>(port);
  p &= ~(mask << lsb);
  p |= (value & mask) << lsb;
  port = static_cast<T>(p);
}
template <std::size_t N>
inline void put(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int b = lsb + i;
    const uint32_t bit = 1u << (b % 32);
    if ((value >> i) & 1) port[b / 32] |= bit;
    else port[b / 32] &= ~bit;
  }
}
template <typename T>
inline uint64_t get(const T& port, int lsb, int width) {
  const uint64_t mask = (width >= 64) ? ~0ull : ((1ull << width) - 1);
  return (static_cast<uint64_t>(port) >> lsb) & mask;
}
template <std::size_t N>
inline uint64_t get(const VlWide<N>& port, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) {
    const int b = lsb + i;
    if ((port[b / 32] >> (b % 32)) & 1) v |= 1ull << i;
  }
  return v;
}

struct Timing {
  int limit_busy = 0;
  int alloc_busy = 0;
};

class Bench {
 public:
  Bench(int cores, int rails, uint32_t seed, int argc, char** argv)
      : cores_(cores), rails_(rails), lm_(cores, rails), am_(cores), rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vtb_loops>(ctx_.get());
    cfg.curr_limit.assign(rails, 0);
    cfg.temp_limit.assign(cores, 0);
    cfg.core_max.assign(cores, 255);
    cfg.request.assign(cores, 255);
    cfg.weight.assign(cores, 128);
    cfg.floor.assign(cores, 0);
    in.rail_curr.assign(rails, 0);
    in.tel_stale.assign(rails, false);
    in.temp.assign(cores, 0);
    in.reload.assign(rails, false);
    in.freeze.assign(rails, false);
    in.ceiling.assign(rails, 0);
    alert_cap.assign(cores, 255);
    direct_cap.assign(cores, 0);
    direct_target.assign(cores, 0);
  }

  ~Bench() { dut_->final(); }

  int cores() const { return cores_; }
  int rails() const { return rails_; }
  std::mt19937& rng() { return rng_; }
  uint32_t rand(uint32_t lo, uint32_t hi) {
    return std::uniform_int_distribution<uint32_t>(lo, hi)(rng_);
  }

  // Inputs of the next pass, held until the tick that ends it
  LimitCfg cfg;
  LimitIn in;
  bool alloc_direct = false;
  uint32_t direct_budget = 0;
  std::vector<uint32_t> direct_cap;
  bool limit_direct = false;
  uint32_t direct_target_sum = 0;
  std::vector<uint32_t> direct_target;
  std::vector<uint32_t> alert_cap;  // allocator input, all ones when not capped
  int interval = 384;

  // Published values after the last tick, from the models
  LimitPub limit_pub;
  AllocResult alloc_pub;
  Timing last_timing;
  Timing worst_timing;

  long checks = 0;
  long errors = 0;
  long intervals = 0;

  bool check(bool ok, const char* what) {
    ++checks;
    if (!ok) {
      ++errors;
      if (errors <= 20) std::printf("ERROR interval %ld: %s\n", intervals, what);
    }
    return ok;
  }

  // Reset, then idle_cycles cycles before the first tick.
  void reset(int idle_cycles = 3) {
    // The first reset is low from time zero, with no falling edge, as at power-up
    dut_->clk = 0;
    if (!first_reset_) {
      dut_->rst_n = 1;
      dut_->eval();
    }
    first_reset_ = false;
    dut_->rst_n = 0;
    dut_->test_mode = 0;
    dut_->tick = 0;
    dut_->applied = 0;
    drive();
    for (int i = 0; i < 4; ++i) step();
    dut_->rst_n = 1;
    for (int i = 0; i < idle_cycles; ++i) step();
    lm_.reset();
    alloc_pub = AllocResult();
    alloc_pub.target.assign(cores_, 0);
    dut_->tick = 1;
    step();
    dut_->tick = 0;
    limit_pub = lm_.publish(cfg);
    compare();
    last_cfg_ = cfg;
  }

  // Part of a pass, cut off before its tick, as when a reset arrives mid-pass.
  void run_partial(int cycles) {
    drive();
    for (int cyc = 1; cyc <= cycles; ++cyc) step();
  }

  // Busy cycles of each unit from the Limit Loops document
  int limit_busy_cycles(bool enabled) const {
    return enabled ? std::max(cores_ + rails_ + 2, 10) + 8 : 1;
  }
  int alloc_busy_cycles(bool enabled, const AllocResult& r) const {
    const int groups = (cores_ + 7) / 8;
    if (!enabled) return groups + 6;
    return r.bisected ? 19 * groups + 91 : 3 * groups + 11;
  }

  long early_ticks = 0;
  long limit_overruns = 0;
  long alloc_overruns = 0;

  // One interval: the pass that starts now and the tick that publishes it.
  // With early set, the tick comes in cycle early of the pass instead. A unit
  // still busy then keeps its published record and only the writes its pass
  // made up to that cycle, and every unit starts again from that tick.
  void run_interval(bool force_applied = false, int early = 0) {
    ++intervals;
    const bool applied = force_applied || cfg_changed();
    in.applied = applied;
    last_cfg_ = cfg;

    const std::vector<uint32_t>& tgt = limit_direct ? direct_target : alloc_pub.target;
    const uint32_t tsum = limit_direct ? direct_target_sum : alloc_pub.sum;
    const uint32_t budget = alloc_direct ? direct_budget : limit_pub.budget;
    const std::vector<uint32_t>& cap = alloc_direct ? direct_cap : limit_pub.cap;
    const bool limit_en = cfg.en_block && cfg.en_limit;
    const bool alloc_en = cfg.en_block && cfg.en_alloc;
    AllocResult next_alloc = am_.pass(alloc_en, budget, cap, cfg.weight, cfg.floor, alert_cap);
    const bool limit_over = early > 0 && early <= limit_busy_cycles(limit_en);
    const bool alloc_over = early > 0 && early <= alloc_busy_cycles(alloc_en, next_alloc);
    lm_.pass(cfg, in, tgt, tsum, limit_over ? early : kWholePass);

    drive();
    Timing t;
    bool limit_seen_low = false, alloc_seen_low = false;
    const int length = early > 0 ? early : interval;
    for (int cyc = 1; cyc <= length; ++cyc) {
      dut_->applied = (cyc == 1 && applied) ? 1 : 0;
      dut_->tick = (cyc == length) ? 1 : 0;
      dut_->eval();
      if (cyc == length && early > 0) {
        check(bool(dut_->limit_busy) == limit_over, "limit busy at the early tick");
        check(bool(dut_->alloc_busy) == alloc_over, "alloc busy at the early tick");
      }
      if (dut_->limit_busy) {
        if (limit_seen_low) check(false, "limit busy rose again within the interval");
        t.limit_busy = cyc;
      } else {
        limit_seen_low = true;
      }
      if (dut_->alloc_busy) {
        if (alloc_seen_low) check(false, "alloc busy rose again within the interval");
        t.alloc_busy = cyc;
      } else {
        alloc_seen_low = true;
      }
      step();
    }
    dut_->tick = 0;
    dut_->applied = 0;
    if (early > 0) {
      ++early_ticks;
      limit_overruns += limit_over;
      alloc_overruns += alloc_over;
    } else {
      last_timing = t;
      worst_timing.limit_busy = std::max(worst_timing.limit_busy, t.limit_busy);
      worst_timing.alloc_busy = std::max(worst_timing.alloc_busy, t.alloc_busy);
    }

    if (!limit_over) limit_pub = lm_.publish(cfg);
    if (!alloc_over) alloc_pub = next_alloc;
    compare();
  }

  // RTL published values
  uint32_t rtl_budget() const { return uint32_t(dut_->budget); }
  uint32_t rtl_target(int c) const { return uint32_t(get(dut_->target, c * 8, 8)); }
  uint32_t rtl_sum() const { return uint32_t(dut_->sum); }
  bool rtl_infeasible() const { return dut_->infeasible != 0; }

  void compare() {
    char msg[160];
    auto eq = [&](const char* name, int idx, uint64_t rtl, uint64_t model) {
      if (rtl != model) {
        std::snprintf(msg, sizeof msg, "%s[%d] rtl %llu model %llu", name, idx,
                      (unsigned long long)rtl, (unsigned long long)model);
        check(false, msg);
      } else {
        ++checks;
      }
    };
    eq("budget", 0, dut_->budget, limit_pub.budget);
    eq("sust_budget", 0, dut_->sust_budget, limit_pub.sust_budget);
    eq("burst_budget", 0, dut_->burst_budget, limit_pub.burst_budget);
    eq("trim", 0, dut_->trim, uint64_t(limit_pub.trim) & ((1ull << 25) - 1));
    eq("sust_ewma", 0, dut_->sust_ewma, limit_pub.sust_ewma);
    eq("burst_ewma", 0, dut_->burst_ewma, limit_pub.burst_ewma);
    for (int r = 0; r < rails_; ++r) eq("rail_ceil", r, get(dut_->rail_ceil, r * 8, 8), limit_pub.rail_ceil[r]);
    for (int c = 0; c < cores_; ++c) {
      eq("therm_ceil", c, get(dut_->therm_ceil, c * 8, 8), limit_pub.therm_ceil[c]);
      eq("cap", c, get(dut_->cap, c * 8, 8), limit_pub.cap[c]);
      eq("target", c, get(dut_->target, c * 8, 8), alloc_pub.target[c]);
    }
    eq("level", 0, dut_->level, alloc_pub.level);
    eq("sum", 0, dut_->sum, alloc_pub.sum);
    eq("infeasible", 0, dut_->infeasible, alloc_pub.infeasible);
  }

  bool verdict(const char* name) const {
    const bool pass = errors == 0 && checks > 0 && !ctx_->gotError();
    std::printf("%s %s: %ld checks, %ld errors, %ld intervals, worst busy limit %d alloc %d cycles\n",
                pass ? "PASS" : "FAIL", name, checks, errors, intervals, worst_timing.limit_busy,
                worst_timing.alloc_busy);
    return pass;
  }

 private:
  void step() {
    dut_->clk = 0;
    dut_->eval();
    ctx_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    ctx_->timeInc(1);
  }

  bool cfg_changed() const {
    const LimitCfg& a = cfg;
    const LimitCfg& b = last_cfg_;
    return a.en_block != b.en_block || a.en_limit != b.en_limit || a.en_alloc != b.en_alloc ||
           a.sust_limit != b.sust_limit || a.burst_limit != b.burst_limit ||
           a.sust_shift != b.sust_shift || a.burst_shift != b.burst_shift || a.sust_kp != b.sust_kp ||
           a.sust_ki != b.sust_ki || a.trim_ki != b.trim_ki || a.trim_range != b.trim_range ||
           a.burst_kp != b.burst_kp || a.burst_ki != b.burst_ki || a.curr_limit != b.curr_limit ||
           a.curr_kp != b.curr_kp || a.curr_ki != b.curr_ki || a.temp_limit != b.temp_limit ||
           a.therm_kp != b.therm_kp || a.therm_ki != b.therm_ki || a.aw_margin != b.aw_margin ||
           a.pkg_max != b.pkg_max || a.core_max != b.core_max || a.request != b.request ||
           a.failsafe_ratio != b.failsafe_ratio || a.weight != b.weight || a.floor != b.floor;
  }

  void drive() {
    Vtb_loops& d = *dut_;
    d.en_block = cfg.en_block;
    d.en_limit = cfg.en_limit;
    d.en_alloc = cfg.en_alloc;
    d.sust_limit = cfg.sust_limit;
    d.burst_limit = cfg.burst_limit;
    d.sust_shift = cfg.sust_shift;
    d.burst_shift = cfg.burst_shift;
    d.sust_kp = cfg.sust_kp;
    d.sust_ki = cfg.sust_ki;
    d.trim_ki = cfg.trim_ki;
    d.trim_range = cfg.trim_range;
    d.burst_kp = cfg.burst_kp;
    d.burst_ki = cfg.burst_ki;
    d.curr_kp = cfg.curr_kp;
    d.curr_ki = cfg.curr_ki;
    d.therm_kp = cfg.therm_kp;
    d.therm_ki = cfg.therm_ki;
    d.aw_margin = cfg.aw_margin;
    d.pkg_max = cfg.pkg_max;
    d.failsafe_ratio = cfg.failsafe_ratio;
    d.pkg_power = in.pkg_power;
    d.alloc_direct = alloc_direct;
    d.direct_budget = direct_budget;
    d.limit_direct = limit_direct;
    d.direct_sum = direct_target_sum;
    for (int r = 0; r < rails_; ++r) {
      put(d.curr_limit, r * 16, 16, cfg.curr_limit[r]);
      put(d.rail_curr, r * 16, 16, in.rail_curr[r]);
      put(d.tel_stale, r, 1, in.tel_stale[r]);
      put(d.alert_reload, r, 1, in.reload[r]);
      put(d.alert_freeze, r, 1, in.freeze[r]);
      put(d.alert_ceiling, r * 8, 8, in.ceiling[r]);
    }
    for (int c = 0; c < cores_; ++c) {
      put(d.temp_limit, c * 10, 10, cfg.temp_limit[c]);
      put(d.core_max, c * 8, 8, cfg.core_max[c]);
      put(d.request, c * 8, 8, cfg.request[c]);
      put(d.weight, c * 8, 8, cfg.weight[c]);
      put(d.floor, c * 8, 8, cfg.floor[c]);
      put(d.temp, c * 14, 14, in.temp[c]);
      put(d.direct_cap, c * 8, 8, direct_cap[c]);
      put(d.direct_target, c * 8, 8, direct_target[c]);
      put(d.alert_cap, c * 8, 8, alert_cap[c]);
    }
  }

  int cores_, rails_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_loops> dut_;
  LimitModel lm_;
  AllocModel am_;
  std::mt19937 rng_;
  LimitCfg last_cfg_;
  bool first_reset_ = true;
};

}  // namespace loops
