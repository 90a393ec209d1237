#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <string>

#include "lm_regs.h"
#include "top_env.h"
#include "top_newunits.h"

namespace lm {
namespace {

constexpr uint32_t kStepRatio = 120;

// Largest activity scale of the vector workload, stepped onto every core in
// one cycle from idle, that make current_step found covered. The test steps
// up to it.
constexpr double kCoveredScale = 0.92;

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

  // Scales in steps of 0.02 from a covered one upward, each stepped five
  // times. The figure is the largest scale below the first one with any
  // failure, because the edge is noisy.
  const unsigned repeats = args.full ? 5 : 1;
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
  for (double fraction : {0.5, 0.75, 0.9, 1.0, 1.0, 1.0}) {
    const StepResult result = step(env, idle, heavy, fraction * kCoveredScale);
    h.note("scale %.2f: %.1f A per rail, %llu failures", fraction * kCoveredScale, result.rail_amps,
           static_cast<unsigned long long>(result.failures));
    h.check(result.failures == 0, "step of %.1f A per rail covered", result.rail_amps);
  }
  return env.finish();
}

// WHOLE-RAIL FREQUENCY INCREASES
// Every core under the compute workload climbs from the lowest ratio to 140,
// at bring-up and then three more times, with the sequencer's reset pacing
// of increases. The vector workload at that ratio holds every rail in
// level-1 droop at the reset guardband, and the last core of each rail then
// never climbs, so the compute workload is used.
int stagger_switch(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  Workload heavy;
  if (!env.load_workload("compute", heavy)) return env.finish();
  env.plant->set_clk_mode(ClkMode::kSwitch);
  env.plant->set_workload(&heavy);
  const uint32_t lowest = env.cfg.tables[0].ratio[0];
  const uint32_t top = 140;
  env.cfg.request.assign(kNumCores, top);
  if (!env.bring_up(kEnBlock | kEnDroop | kEnTherm | kEnVfseq | kEnAlloc)) return env.finish();
  const uint32_t stagger = env.read(LM_VF_STAGGER);
  h.note("VF_STAGGER 0x%08x: spacing %u, step %u", stagger, stagger & 0xFFFF, (stagger >> 16) & 0xFF);
  if (!h.check(env.wait_settled(600000), "every core at ratio %u after bring-up", top)) {
    for (unsigned c = 0; c < kNumCores; ++c) {
      if (env.checker->exposure(c) != top || h.out().lm_clk_req[c]) {
        h.note("core %u at %u, request %u, CORE_FLAGS 0x%02x, %.1f C", c, env.checker->exposure(c),
               h.out().lm_clk_req[c], env.read(LM_CORE_FLAGS(c)), env.plant->temperature_c(c));
      }
    }
  }
  h.check(env.plant->timing_failures() == 0, "no timing failure through bring-up (%llu)",
          static_cast<unsigned long long>(env.plant->timing_failures()));

  for (unsigned n = 0; n < 3; ++n) {
    env.set_requests(std::vector<uint32_t>(kNumCores, lowest));
    h.check(env.wait_settled(400000), "every core down at ratio %u", lowest);
    h.step(5000);
    env.set_requests(std::vector<uint32_t>(kNumCores, top));
    h.check(env.wait_settled(600000), "every core back up at ratio %u", top);
    h.step(5000);
  }
  h.check(env.plant->timing_failures() == 0, "no timing failure in the increases (%llu)",
          static_cast<unsigned long long>(env.plant->timing_failures()));
  return env.finish();
}

// CLIMB UNDER HELD DROOP
// Every core under the vector workload climbs from the lowest ratio to 140
// and then to 164, with switching clock generators and lm_agb on at its
// reset configuration. At the reset guardband the vector workload holds
// every rail in level-1 droop, which holds every increase. The residency
// rule of lm_agb then steps the offset up once per window until the droop
// ends, so every core must reach its target within the bound of the V-F
// sequencer document (Increases under held droop).
constexpr int32_t kClimbFuseMax = 16;
constexpr int32_t kClimbFuseMin = -12;

int climb_vector(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  Workload heavy;
  if (!env.load_workload("vector", heavy)) return env.finish();
  for (unsigned r = 0; r < kNumRails; ++r) {
    env.fuse_agb_max[r] = kClimbFuseMax;
    env.fuse_agb_min[r] = kClimbFuseMin;
  }
  env.plant->set_clk_mode(ClkMode::kSwitch);
  env.plant->set_workload(&heavy);
  const uint32_t lowest = env.cfg.tables[0].ratio[0];
  env.cfg.request.assign(kNumCores, lowest);
  if (!env.bring_up(kEnBlock | kEnDroop | kEnTherm | kEnVfseq | kEnAlloc | kEnAgb)) return env.finish();
  if (!h.check(env.wait_settled(400000), "every core at ratio %u after bring-up", lowest)) return env.finish();

  // Window and step of the reset configuration
  const uint32_t agb_window = env.read(LM_AGB_WINDOW);
  const uint64_t window = agb_window & LM_AGB_WINDOW_WINDOW_MASK;
  const uint64_t step = (agb_window & LM_AGB_WINDOW_STEP_MASK) >> LM_AGB_WINDOW_STEP_SHIFT;
  const uint64_t window_cycles = window * env.cfg.interval_cycles;

  // Quiet windows at the lowest ratio bring the offset down from the fused
  // maximum before the climb.
  h.step(24 * window_cycles);
  for (const uint32_t top : {140u, 164u}) {
    int32_t lowest_offset = kClimbFuseMax;
    for (unsigned r = 0; r < kNumRails; ++r) {
      const int32_t offset = static_cast<int8_t>(env.read(LM_AGB_RAIL(r)) & LM_AGB_RAIL_OFFSET_MASK);
      lowest_offset = std::min(lowest_offset, offset);
    }
    // Bound: the windows that take the offset to the fused maximum, one more
    // for the window in progress, and the climb itself at the reset pacing.
    const uint64_t steps = step == 0 ? 0 : (kClimbFuseMax - lowest_offset + step - 1) / step;
    const uint32_t stagger = env.read(LM_VF_STAGGER);
    const uint64_t climb = static_cast<uint64_t>(kCoresPerRail) * ((stagger & 0xFFFF) + 2) *
                           ((top - lowest + ((stagger >> 16) & 0xFF) - 1) / ((stagger >> 16) & 0xFF));
    const uint64_t bound = (steps + 1) * window_cycles + climb + 20000;
    h.note("climb to %u: lowest offset %d, %llu steps, bound %llu cycles", top, lowest_offset,
           static_cast<unsigned long long>(steps), static_cast<unsigned long long>(bound));

    const uint64_t failures = env.plant->timing_failures();
    const uint64_t begin = h.cycle();
    env.set_requests(std::vector<uint32_t>(kNumCores, top));
    std::vector<uint64_t> reached(kNumCores, 0);
    unsigned left = kNumCores;
    // The climb is followed to twice the bound, so a miss reports its time.
    uint64_t next_note = 0;
    while (left > 0 && h.cycle() - begin <= 2 * bound) {
      h.step(256);
      for (unsigned c = 0; c < kNumCores; ++c) {
        if (reached[c] == 0 && env.checker->exposure(c) == top) {
          reached[c] = h.cycle() - begin;
          --left;
        }
      }
      if (h.cycle() - begin >= next_note) {
        next_note += window_cycles;
        uint32_t lowest_ratio = top;
        for (unsigned c = 0; c < kCoresPerRail; ++c) lowest_ratio = std::min(lowest_ratio, env.checker->exposure(c));
        h.note("rail 0 after %llu cycles: offset %d, RAIL_FLAGS 0x%02x, acked code %u, lowest ratio %u",
               static_cast<unsigned long long>(h.cycle() - begin),
               static_cast<int8_t>(env.read(LM_AGB_RAIL(0)) & LM_AGB_RAIL_OFFSET_MASK), env.read(LM_RAIL_FLAGS(0)),
               env.checker->acked_code(0), lowest_ratio);
      }
    }
    uint64_t last = 0;
    for (unsigned c = 0; c < kNumCores; ++c) {
      if (reached[c] == 0) {
        h.note("core %u at %u, CORE_FLAGS 0x%02x", c, env.checker->exposure(c), env.read(LM_CORE_FLAGS(c)));
      }
      last = std::max(last, reached[c]);
    }
    h.check(left == 0 && last <= bound, "every core at ratio %u within %llu cycles (last %llu, %u left)", top,
            static_cast<unsigned long long>(bound), static_cast<unsigned long long>(last), left);
    for (unsigned r = 0; r < kNumRails; ++r) {
      const uint32_t steps_word = env.read(LM_AGB_RAIL_STEPS(r));
      h.note("rail %u: offset %d, steps up %u down %u", r,
             static_cast<int8_t>(env.read(LM_AGB_RAIL(r)) & LM_AGB_RAIL_OFFSET_MASK), steps_word & 0xFFFF,
             steps_word >> 16);
    }
    h.check(env.plant->timing_failures() == failures, "no timing failure in the climb to %u (%llu)", top,
            static_cast<unsigned long long>(env.plant->timing_failures() - failures));
    h.step(4 * window_cycles);
  }
  return env.finish();
}

RegisterTest register_current_step("current_step", current_step);
RegisterTest register_climb_vector("climb_vector", climb_vector);
RegisterTest register_stagger_switch("stagger_switch", stagger_switch);
RegisterTest register_current_step_short("current_step_short", current_step_short);

}  // namespace
}  // namespace lm
