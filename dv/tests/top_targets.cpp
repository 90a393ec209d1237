// Capping and metering measurements in closed loop with the plant.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>

#include "lm_regs.h"
#include "top_env.h"
#include "top_loops.h"
#include "top_vlaw.h"

namespace lm {
namespace {

std::string format(const char* pattern, double a, double b) {
  char text[256];
  std::snprintf(text, sizeof(text), pattern, a, b);
  return text;
}

// CAPPING
enum class Binding { kNone, kSustained, kBurst };

struct CappingPhase {
  const char* name;
  double sust_limit;
  double burst_limit;
  bool heavy;
  unsigned intervals;
  Binding binding;
  bool step;  // settling is measured from the start of the phase
};

int capping(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  TopConfig& cfg = env.cfg;
  cfg.ctrl = kEnBlock | kEnDroop | kEnTherm | kEnPmeter | kEnCal | kEnLimit | kEnAlloc | kEnVfseq;
  const double limit = 250000.0;  // nJ per interval, 250 W
  const double burst = 1.2 * limit;
  // Above the demand measured at the end, so only the burst loop binds.
  const double sust_high = 2.8 * limit;
  if (env.reference) env.reference->set_mismatch_limit(1 << 16);
  cfg.sust_limit = static_cast<uint32_t>(limit);
  cfg.burst_limit = static_cast<uint32_t>(burst);
  cfg.sust_shift = 10;
  cfg.burst_shift = 5;
  cfg.trim_range = static_cast<uint32_t>(0.02 * limit);
  cfg.request.assign(kNumCores, 164);
  cfg.floor.assign(kNumCores, 40);
  cfg.temp_limit.assign(kNumCores, 960);
  cfg.guardband.assign(kNumRails, kHeavyLoadGuardband);
  if (!env.bring_up(cfg.ctrl)) return env.finish();

  Workload heavy, light;
  if (!env.load_workload("vector", heavy) || !env.load_workload("idle", light)) return env.finish();
  // The first workload reaches the cores one after another, as every later
  // change does (below). Bring-up can end with the cores already at their
  // requested ratio, and the same change on every core in one cycle is then
  // a current step that no response within the latency ceilings covers.
  const Workload* current = nullptr;

  // Burst window over the plant's true power
  const unsigned quick = args.full ? 1 : 4;
  double burst_window = 0;
  bool burst_primed = false;
  // The loop registers are read every interval, so a run with the reference
  // model also checks every published budget, trim and window.
  double block_window = 0;
  auto interval_power = [&]() {
    next_interval(h);
    block_window = env.read(LM_LIM_BURST_EWMA) & 0xFFFFFF;
    env.read(LM_LIM_SUB_BUDGET);
    env.read(LM_LIM_TRIM);
    env.read(LM_LIM_SUST_EWMA);
    const double power = env.plant->intervals().back().pkg_nj;
    if (!burst_primed) {
      burst_window = power;
      burst_primed = true;
    }
    burst_window += (power - burst_window) / 32.0;
    return power;
  };

  // The burst window over the plant's power starts from the unloaded die of
  // the interval before the first workload, as the block's own window does.
  // Primed from the first loaded interval, it would take that power for its
  // whole history.
  interval_power();

  const CappingPhase phases[] = {
      {"initial", limit, burst, true, 800 / quick, Binding::kSustained, false},
      {"limit down 10%", 0.9 * limit, 0.9 * burst, true, 600 / quick, Binding::kSustained, true},
      {"limit up 10%", limit, burst, true, 600 / quick, Binding::kSustained, true},
      {"light workload", limit, burst, false, 300 / quick, Binding::kNone, false},
      {"workload step to heavy", limit, burst, true, 600 / quick, Binding::kSustained, true},
      {"burst, light workload", sust_high, limit, false, 300 / quick, Binding::kNone, false},
      {"burst, step to heavy", sust_high, limit, true, 600 / quick, Binding::kBurst, true},
      {"burst limit down 10%", sust_high, 0.9 * limit, true, 600 / quick, Binding::kBurst, true},
      {"burst limit up 10%", sust_high, limit, true, 600 / quick, Binding::kBurst, true},
  };

  env.report("Capping, sustained window 2^10 intervals, burst window 2^5 intervals");
  env.report("phase                    sust nJ  burst nJ  settle us   mean nJ  error %  peak 8 / limit"
             "  burst window / burst limit");
  bool pass = true;
  for (const CappingPhase& phase : phases) {
    if (phase.sust_limit != static_cast<double>(cfg.sust_limit) ||
        phase.burst_limit != static_cast<double>(cfg.burst_limit)) {
      cfg.sust_limit = static_cast<uint32_t>(phase.sust_limit);
      cfg.burst_limit = static_cast<uint32_t>(phase.burst_limit);
      cfg.trim_range = static_cast<uint32_t>(0.02 * phase.sust_limit);
      env.write(LM_LIM_SUST_LIMIT, cfg.sust_limit);
      env.write(LM_LIM_BURST_LIMIT, cfg.burst_limit);
      env.write(LM_LIM_TRIM_RANGE, cfg.trim_range);
      env.commit();
    }
    // A workload change reaches the cores one after another over about two
    // intervals, as a job spreading over the package would. A change on every
    // core in the same cycle is a current step the fast path cannot cover.
    const Workload* workload = phase.heavy ? &heavy : &light;
    if (workload != current) {
      for (unsigned c = 0; c < kNumCores; ++c) {
        env.plant->set_core_workload(c, workload);
        h.step(32);
      }
      env.plant->set_workload(workload);
      current = workload;
    }

    // Overshoot of a window that starts above a lowered limit counts from
    // the interval at which it first comes down to the limit.
    double window_peak = 0, block_peak = 0;
    bool window_down = burst_window <= phase.burst_limit;
    bool block_down = block_window <= phase.burst_limit;
    std::vector<double> power;
    for (unsigned n = 0; n < phase.intervals; ++n) {
      power.push_back(interval_power());
      window_down |= burst_window <= phase.burst_limit;
      block_down |= block_window <= phase.burst_limit;
      if (window_down) window_peak = std::max(window_peak, burst_window);
      if (block_down) block_peak = std::max(block_peak, block_window);
    }
    const double window_ratio = window_peak / phase.burst_limit;
    char block_text[40];
    std::snprintf(block_text, sizeof(block_text), "%.3f (block %.3f)", window_ratio,
                  block_peak / phase.burst_limit);

    char line[240];
    if (phase.binding == Binding::kNone) {
      // Demand is below both limits here, so only the power is reported.
      double mean = 0;
      for (double p : power) mean += p / power.size();
      std::snprintf(line, sizeof(line), "%-24s %8.0f  %8.0f  %9s  %8.0f  %7s  %14s  %s", phase.name,
                    phase.sust_limit, phase.burst_limit, "-", mean, "-", "-", block_text);
      env.report(line);
      pass &= h.check(mean < phase.burst_limit && mean < phase.sust_limit,
                      "%s: demand %.0f nJ below both limits", phase.name, mean);
      continue;
    }

    const double target =
        phase.binding == Binding::kSustained ? phase.sust_limit : phase.burst_limit;
    const Settling s = settle(power, target, 0.02 * target, 0.02 * target);
    const double error = 100.0 * (s.mean - target) / target;
    std::snprintf(line, sizeof(line), "%-24s %8.0f  %8.0f  %9.0f  %8.0f  %7.2f  %14.3f  %s",
                  phase.name, phase.sust_limit, phase.burst_limit, s.settle_us, s.mean, error,
                  s.peak_mean8 / target, block_text);
    env.report(line);
    pass &= h.check(s.settled, "%s: 8-interval mean settles within 2%% of %.0f nJ", phase.name,
                    target);
    pass &= h.check(std::fabs(error) <= 2.0, "%s: mean power within 2%% (%.2f%%)", phase.name,
                    error);
    if (phase.step) {
      pass &= h.check(s.settled && s.settle_us <= 200.0, "%s: settled in %.0f us", phase.name,
                      s.settle_us);
    }
    pass &= h.check(window_ratio < 1.05, "%s: burst window peak %.3f of the burst limit",
                    phase.name, window_ratio);
  }

  // Demand: the same workload with the limits lifted
  cfg.sust_limit = 0xFFFFFF;
  cfg.burst_limit = 0xFFFFFF;
  env.write(LM_LIM_SUST_LIMIT, cfg.sust_limit);
  env.write(LM_LIM_BURST_LIMIT, cfg.burst_limit);
  env.commit();
  env.plant->set_workload(&heavy);
  double demand = 0;
  for (unsigned n = 0; n < 150; ++n) interval_power();
  for (unsigned n = 0; n < 50; ++n) demand += interval_power() / 50.0;
  env.report(format("demand with the limits lifted: %.0f nJ, %.2f x the limit", demand,
                    demand / limit));
  pass &= h.check(demand >= 1.5 * limit, "workload demand at least 1.5 x the limit (%.2f)",
                  demand / limit);
  pass &= h.check(demand < sust_high, "burst phases: sustained limit %.0f nJ above demand",
                  sust_high);
  env.report(pass ? "capping targets met" : "capping targets missed");
  list_mismatches(env);
  return env.finish();
}

// METERING
// Calibration moves a rail's gain by its mean telemetry difference in nJ,
// shifted by cal_step_shift, once per window of 2^cal_log2 intervals. A window
// therefore leaves a fraction |1 - P / (g x 2^cal_step_shift)| of the rail's
// error, with P its power in nJ and g its gain in 2^-14 steps, which is close
// to one on a lightly loaded rail. Each workload is calibrated for as many
// windows as take that fraction below 1%.
constexpr double kCalibrationResidual = 0.01;
constexpr unsigned kMaxWindows = 200;

int metering(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  TopConfig& cfg = env.cfg;
  cfg.ctrl = kEnBlock | kEnDroop | kEnTherm | kEnPmeter | kEnCal | kEnAlloc | kEnVfseq;
  if (!env.bring_up(cfg.ctrl)) return env.finish();

  struct Run {
    const char* workload;
    uint32_t ratio;
    bool transitions;
  };
  const Run runs[] = {
      {"compute", 120, false}, {"vector", 140, false}, {"bursty", 100, false},
      {"resonant", 100, true}, {"idle", 60, false},
  };
  const unsigned quick = args.full ? 1 : 4;
  const unsigned window = 1u << cfg.cal_log2;
  const unsigned measure = 320 / quick;

  // Voltage law from the bring-up routine, on the compute workload
  Workload kernel;
  if (!env.load_workload("compute", kernel)) return env.finish();
  const VlawPlan plan;
  const VlawFit law = characterize_vlaw(env, kernel, plan);
  program_vlaw(env, law);
  env.report("Voltage law, calibrated gain spread between ratios " + std::to_string(plan.ratio_low) +
             " and " + std::to_string(plan.ratio_high) + " on compute, " +
             std::to_string(law.intervals) + " intervals");
  env.report("setting   rail   slope (2^-16 per code)   vref   gain spread %");
  for (std::size_t k = 0; k < law.spread.size(); ++k) {
    for (unsigned r = 0; r < kNumRails; ++r) {
      char line[120];
      std::snprintf(line, sizeof(line), "%7zu   %4u   %22.0f   %4u   %12.3f", k, r,
                    law.slope_tried[k][r], law.vref[r], 100.0 * law.spread[k][r]);
      env.report(line);
    }
  }
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.check(std::fabs(law.spread.back()[r]) < 0.005, "rail %u: gain spread %.3f%% after the law",
            r, 100.0 * law.spread.back()[r]);
  }

