#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <vector>

#include "lm_regs.h"
#include "top_env.h"

namespace lm {
namespace {

constexpr uint32_t kMeterOff = kEnBlock | kEnTherm | kEnVfseq | kEnAlloc | kEnDroop;
constexpr uint32_t kMeterOn = kMeterOff | kEnPmeter | kEnCal;

uint32_t refresh_pass() { return 6 * kNumCores + 11; }

uint32_t reset_base_shift() {
  return (LM_SNS_CTRL_RESET(kNumCores) & LM_SNS_CTRL_BASE_SHIFT_MASK) >> LM_SNS_CTRL_BASE_SHIFT_SHIFT;
}

// Common setup of the own-drop tests
bool setup_own_drop(TopEnv& env, Workload& idle, Workload& vector) {
  reset_level1(env.cfg);
  env.cfg.base_shift = reset_base_shift();
  // The warm-up at the reset base_shift lasts at least 2^(base_shift + 2)
  // updates, several stuck windows at 4 cores. At six bits the plant's noise
  // is a tenth of a code, so a quiet sensor would read as stuck and go bad
  // before it is warm.
  if (kSensorW <= 6) env.cfg.stuck_window = 0;
  env.cfg.request.assign(kNumCores, 100);
  env.program_own_drop();
  return env.h.check(env.load_workload("idle", idle) && env.load_workload("vector", vector), "workloads loaded");
}

// Level-2 assert threshold of a sensor from its baseline read back and a
// need, as the Fast path document writes it
int64_t level2_threshold(TopEnv& env, unsigned core, int64_t need) {
  const int64_t baseline = static_cast<int32_t>(env.read(LM_SNS_BASELINE(core)));
  const int64_t sum = baseline + static_cast<int64_t>(env.cfg.k_gain[rail_of_core(core)]) *
                                     (need + env.cfg.margin_set[1]);
  const int64_t value = sum >= 0 ? sum / 256 : -((-sum + 255) / 256);
  return std::max<int64_t>(0, std::min<int64_t>(value, 1 << kSensorW));
}

std::vector<int64_t> rail_needs(TopEnv& env) {
  std::vector<int64_t> need(kNumRails);
  for (unsigned r = 0; r < kNumRails; ++r) need[r] = env.read(LM_VF_RAIL_NEED(r)) & 0xFF;
  return need;
}

std::vector<int64_t> level2_thresholds(TopEnv& env, const std::vector<int64_t>& need) {
  std::vector<int64_t> thresholds(kNumCores);
  for (unsigned c = 0; c < kNumCores; ++c) thresholds[c] = level2_threshold(env, c, need[rail_of_core(c)]);
  return thresholds;
}

// Lowest and highest level-2 threshold of every sensor, read once an
// interval
struct ThresholdRange {
  std::vector<int64_t> low = std::vector<int64_t>(kNumCores, 1 << 30);
  std::vector<int64_t> high = std::vector<int64_t>(kNumCores, -(1 << 30));
};

ThresholdRange sample_thresholds(TopEnv& env, const std::vector<int64_t>& need, unsigned intervals) {
  ThresholdRange range;
  for (unsigned n = 0; n < intervals; ++n) {
    env.h.step(env.cfg.interval_cycles);
    const std::vector<int64_t> now = level2_thresholds(env, need);
    for (unsigned c = 0; c < kNumCores; ++c) {
      range.low[c] = std::min(range.low[c], now[c]);
      range.high[c] = std::max(range.high[c], now[c]);
    }
  }
  return range;
}

// Own drop in use, u4.4 codes, and its valid bit
struct OwnDrop {
  uint32_t drop = 0;
  bool valid = false;
};

OwnDrop read_own(TopEnv& env, unsigned core) {
  const uint32_t word = env.read(LM_SNS_OWN_DROP(core));
  return OwnDrop{(word & LM_SNS_OWN_DROP_DROP_MASK) >> LM_SNS_OWN_DROP_DROP_SHIFT,
                 (word & LM_SNS_OWN_DROP_VALID_MASK) != 0};
}

// Sets CTRL through the shadow copy and an apply
void set_enables(TopEnv& env, uint32_t ctrl) {
  env.cfg.ctrl = ctrl;
  env.write(LM_CTRL, ctrl);
  env.commit();
}

uint64_t stretched_core_cycles(const Plant& plant) {
  uint64_t total = 0;
  for (uint64_t cycles : plant.rail_stretch_cycles()) total += cycles;
  return total;
}

bool rail_stretched(Harness& h, unsigned rail) {
  for (unsigned i = 0; i < kCoresPerRail; ++i) {
    if (h.out().lm_core_stretch[rail * kCoresPerRail + i] != 0) return true;
  }
  return false;
}

// One droop from an extra load pulse on a rail, 48 cycles long. Records the
// depth of the deepest sensor below its quiet code, whether a sensor went
// below the given level-2 thresholds and whether a core of the rail
// stretched.
struct Droop {
  double depth = 0;
  int64_t below = -(1 << 30);  // codes below the threshold, deepest sensor
  bool crossed = false;
  bool stretched = false;
};

Droop inject_droop(TopEnv& env, unsigned rail, double amps, const std::vector<int64_t>& thresholds) {
  Harness& h = env.h;
  std::vector<double> quiet(kCoresPerRail, 0.0), lowest(kCoresPerRail, 1e9);
  for (unsigned k = 0; k < 16; ++k) {
    h.step();
    for (unsigned i = 0; i < kCoresPerRail; ++i) quiet[i] += env.plant->sensor_code(rail * kCoresPerRail + i) / 16.0;
  }
  Droop droop;
  env.plant->set_rail_extra_current(rail, amps, 5.0);
  for (unsigned k = 0; k < 64; ++k) {
    if (k == 48) env.plant->set_rail_extra_current(rail, 0.0, 5.0);
    h.step();
    droop.stretched |= rail_stretched(h, rail);
    for (unsigned i = 0; i < kCoresPerRail; ++i) {
      const unsigned c = rail * kCoresPerRail + i;
      const uint32_t code = env.plant->sensor_code(c);
      lowest[i] = std::min<double>(lowest[i], code);
      droop.below = std::max(droop.below, thresholds[c] - static_cast<int64_t>(code));
    }
  }
  for (unsigned i = 0; i < kCoresPerRail; ++i) droop.depth = std::max(droop.depth, quiet[i] - lowest[i]);
  droop.crossed = droop.below > 0;
  return droop;
}

// METER DISABLED AT IDLE
// The reference run has the meter on: the cores idle, then run the vector
// workload for 100 intervals, and the level-2 thresholds at the need are
// read over the last 8. The cores then idle again for 100 intervals, the
// meter is disabled, and after 24 more intervals the cores run the vector
// workload again. With the meter off every core takes its rail's
// worst-case drop (Fast path, Own drop), here the largest drop of the bench
// characterization rather than the reset value, so after 100 intervals every
// level-2 threshold is at or above the highest value of the reference run.
// Droops are then injected on every rail, each sized to take a sensor just
// below its reference threshold, and every one must be stretched with no
// timing failure.
int owndrop_meter_off(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  Workload idle, vector;
  if (!setup_own_drop(env, idle, vector)) return env.finish();
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.note("rail %u: own_gain %u, own_worst %u/16 codes", r, env.cfg.own_gain[r], env.cfg.own_worst[r]);
  }
  if (!env.bring_up(kMeterOn)) return env.finish();
  env.plant->set_workload(&idle);
  h.check(env.wait_settled(400000), "settled at ratio 100");
  h.step(24 * env.cfg.interval_cycles);
  const uint64_t failures = env.plant->timing_failures();

