// Capping and metering measurements in closed loop with the plant.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>

#include "lm_regs.h"
#include "top_env.h"

namespace lm {
namespace {

std::string format(const char* pattern, double a, double b) {
  char text[256];
  std::snprintf(text, sizeof(text), pattern, a, b);
  return text;
}

// Steps to the end of the next interval, so the plant has closed one record.
void next_interval(Harness& h) {
  h.step_until([&] { return h.tick(); }, 1 << 17);
  h.step();
}

// CAPPING
int capping(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  TopConfig& cfg = env.cfg;
  cfg.ctrl = kEnBlock | kEnDroop | kEnTherm | kEnPmeter | kEnCal | kEnLimit | kEnAlloc | kEnVfseq;
  const double limit = 250000.0;  // nJ per interval, 250 W
  cfg.sust_limit = static_cast<uint32_t>(limit);
  cfg.burst_limit = static_cast<uint32_t>(1.2 * limit);
  cfg.sust_shift = 10;
  cfg.burst_shift = 5;
  cfg.trim_range = static_cast<uint32_t>(0.02 * limit);
  cfg.request.assign(kNumCores, 164);
  cfg.floor.assign(kNumCores, 40);
  cfg.temp_limit.assign(kNumCores, 960);
  if (!env.bring_up(cfg.ctrl)) return env.finish();

  Workload heavy, light;
  if (!env.load_workload("vector", heavy) || !env.load_workload("idle", light)) return env.finish();
  env.plant->set_workload(&heavy);
  const Workload* current = &heavy;

  // Burst window over the plant's true power
  const unsigned quick = args.full ? 1 : 4;
  double burst_ewma = 0;
  double burst_peak = 0;
  bool burst_primed = false;
  auto interval_power = [&]() {
    next_interval(h);
    const double power = env.plant->intervals().back().pkg_nj;
    if (!burst_primed) {
      burst_ewma = power;
      burst_primed = true;
    }
    burst_ewma += (power - burst_ewma) / 32.0;
    burst_peak = std::max(burst_peak, burst_ewma);
    return power;
  };

  struct Phase {
    const char* name;
    double limit;
    const Workload* workload;
    unsigned intervals;
  };
  const Phase phases[] = {
      {"initial", limit, &heavy, 800 / quick},
      {"limit down 10%", 0.9 * limit, &heavy, 600 / quick},
      {"limit up 10%", limit, &heavy, 600 / quick},
      {"light workload", limit, &light, 300 / quick},
      {"workload step to heavy", limit, &heavy, 600 / quick},
  };

  env.report("Capping, sustained window 2^10 intervals, burst window 2^5, burst limit 1.2 x sustained");
  env.report("phase                    limit nJ   settle us   mean nJ   error %   peak burst / limit");
  bool pass = true;
  double demand = 0;
  for (const Phase& phase : phases) {
    if (phase.limit != static_cast<double>(cfg.sust_limit)) {
      cfg.sust_limit = static_cast<uint32_t>(phase.limit);
      cfg.burst_limit = static_cast<uint32_t>(1.2 * phase.limit);
      cfg.trim_range = static_cast<uint32_t>(0.02 * phase.limit);
      env.write(LM_LIM_SUST_LIMIT, cfg.sust_limit);
      env.write(LM_LIM_BURST_LIMIT, cfg.burst_limit);
      env.write(LM_LIM_TRIM_RANGE, cfg.trim_range);
      env.commit();
    }
    // A workload change reaches the cores one after another over about two
    // intervals, as a job spreading over the package would. A change on every
    // core in the same cycle is a current step the fast path cannot cover.
    if (phase.workload != current) {
      for (unsigned c = 0; c < kNumCores; ++c) {
        env.plant->set_core_workload(c, phase.workload);
        h.step(32);
      }
      env.plant->set_workload(phase.workload);
      current = phase.workload;
    }
    burst_peak = 0;

    std::vector<double> power;
    for (unsigned n = 0; n < phase.intervals; ++n) power.push_back(interval_power());

    // Settling: from the step until the 8-interval mean stays within 2%
    unsigned settled_at = phase.intervals;
    for (unsigned n = phase.intervals; n >= 8; --n) {
      double mean8 = 0;
      for (unsigned k = n - 8; k < n; ++k) mean8 += power[k];
      mean8 /= 8.0;
      if (std::fabs(mean8 - phase.limit) > 0.02 * phase.limit) break;
      settled_at = n - 8;
    }
    const unsigned from =
        settled_at < phase.intervals ? std::max(settled_at, phase.intervals / 2) : phase.intervals / 2;
    double mean = 0;
    for (unsigned k = from; k < phase.intervals; ++k) mean += power[k];
    mean /= std::max<unsigned>(1, phase.intervals - from);
    const double error = 100.0 * (mean - phase.limit) / phase.limit;
    const double burst_ratio = burst_peak / (1.2 * phase.limit);
    const bool light_phase = phase.workload == &light;
    // The window that first stays in the band ends 8 intervals after it starts.
    const double settle_us = (settled_at + 8) * 1.0;
    char line[200];
    if (light_phase) {
      // Demand is below the limit here, so only the power is reported.
      std::snprintf(line, sizeof(line), "%-24s %9.0f  %10s  %8.0f  %8s   %.3f", phase.name,
                    phase.limit, "-", mean, "-", burst_ratio);
    } else {
      std::snprintf(line, sizeof(line), "%-24s %9.0f  %10.0f  %8.0f  %8.2f   %.3f", phase.name,
                    phase.limit, settle_us, mean, error, burst_ratio);
    }
    env.report(line);
    if (!light_phase) {
      pass &= h.check(std::fabs(error) <= 2.0, "%s: mean power within 2%% (%.2f%%)", phase.name, error);
      if (phase.name != phases[0].name) {
        pass &= h.check(settle_us <= 200.0, "%s: settled in %.0f us", phase.name, settle_us);
      }
      pass &= h.check(burst_ratio < 1.05, "%s: burst window peak %.3f of the burst limit",
                      phase.name, burst_ratio);
    }
  }

  // Demand: the same workload with the limits lifted
  cfg.sust_limit = 0xFFFFFF;
  cfg.burst_limit = 0xFFFFFF;
  env.write(LM_LIM_SUST_LIMIT, cfg.sust_limit);
  env.write(LM_LIM_BURST_LIMIT, cfg.burst_limit);
  env.commit();
  env.plant->set_workload(&heavy);
  for (unsigned n = 0; n < 150; ++n) interval_power();
  for (unsigned n = 0; n < 50; ++n) demand += interval_power() / 50.0;
  env.report(format("demand with the limits lifted: %.0f nJ, %.2f x the limit", demand,
                    demand / limit));
  h.check(demand >= 1.5 * limit, "workload demand at least 1.5 x the limit (%.2f)", demand / limit);
  env.report(pass ? "capping targets met" : "capping targets missed");
  return env.finish();
}

// METERING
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
  const unsigned calibrate = 96 / quick;
  const unsigned measure = 64 / quick;

