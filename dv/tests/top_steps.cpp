// All-core current steps and frequency increases with switching clock generators.
#include <algorithm>
#include <cstdio>
#include <string>

#include "lm_regs.h"
#include "top_env.h"

namespace lm {
namespace {

constexpr uint32_t kStepRatio = 120;

// Largest activity scale of the vector workload, stepped onto every core in
// one cycle from idle, that make current_step found covered. The test steps
// up to it.
constexpr double kCoveredScale = 0.96;

struct StepResult {
  double rail_amps = 0;  // demanded step per rail
  uint64_t failures = 0;
};

// Step per rail that the cores demand, from bench runs of a copy of the die
// at the rails' code and temperature, so that the block's own throttle does
// not shrink it.
double demanded_rail_amps(TopEnv& env, const Workload& idle, const Workload& heavy, double scale) {
  Plant bench(env.h, env.params, env.params.silicon_seed);
  bench.set_bench_accuracy(0.0);
  const double mv = env.checker->acked_code(0) * 5.0;
  const double temp = env.plant->temperature_c(0);
  const Plant::BenchReading low = bench.bench(mv, kStepRatio, temp, &idle, 2000);
  bench.set_activity_scale(scale);
  const Plant::BenchReading high = bench.bench(mv, kStepRatio, temp, &heavy, 2000);
  double sum = 0;
  for (unsigned r = 0; r < kNumRails; ++r) sum += high.rail_amps[r] - low.rail_amps[r];
  return sum / kNumRails;
}

bool start(TopEnv& env, Workload& idle, Workload& heavy) {
  if (!env.load_workload("idle", idle) || !env.load_workload("vector", heavy)) return false;
  env.plant->set_clk_mode(ClkMode::kSwitch);
  env.cfg.request.assign(kNumCores, kStepRatio);
  if (!env.bring_up(kEnBlock | kEnDroop | kEnTherm | kEnVfseq | kEnAlloc)) return false;
  env.plant->set_workload(&idle);
  if (!env.h.check(env.wait_settled(400000), "settled at ratio %u", kStepRatio)) return false;
  env.h.step(20000);
  return true;
}

// Every core goes from idle to the scaled vector workload in the same cycle,
// holds it, and comes back the same way.
StepResult step(TopEnv& env, const Workload& idle, const Workload& heavy, double scale) {
  Harness& h = env.h;
  StepResult result;
  result.rail_amps = demanded_rail_amps(env, idle, heavy, scale);
  const uint64_t failures = env.plant->timing_failures();
  for (unsigned c = 0; c < kNumCores; ++c) {
    env.plant->set_core_workload(c, &heavy);
    env.plant->set_core_scale(c, scale);
  }
  h.step(3000);
  for (unsigned c = 0; c < kNumCores; ++c) {
    env.plant->set_core_workload(c, nullptr);
    env.plant->set_core_scale(c, 1.0);
  }
  h.step(4000);
  result.failures = env.plant->timing_failures() - failures;
  return result;
}

// MEASUREMENT
int current_step(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.checker->set_timing_check(false);
  Workload idle, heavy;
  if (!start(env, idle, heavy)) return env.finish();

  // Scales in steps of 0.02 from a covered one upward, each stepped three
  // times. The figure is the largest scale below the first one with any
  // failure, because the edge is noisy.
  const unsigned repeats = args.full ? 3 : 1;
  double covered = 0.0, failing = 0.0;
  StepResult covered_step;
  for (double scale = 0.70; scale <= 1.5001 && failing == 0.0; scale += 0.02) {
    StepResult worst;
    for (unsigned n = 0; n < repeats; ++n) {
      const StepResult trial = step(env, idle, heavy, scale);
      worst.rail_amps = trial.rail_amps;
      worst.failures += trial.failures;
    }
    h.note("scale %.2f: %.1f A per rail, %llu failures in %u steps", scale, worst.rail_amps,
           static_cast<unsigned long long>(worst.failures), repeats);
    if (worst.failures == 0) {
      covered = scale;
      covered_step = worst;
    } else {
      failing = scale;
    }
  }

  env.report("All-core current step from idle in one cycle, switching clock generators, ratio 120");
  char line[200];
  std::snprintf(line, sizeof(line),
                "largest covered: scale %.2f of the vector workload, %.1f A per rail, %.0f A in all",
                covered, covered_step.rail_amps, covered_step.rail_amps * kNumRails);
  env.report(line);
  std::snprintf(line, sizeof(line), "first failing: scale %.2f", failing);
  env.report(failing == 0.0 ? "no failing step up to scale 1.50" : line);
  h.check(covered > 0.0, "some step is covered");
  return env.finish();
}

// TEST UP TO THE MEASURED STEP
int current_step_short(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  Workload idle, heavy;
  if (!start(env, idle, heavy)) return env.finish();
  for (double fraction : {0.5, 0.75, 0.9, 1.0}) {
    const StepResult result = step(env, idle, heavy, fraction * kCoveredScale);
    h.note("scale %.2f: %.1f A per rail, %llu failures", fraction * kCoveredScale, result.rail_amps,
           static_cast<unsigned long long>(result.failures));
    h.check(result.failures == 0, "step of %.1f A per rail covered", result.rail_amps);
  }
  return env.finish();
}

RegisterTest register_current_step("current_step", current_step);
RegisterTest register_current_step_short("current_step_short", current_step_short);

}  // namespace
}  // namespace lm