  // Reference with the meter on
  env.plant->set_workload(&vector);
  h.step(92 * env.cfg.interval_cycles);
  const std::vector<int64_t> need = rail_needs(env);
  const uint64_t stretch_on = stretched_core_cycles(*env.plant);
  const ThresholdRange on = sample_thresholds(env, need, 8);
  const double share_on = static_cast<double>(stretched_core_cycles(*env.plant) - stretch_on) /
                          (8.0 * env.cfg.interval_cycles * kNumCores);
  unsigned valid_on = 0;
  uint32_t own_low = 255, own_high = 0;
  for (unsigned c = 0; c < kNumCores; ++c) {
    const OwnDrop own = read_own(env, c);
    valid_on += own.valid;
    own_low = std::min(own_low, own.drop);
    own_high = std::max(own_high, own.drop);
  }
  h.note("meter on, vector workload: own drop %u/16 to %u/16 codes", own_low, own_high);
  h.check(valid_on == kNumCores, "every core's own-drop estimate valid with the meter on (%u of %u)", valid_on,
          kNumCores);

  // Meter disabled at idle
  env.plant->set_workload(&idle);
  h.step(100 * env.cfg.interval_cycles);
  set_enables(env, kMeterOff);
  h.step(refresh_pass());
  unsigned worst_in_use = 0;
  for (unsigned c = 0; c < kNumCores; ++c) {
    const OwnDrop own = read_own(env, c);
    worst_in_use += !own.valid && own.drop == env.cfg.own_worst[rail_of_core(c)];
  }
  h.check(worst_in_use == kNumCores, "every core takes its rail's worst-case drop with the meter off (%u of %u)",
          worst_in_use, kNumCores);
  h.step(24 * env.cfg.interval_cycles);