  env.report("Metering, worst interval error of the package estimate against the plant");
  env.report("workload   intervals   mean true nJ   worst error %   mean error %");
  double worst_all = 0;
  for (const Run& run : runs) {
    Workload workload;
    if (!env.load_workload(run.workload, workload)) continue;
    env.plant->set_workload(&workload);
    env.set_requests(std::vector<uint32_t>(kNumCores, run.ratio));
    for (unsigned n = 0; n < calibrate; ++n) next_interval(h);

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
      if (records.size() < 2) continue;
      const double truth = records[records.size() - 2].pkg_nj;
      const double error = 100.0 * (static_cast<double>(estimate) - truth) / truth;
      worst = std::max(worst, std::fabs(error));
      sum_error += error;
      sum_true += truth;
      ++counted;
    }
    worst_all = std::max(worst_all, worst);
    char line[200];
    std::snprintf(line, sizeof(line), "%-10s %10u   %12.0f   %13.2f   %12.2f", run.workload, counted,
                  sum_true / std::max(1u, counted), worst, sum_error / std::max(1u, counted));
    env.report(line);
    h.check(worst <= 3.0, "%s: worst interval error %.2f%% within 3%%", run.workload, worst);
  }
  env.report(format("worst over the workload set: %.2f%% of %.0f%% allowed", worst_all, 3.0));
  return env.finish();
}

RegisterTest register_capping("capping", capping);
RegisterTest register_metering("metering", metering);

}  // namespace
}  // namespace lm