  env.report("Metering, package estimate against the plant's true power in each interval");
  env.report("workload   calibration us   intervals   mean true nJ   worst error %   mean error %   rail 0 gain");
  double worst_all = 0;
  for (const Run& run : runs) {
    Workload workload;
    if (!env.load_workload(run.workload, workload)) continue;
    env.plant->set_workload(&workload);
    env.set_requests(std::vector<uint32_t>(kNumCores, run.ratio));

    // Calibration, sized from the slowest rail after two windows
    for (unsigned n = 0; n < 2 * window; ++n) next_interval(h);
    double slowest = 0;
    for (unsigned r = 0; r < kNumRails; ++r) {
      const double power = env.read(LM_PM_RAIL_POWER(r)) & 0xFFFFFF;
      const double gain = env.read(LM_PM_RAIL_TEL(r)) >> 16;
      const double step = power / (gain * std::ldexp(1.0, static_cast<int>(cfg.cal_step_shift)));
      slowest = std::max(slowest, std::fabs(1.0 - step));
    }
    unsigned windows = kMaxWindows;
    if (slowest < 1.0) {
      windows = static_cast<unsigned>(std::ceil(std::log(kCalibrationResidual) / std::log(slowest)));
    }
    h.check(windows <= kMaxWindows, "%s: calibration converges within %u windows (%u)", run.workload,
            kMaxWindows, windows);
    windows = std::max(2u, std::min(windows, kMaxWindows));
    for (unsigned n = 0; n < (windows - 2) * window; ++n) next_interval(h);

    double worst = 0, sum_error = 0, sum_true = 0;
    unsigned counted = 0;
    for (unsigned n = 0; n < measure; ++n) {
      if (run.transitions && n % 6 == 0) {
        // Move the rails often, alternating between two ratios
        const uint32_t ratio = (n / 6) % 2 ? run.ratio + 40 : run.ratio - 20;
        env.cfg.request.assign(kNumCores, ratio);
        for (unsigned c = 0; c < kNumCores; ++c) {
          env.write(LM_LIM_CORE(c), (cfg.temp_limit[c] & 0x3FF) | ((cfg.core_max[c] & 0xFF) << 16) |
                                        ((ratio & 0xFF) << 24));
        }
        env.write(LM_COMMIT, 1);
      }
      next_interval(h);
      // The estimate published at this tick covers the interval that ended
      // at the previous tick.
      const uint32_t estimate = env.read(LM_PM_PKG_POWER) & 0xFFFFFF;
      const auto& records = env.plant->intervals();
      if (!h.check(records.size() >= 2, "plant closed two intervals")) break;
      const double truth = records[records.size() - 2].pkg_nj;
      const double error = 100.0 * (static_cast<double>(estimate) - truth) / truth;
      worst = std::max(worst, std::fabs(error));
      sum_error += error;
      sum_true += truth;
      ++counted;
    }
    worst_all = std::max(worst_all, worst);
    char line[200];
    std::snprintf(line, sizeof(line), "%-10s %14u   %9u   %12.0f   %13.2f   %12.2f   0x%04x", run.workload,
                  windows * window, counted, sum_true / std::max(1u, counted), worst,
                  sum_error / std::max(1u, counted), env.read(LM_PM_RAIL_TEL(0)) >> 16);
    env.report(line);
    h.check(counted == measure, "%s: %u intervals measured", run.workload, counted);
    h.check(worst <= 3.0, "%s: worst interval error %.2f%% within 3%%", run.workload, worst);
  }
  env.report(format("worst over the workload set: %.2f%% of %.0f%% allowed", worst_all, 3.0));
  return env.finish();
}

RegisterTest register_capping("capping", capping);
RegisterTest register_metering("metering", metering);

}  // namespace
}  // namespace lm