  env.plant->set_workload(&vector);
  h.step(92 * env.cfg.interval_cycles);
  h.check(rail_needs(env) == need, "needs unchanged between the two runs");
  const uint64_t stretch_off = stretched_core_cycles(*env.plant);
  const ThresholdRange off = sample_thresholds(env, need, 8);
  const double share_off = static_cast<double>(stretched_core_cycles(*env.plant) - stretch_off) /
                           (8.0 * env.cfg.interval_cycles * kNumCores);
  h.note("stretched share of the core cycles on the vector workload, %.2f%% with the meter on, %.2f%% off",
         100.0 * share_on, 100.0 * share_off);
  unsigned below = 0;
  for (unsigned c = 0; c < kNumCores; ++c) {
    h.note("core %u: level-2 threshold %lld to %lld with the meter off, %lld to %lld with it on", c,
           static_cast<long long>(off.low[c]), static_cast<long long>(off.high[c]),
           static_cast<long long>(on.low[c]), static_cast<long long>(on.high[c]));
    if (off.low[c] < on.high[c]) ++below;
    h.check(off.low[c] >= on.high[c],
            "core %u: level-2 threshold with the meter off at or above its value with the meter on (%lld, %lld)", c,
            static_cast<long long>(off.low[c]), static_cast<long long>(on.high[c]));
  }
  h.note("%u of %u level-2 thresholds below their value with the meter on", below, kNumCores);

  // Droops, the first of each rail a probe at 50 A
  unsigned droops = 0, crossed = 0, stretched = 0;
  for (unsigned r = 0; r < kNumRails; ++r) {
    double least = 1e9;
    for (unsigned i = 0; i < kCoresPerRail; ++i) {
      const unsigned c = r * kCoresPerRail + i;
      double quiet = 0;
      for (unsigned k = 0; k < 16; ++k) {
        h.step();
        quiet += env.plant->sensor_code(c) / 16.0;
      }
      least = std::min(least, quiet - static_cast<double>(on.high[c]));
    }
    // Each droop is rescaled from the depth of the one before, since the
    // depth is not linear in the pulse once a stretch cuts the load
    double amps = 50.0;
    for (unsigned n = 0; n < 4; ++n) {
      const Droop droop = inject_droop(env, r, amps, on.high);
      if (n == 0) {
        if (!h.check(droop.depth > 0.5, "rail %u: the probe droop is measurable (%.2f codes)", r, droop.depth)) break;
        h.note("rail %u: probe droop %.2f codes at 50 A, %.2f codes of headroom", r, droop.depth, least);
      } else {
        h.note("rail %u droop %u: %.0f A, %.2f codes deep, %lld codes below the threshold with the meter on, %s", r,
               n, amps, droop.depth, static_cast<long long>(droop.below),
               droop.stretched ? "stretched" : "not stretched");
        ++droops;
        crossed += droop.crossed;
        stretched += droop.stretched;
      }
      if (droop.depth > 0.5) amps = amps * (least + 2.5) / droop.depth;
      h.step(2 * env.cfg.interval_cycles);
    }
  }
  h.note("%u droops, %u below the level-2 thresholds with the meter on, %u stretched", droops, crossed, stretched);
  h.check(droops == 3 * kNumRails && crossed == droops,
          "every droop takes a sensor below its level-2 threshold with the meter on (%u of %u)", crossed, droops);
  h.check(stretched == droops, "every droop stretched (%u of %u)", stretched, droops);
  h.check(env.plant->timing_failures() == failures, "no timing failure (%llu)",
          static_cast<unsigned long long>(env.plant->timing_failures() - failures));
  return env.finish();
}

// LIGHT TO HEAVY STEP WITH THE METER ON
// Every core goes from the idle to the vector workload in one cycle, just
// after a tick, with the meter on and tracking at the reset base_shift. The
// own drop trails the step by two intervals and Vnet takes the IR drop from
// the published telemetry (Fast path, Tracking time constant). Once both
// have landed, every level-2 threshold at the need is within one code of
// its value before the step, and stays so over the next 12 intervals.
int owndrop_workload_step(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  Workload idle, vector;
  if (!setup_own_drop(env, idle, vector)) return env.finish();
  h.note("base_shift %u, time constant %u cycles", env.cfg.base_shift, (6u * kNumCores) << env.cfg.base_shift);
  if (!env.bring_up(kMeterOn)) return env.finish();
  env.plant->set_workload(&idle);
  h.check(env.wait_settled(400000), "settled at ratio 100");
  h.step(24 * env.cfg.interval_cycles);

  const std::vector<int64_t> need = rail_needs(env);
  const std::vector<int64_t> before = level2_thresholds(env, need);
  std::vector<OwnDrop> own_before(kNumCores);
  for (unsigned c = 0; c < kNumCores; ++c) own_before[c] = read_own(env, c);
  const uint64_t failures = env.plant->timing_failures();

  // Step just after a tick, so the interval that the second tick publishes
  // holds the heavy load
  h.check(h.step_to_tick(4 * env.cfg.interval_cycles), "tick before the step");
  h.step(8);
  env.plant->set_workload(&vector);
  const uint64_t step_cycle = h.cycle();
  const uint32_t stamp = env.read(LM_STAMP);

  // Two ticks, and two changes of every rail's published current, of which
  // the second comes from a window that holds the step whole
  std::vector<uint32_t> tel_last(kNumRails);
  std::vector<unsigned> changes(kNumRails, 0);
  for (unsigned r = 0; r < kNumRails; ++r) tel_last[r] = env.read(LM_PM_RAIL_TEL(r)) & LM_PM_RAIL_TEL_CURR_MASK;
  const bool landed_all = h.step_until(
      [&] {
        bool done = ((env.read(LM_STAMP) - stamp) & 0xFFFF) >= 2;
        for (unsigned r = 0; r < kNumRails; ++r) {
          const uint32_t now = env.read(LM_PM_RAIL_TEL(r)) & LM_PM_RAIL_TEL_CURR_MASK;
          if (now != tel_last[r]) {
            tel_last[r] = now;
            ++changes[r];
          }
          done &= changes[r] >= 2;
        }
        return done;
      },
      8 * env.cfg.interval_cycles);
  h.check(landed_all, "two ticks and two telemetry samples on every rail after the step");
  h.note("estimates and telemetry landed %llu cycles after the step",
         static_cast<unsigned long long>(h.cycle() - step_cycle));

  // The pass of the second tick writes every core within 4 + N cycles, and
  // a refresh pass rewrites every threshold
  h.step(4 + kNumCores + 1);
  unsigned landed = 0;
  for (unsigned c = 0; c < kNumCores; ++c) {
    const OwnDrop own = read_own(env, c);
    landed += own.valid && own_before[c].valid && own.drop > own_before[c].drop;
    if (c < 4 || c + 1 == kNumCores) {
      h.note("core %u: own drop %u/16 codes before the step, %u/16 after", c, own_before[c].drop, own.drop);
    }
  }
  h.check(landed == kNumCores, "every core's own-drop estimate rose with the heavy load (%u of %u)", landed,
          kNumCores);
  h.step(refresh_pass());

  const auto compare = [&](const std::vector<int64_t>& now, const char* when) {
    int64_t worst = 0;
    unsigned worst_core = 0;
    for (unsigned c = 0; c < kNumCores; ++c) {
      if (std::llabs(now[c] - before[c]) > std::llabs(worst)) {
        worst = now[c] - before[c];
        worst_core = c;
      }
    }
    h.note("%s: largest level-2 threshold change %lld codes on core %u", when, static_cast<long long>(worst),
           worst_core);
    h.check(std::llabs(worst) <= 1, "%s: level-2 thresholds within one code of their value before the step "
            "(%lld on core %u)", when, static_cast<long long>(worst), worst_core);
  };
  compare(level2_thresholds(env, need), "once the estimates have landed");
  const ThresholdRange later = sample_thresholds(env, need, 12);
  std::vector<int64_t> farthest(kNumCores);
  for (unsigned c = 0; c < kNumCores; ++c) {
    farthest[c] = std::llabs(later.low[c] - before[c]) > std::llabs(later.high[c] - before[c]) ? later.low[c]
                                                                                             : later.high[c];
  }
  compare(farthest, "over the next 12 intervals");
  h.check(rail_needs(env) == need, "needs unchanged through the step");
  h.check(env.plant->timing_failures() == failures, "no timing failure (%llu)",
          static_cast<unsigned long long>(env.plant->timing_failures() - failures));
  return env.finish();
}

// ESTIMATE AGAINST THE PLANT
// Every core runs the vector workload at ratio 100 with the meter on. Over 16
// intervals we average, per core, the estimate read back, the plant's true
// drop across its local resistance, the Fast path formula applied to the
// plant's true core energy and the rail's interval-mean regulator voltage,
// and the number of activity counts that the core returned at full scale.
// The formula on the true energy must give the true drop, which checks the
// gain and the reciprocal scaling against the die. The block's estimate must
// match the true drop unless the core's counts saturated, because the meter
// can only meter the counts that the core returns.
int owndrop_estimate(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.cfg.request.assign(kNumCores, 100);
  Workload vector;
  if (!h.check(env.load_workload("vector", vector), "workload loaded")) return env.finish();
  if (!env.bring_up(kMeterOn)) return env.finish();
  env.plant->set_workload(&vector);
  h.check(env.wait_settled(400000), "settled at ratio 100");
  h.step(24 * env.cfg.interval_cycles);
  h.check(h.step_to_tick(4 * env.cfg.interval_cycles), "tick");

  const unsigned intervals = 16;
  const uint32_t full = (1u << kActW) - 1;
  std::vector<double> true_sum(kNumCores, 0.0), formula_sum(kNumCores, 0.0), est_sum(kNumCores, 0.0);
  std::vector<unsigned> saturated(kNumCores, 0);

  // Mean core current of each interval, latched at its tick, since the
  // register reads below step the harness
  std::vector<double> amps_sum(kNumCores, 0.0), amps_mean(kNumCores, 0.0);
  uint64_t cycles = 0;
  const int watch = h.add_callback(Stage::kChecker, [&](Harness& hh) {
    for (unsigned c = 0; c < kNumCores; ++c) amps_sum[c] += env.plant->core_amps(c);
    ++cycles;
    if (!hh.tick()) return;
    for (unsigned c = 0; c < kNumCores; ++c) {
      amps_mean[c] = amps_sum[c] / static_cast<double>(cycles);
      amps_sum[c] = 0;
    }
    cycles = 0;
  });
  h.step(1);
  h.check(h.step_to_tick(2 * env.cfg.interval_cycles), "first whole interval");
  for (unsigned n = 0; n < intervals; ++n) {
    h.step(1);
    h.check(h.step_to_tick(2 * env.cfg.interval_cycles), "tick %u", n);
    h.step(1);
    const IntervalEnergy energy = env.plant->intervals().back();
    const std::vector<double> amps = amps_mean;
    for (unsigned c = 0; c < kNumCores; ++c) {
      const unsigned r = rail_of_core(c);
      const double vcode = energy.rail_vreg_mv[r] / 5.0;
      true_sum[c] += env.params.local_r_ohm * amps[c] * 1e3 / 5.0 * 16.0;
      formula_sum[c] += energy.core_nj[c] * env.cfg.own_gain[r] / (vcode * 1024.0);
      for (unsigned e = 0; e < kNumEvents; ++e) saturated[c] += env.plant->snapshot_count(c, e) == full;
    }
    for (unsigned c = 0; c < kNumCores; ++c) est_sum[c] += read_own(env, c).drop;
  }
  h.remove_callback(watch);

  unsigned agree = 0, explained = 0;
  double formula_worst = 0, est_worst = 0;
  for (unsigned c = 0; c < kNumCores; ++c) {
    const double truth = true_sum[c] / intervals;
    const double formula = formula_sum[c] / intervals;
    const double est = est_sum[c] / intervals;
    const double counts = static_cast<double>(saturated[c]) / intervals;
    if (c < 4 || c + 1 == kNumCores) {
      h.note("core %u: true drop %.2f/16 codes, formula on the true energy %.2f/16, estimate %.2f/16, "
             "%.1f of %u counts at full scale", c, truth, formula, est, counts, kNumEvents);
    }
    h.check(std::fabs(formula - truth) <= 0.1 * truth,
            "core %u: the formula on the true energy gives the true drop within 10%% (%.2f, %.2f)", c, formula,
            truth);
    formula_worst = std::max(formula_worst, std::fabs(formula - truth) / truth);
    est_worst = std::max(est_worst, std::fabs(est - truth) / truth);
    const bool close = std::fabs(est - truth) <= 0.15 * truth + 0.5;
    agree += close;
    explained += !close && saturated[c] > 0;
    h.check(close || saturated[c] > 0,
            "core %u: estimate within 15%% of the true drop, or its counts saturated (%.2f, %.2f, %u)", c, est,
            truth, saturated[c]);
  }
  h.note("%u of %u estimates within 15%% of the true drop, %u short with saturated counts", agree, kNumCores,
         explained);
  h.note("largest error against the true drop: formula %.1f%%, estimate %.1f%%", 100.0 * formula_worst,
         100.0 * est_worst);
  if (env.reference) {
    h.note("model: %llu register reads not predicted",
           static_cast<unsigned long long>(env.reference->unchecked_reads()));
  }
  return env.finish();
}

RegisterTest register_meter_off("owndrop_meter_off", owndrop_meter_off);
RegisterTest register_step("owndrop_workload_step", owndrop_workload_step);
RegisterTest register_estimate("owndrop_estimate", owndrop_estimate);

}  // namespace
}  // namespace lm
