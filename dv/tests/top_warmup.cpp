// Baselines taken during a droop, then random droops after the warm-up.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "lm_regs.h"
#include "top_env.h"

namespace lm {
namespace {

// DIE AND SENSORS
// Sensor code = b + g (V - 90) with V the die voltage in codes, b drawn per
// sensor and g the gain of the run. The die meets timing up to the table's
// fmax at V.
constexpr double kSensorZero = 90.0;
constexpr double kOffsetLow = 2.0;
constexpr double kOffsetHigh = 4.0;
constexpr double kSensorNoise = 0.3;  // codes rms
constexpr double kSlewCodes = 0.1;  // regulator, codes per cycle
constexpr double kEdgeCodes = 0.5;  // droop fall and rise, codes per cycle

// STIMULUS
constexpr uint32_t kRatioLow = 20;
constexpr uint32_t kRatioHigh = 60;
constexpr double kFirstDepthLow = 10.0;
constexpr double kFirstDepthHigh = 30.0;
constexpr unsigned kFirstStayLow = 400;
constexpr unsigned kFirstStayHigh = 800;
constexpr double kDepthLow = 2.0;
constexpr double kDepthHigh = 31.0;
constexpr unsigned kHoldLow = 0;
constexpr unsigned kHoldHigh = 400;
constexpr unsigned kGapLow = 100;
constexpr unsigned kGapHigh = 1500;

// RUN
constexpr unsigned kWarmPoll = 240;
constexpr uint64_t kPass = 6 * kNumCores;  // cycles between visits of a sensor

struct WarmupRun {
  const char* name;
  double sensor_gain;  // codes per voltage code
  uint32_t k_gain;  // the same in u2.8
  int32_t margin_set;  // level 2 above need
  int32_t margin_rel;
  unsigned after_apply;  // cycles of the first droop left after the apply, at least
  int later_shift;  // base_shift of the next apply, or -1 for none
  uint64_t droop_cycles;
};

// The 4 x 1 die, level 2 above need by the sensor resolution and three
// cycles of fall
constexpr WarmupRun kDroopRun = {"warmup_droop", 0.4, 102, 10, 11, 100, -1, 50000};

// The 32 x 4 die, whose sensors move 1.77 codes per voltage code, with
// level 2 at 11 and 12 codes above need. Firmware raises base_shift from 6 to
// 8 in the apply after the intake enable, while every sensor warms up from a baseline taken in the droop. The
// first droop outlasts the apply by a pass of 192 cycles and the visit
// latency, so that sensor 31 takes its baseline in it too.
constexpr WarmupRun kShiftRaiseRun = {"warmup_shift_raise", 1.77, 453, 11, 12, 240, 8, 50000};

// Least warm-up count at a shift, and the count loaded at admission
// (Fast path, Shared datapath)
uint64_t warm_floor(uint32_t shift) { return uint64_t(1) << (shift + 2); }
uint64_t warm_count(uint32_t shift, uint32_t warmup) { return std::max<uint64_t>(warmup, warm_floor(shift)); }

// Threshold as Fast path (Shared datapath) forms it, floor by arithmetic shift
uint32_t threshold_of(int64_t baseline, uint32_t k_gain, uint32_t need, int32_t margin) {
  const int64_t sum = baseline + static_cast<int64_t>(k_gain) * (static_cast<int64_t>(need) + margin);
  const int64_t floor = sum >= 0 ? sum / 256 : -((-sum + 255) / 256);
  return static_cast<uint32_t>(std::min<int64_t>(std::max<int64_t>(floor, 0), int64_t(1) << kSensorW));
}

// Sensor registers at their reset values, the level-2 margins and the gains
// of this die apart
void sensor_config(const WarmupRun& run, TopConfig& cfg) {
  const uint32_t ctrl = LM_SNS_CTRL_RESET(kNumCores);
  cfg.vote = (ctrl & LM_SNS_CTRL_VOTE_MASK) >> LM_SNS_CTRL_VOTE_SHIFT;
  cfg.base_shift = (ctrl & LM_SNS_CTRL_BASE_SHIFT_MASK) >> LM_SNS_CTRL_BASE_SHIFT_SHIFT;
  cfg.range_limit = (ctrl & LM_SNS_CTRL_RANGE_LIMIT_MASK) >> LM_SNS_CTRL_RANGE_LIMIT_SHIFT;
  cfg.freeze_max = (LM_SNS_TIME_RESET & LM_SNS_TIME_FREEZE_MAX_MASK) >> LM_SNS_TIME_FREEZE_MAX_SHIFT;
  cfg.warmup = (LM_SNS_TIME_RESET & LM_SNS_TIME_WARMUP_MASK) >> LM_SNS_TIME_WARMUP_SHIFT;
  const uint32_t range = LM_SNS_RANGE_RESET(kSensorW);
  cfg.range_lo = (range & LM_SNS_RANGE_LO_MASK) >> LM_SNS_RANGE_LO_SHIFT;
  cfg.range_hi = (range & LM_SNS_RANGE_HI_MASK) >> LM_SNS_RANGE_HI_SHIFT;
  cfg.stuck_window = (LM_SNS_STUCK_RESET & LM_SNS_STUCK_WINDOW_MASK) >> LM_SNS_STUCK_WINDOW_SHIFT;
  reset_level1(cfg);
  cfg.margin_set[1] = run.margin_set;
  cfg.margin_rel[1] = run.margin_rel;
  std::fill(cfg.sensor_off.begin(), cfg.sensor_off.end(), 0);
  std::fill(cfg.k_gain.begin(), cfg.k_gain.end(), run.k_gain);
  std::fill(cfg.ir_gain.begin(), cfg.ir_gain.end(), 0);
}

VfTable reset_table() {
  VfTable table;
  for (unsigned p = 0; p < 32; ++p) {
    const uint32_t word = LM_VF_TABLE_RESET(p);
    table.ratio[p] = (word & LM_VF_TABLE_RATIO_MASK) >> LM_VF_TABLE_RATIO_SHIFT;
    table.vcode[p] = (word & LM_VF_TABLE_VCODE_MASK) >> LM_VF_TABLE_VCODE_SHIFT;
  }
  return table;
}

// Ideal rails, linear sensors and the reset table as the die's timing
void use_code_die(const WarmupRun& run, TopEnv& env) {
  PlantParams& p = env.params;
  p.ideal_rails = true;
  p.timing_tables.assign(kNumRails, reset_table());
  p.sensor_k = run.sensor_gain;
  p.sensor_offset_spread = 0;
  p.sensor_drift_per_c = 0;
  p.sensor_noise = kSensorNoise;
  p.local_r_ohm = 0;
  // 0.5 mV per cycle of 1.876 ns at every slew setting
  std::fill(p.slew_mv_per_us.begin(), p.slew_mv_per_us.end(), kSlewCodes * 5.0 / (kCyclePs * 1e-6));
  p.vr_ack_delay = 0;
  env.plant.reset(new Plant(env.h, p, env.args.seed));
  env.checker.reset(new PortChecker(env.h, *env.plant));
}

// A core cycle above the table fmax of the die voltage without a stretch
struct Failure {
  uint64_t cycle = 0;
  unsigned core = 0;
  double vdie = 0;
  double ratio = 0;
  uint32_t fmax = 0;
  uint32_t code = 0;
};

// Values of every rail, joined by a slash
template <typename T>
std::string per_rail(const std::vector<T>& values, const char* format) {
  std::string text;
  char item[32];
  for (size_t r = 0; r < values.size(); ++r) {
    std::snprintf(item, sizeof item, format, values[r]);
    text += (r > 0 ? "/" : "") + std::string(item);
  }
  return text;
}

int warmup_run(const WarmupRun& run, const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  TopConfig& cfg = env.cfg;
  use_code_die(run, env);
  env.checker->set_timing_check(false);
  std::mt19937_64 random(args.seed * 6151 + 11);
  auto uniform = [&](double low, double high) { return std::uniform_real_distribution<double>(low, high)(random); };
  auto pick = [&](unsigned low, unsigned high) { return std::uniform_int_distribution<unsigned>(low, high)(random); };
  auto step_to = [&](uint64_t cycle) {
    if (h.cycle() < cycle) h.step(cycle - h.cycle());
  };
  auto set_droop = [&](const std::vector<double>& depth) {
    for (unsigned r = 0; r < kNumRails; ++r) env.plant->set_die_droop(r, depth[r], kEdgeCodes);
  };
  const std::vector<double> no_droop(kNumRails, 0.0);

  std::vector<double> offset(kNumCores);
  for (unsigned c = 0; c < kNumCores; ++c) {
    offset[c] = uniform(kOffsetLow, kOffsetHigh);
    env.plant->set_sensor_offset(c, offset[c] - run.sensor_gain * kSensorZero);
  }

  sensor_config(run, cfg);
  cfg.tables.assign(kNumRails, reset_table());
  cfg.guardband.assign(kNumRails, LM_VF_GUARD_RESET & LM_VF_GUARD_GUARDBAND_MASK);
  cfg.vmin = (LM_VF_VRANGE_RESET & LM_VF_VRANGE_VMIN_MASK) >> LM_VF_VRANGE_VMIN_SHIFT;
  cfg.vmax = (LM_VF_VRANGE_RESET & LM_VF_VRANGE_VMAX_MASK) >> LM_VF_VRANGE_VMAX_SHIFT;
  cfg.boot_vcode = (LM_VF_VRANGE_RESET & LM_VF_VRANGE_BOOT_VCODE_MASK) >> LM_VF_VRANGE_BOOT_VCODE_SHIFT;
  cfg.slew_step = static_cast<uint32_t>(std::lround(kSlewCodes * 65536.0));
  const uint32_t ctrl = kEnBlock | kEnVfseq | kEnAlloc;
  const uint32_t first_shift = cfg.base_shift;

  // BRING-UP WITHOUT THE DROOP RESPONSE
  if (!env.bring_up(ctrl)) return env.finish();
  std::vector<uint32_t> ratios(kNumCores);
  for (unsigned c = 0; c < kNumCores; ++c) ratios[c] = pick(kRatioLow, kRatioHigh);
  env.set_requests(ratios);
  if (!h.check(env.wait_settled(600000), "settled at ratios %u to %u", kRatioLow, kRatioHigh)) {
    return env.finish();
  }
  h.step(2000);
  std::vector<uint32_t> vquiet(kNumRails);
  for (unsigned r = 0; r < kNumRails; ++r) {
    vquiet[r] = env.checker->acked_code(r);
    const uint32_t need = env.read(LM_VF_RAIL_NEED(r)) & 0xFF;
    h.note("rail %u at code %u, need %u", r, vquiet[r], need);
  }

  // DROOP ACROSS THE APPLY OF EN_DROOP
  // The apply lands at a tick some cycles after the droop has reached its
  // bottom on every rail, and every sensor takes its baseline within one
  // pass after it.
  std::vector<double> depth(kNumRails);
  for (double& d : depth) d = uniform(kFirstDepthLow, kFirstDepthHigh);
  const unsigned stay = pick(kFirstStayLow, kFirstStayHigh);
  const unsigned lead = pick(20, stay - run.after_apply);
  const double deepest = *std::max_element(depth.begin(), depth.end());
  const unsigned fall = static_cast<unsigned>(std::ceil(deepest / kEdgeCodes));
  h.step_to_tick();
  env.write(LM_CTRL, ctrl | kEnDroop);
  const uint32_t count_before = env.read(LM_APPLY_STATUS) >> 16;
  const uint64_t interval = cfg.interval_cycles;
  uint64_t apply = h.last_tick_cycle() + interval;
  while (apply < h.cycle() + fall + lead + 16) apply += interval;
  h.step(apply - lead - fall - h.cycle());
  const uint64_t first_droop = h.cycle();
  set_droop(depth);
  const uint64_t window = apply - interval + 1;
  if (h.cycle() < window) h.step(window - h.cycle());
  env.write(LM_COMMIT, 1);
  h.check(h.cycle() + 1 < apply, "COMMIT written before the apply tick");
  h.step(apply + 8 - h.cycle());
  const uint32_t count_after = env.read(LM_APPLY_STATUS) >> 16;
  h.check(count_after == ((count_before + 1) & 0xFFFF) && h.last_tick_cycle() == apply,
          "en_droop applied at the tick of cycle %llu", static_cast<unsigned long long>(apply));

  // SHIFT CHANGE AT THE NEXT TICK
  const uint64_t droop_end = first_droop + fall + stay;
  bool droop_over = false;
  uint64_t shift_apply = 0;
  if (run.later_shift >= 0) {
    cfg.base_shift = static_cast<uint32_t>(run.later_shift);
    env.write(LM_SNS_CTRL, (cfg.vote << LM_SNS_CTRL_VOTE_SHIFT) | (cfg.base_shift << LM_SNS_CTRL_BASE_SHIFT_SHIFT) |
                               (cfg.range_limit << LM_SNS_CTRL_RANGE_LIMIT_SHIFT));
    env.write(LM_COMMIT, 1);
    shift_apply = apply + interval;
    h.check(h.cycle() + 8 < shift_apply, "base_shift written before the tick of cycle %llu",
            static_cast<unsigned long long>(shift_apply));
    if (droop_end <= shift_apply + 8) {
      step_to(droop_end);
      set_droop(no_droop);
      droop_over = true;
    }
    step_to(shift_apply + 8);
    const uint32_t status = env.read(LM_APPLY_STATUS);
    h.check((status >> 16) == ((count_after + 1) & 0xFFFF) && (status & 0xFFFF) == 0 &&
                h.last_tick_cycle() == shift_apply,
            "base_shift %u applied at the tick of cycle %llu", cfg.base_shift,
            static_cast<unsigned long long>(shift_apply));
  }
  if (!droop_over) {
    step_to(droop_end);
    set_droop(no_droop);
  }
  h.note("droop of %s codes from cycle %llu, bottom for %u cycles, en_droop applied %u cycles into it",
         per_rail(depth, "%.1f").c_str(), static_cast<unsigned long long>(first_droop), stay, lead);
  const uint64_t unprotected = env.plant->timing_failures();
  h.note("%llu failing core-cycles while the droop response was off or warming up (not checked)",
         static_cast<unsigned long long>(unprotected));

  // WARM-UP ON A QUIET DIE
  // Every visit updates on the quiet die, and a sensor turns ACTIVE with the
  // last update its count allows. The count is loaded at the first visit
  // after the enable and raised at the first visit after a change of shift,
  // which is itself the first update at the new shift. The last sensor then
  // turns warm within two passes of the earliest cycle.
  uint64_t earliest = apply + warm_count(first_shift, cfg.warmup) * kPass;
  if (run.later_shift >= 0) {
    earliest = std::max(earliest, shift_apply + (warm_floor(cfg.base_shift) - 1) * kPass);
  }
  const uint64_t latest = earliest + 2 * kPass + kWarmPoll;
  bool warm = false;
  uint64_t first_warm = UINT64_MAX;
  while (!warm && h.cycle() < latest) {
    h.step(kWarmPoll);
    warm = true;
    for (unsigned c = 0; c < kNumCores; ++c) {
      const uint32_t flags = env.read(LM_CORE_FLAGS(c));
      warm &= (flags & 3) == 2;
      if ((flags & 2) != 0) first_warm = std::min(first_warm, h.cycle());
    }
  }
  h.check(first_warm >= earliest, "no sensor warm before cycle %llu, first seen at cycle %llu",
          static_cast<unsigned long long>(earliest), static_cast<unsigned long long>(first_warm));
  if (!h.check(warm, "every sensor warm by cycle %llu", static_cast<unsigned long long>(latest))) {
    return env.finish();
  }
  std::vector<uint32_t> need_warm(kNumRails);
  for (unsigned r = 0; r < kNumRails; ++r) need_warm[r] = env.read(LM_VF_RAIL_NEED(r)) & 0xFF;
  h.note("every sensor warm %llu cycles after the apply, need %s", static_cast<unsigned long long>(h.cycle() - apply),
         per_rail(need_warm, "%u").c_str());
  for (unsigned c = 0; c < kNumCores; ++c) {
    const unsigned r = rail_of_core(c);
    const int64_t baseline = static_cast<int32_t>(env.read(LM_SNS_BASELINE(c)));
    const uint32_t level2 = threshold_of(baseline, run.k_gain, need_warm[r], run.margin_set);
    const double quiet =
        256.0 * (offset[c] + run.sensor_gain * (vquiet[r] - kSensorZero)) - double(run.k_gain) * vquiet[r];
    const double share = (quiet - baseline) / (256.0 * run.sensor_gain * depth[r]);
    h.note("sensor %u: level-2 assert below code %u, the code of a die at %.1f, about %.0f%% of the droop in "
           "the baseline",
           c, level2, kSensorZero + (level2 - offset[c]) / run.sensor_gain, 100.0 * share);
  }

  // RANDOM DROOPS
  env.plant->clear_timing_failures();
  env.checker->set_timing_check(true);
  const uint64_t stretched_before = env.plant->stretch_cycles();
  uint64_t own_failures = 0;
  Failure first;
  bool seen = false;
  uint64_t last = 0;
  const int watch = h.add_callback(Stage::kChecker, [&](Harness& hh) {
    for (unsigned c = 0; c < kNumCores; ++c) {
      const double vdie = env.plant->core_mv(c) / 5.0;
      const uint32_t code = static_cast<uint32_t>(std::max(0.0, std::floor(vdie + 1e-9)));
      const uint32_t fmax = cfg.tables[rail_of_core(c)].fmax(code, 0);
      if (hh.out().lm_core_stretch[c] || env.plant->core_ratio_running(c) <= fmax) continue;
      ++own_failures;
      last = hh.cycle();
      if (!seen) {
        seen = true;
        first = Failure{hh.cycle(), c, vdie, env.plant->core_ratio_running(c), fmax, env.plant->sensor_code(c)};
      }
    }
  });
  const uint64_t droop_start = h.cycle();
  unsigned droops = 0;
  bool shown = false;
  std::vector<double> dip(kNumRails);
  while (h.cycle() < droop_start + run.droop_cycles) {
    for (double& d : dip) d = uniform(kDepthLow, kDepthHigh);
    const double dip_deepest = *std::max_element(dip.begin(), dip.end());
    const unsigned edge = static_cast<unsigned>(std::ceil(dip_deepest / kEdgeCodes));
    set_droop(dip);
    h.step(edge + pick(kHoldLow, kHoldHigh));
    set_droop(no_droop);
    h.step(edge);
    ++droops;
    if (seen && !shown) {
      shown = true;
      const int64_t baseline = static_cast<int32_t>(env.read(LM_SNS_BASELINE(first.core)));
      const uint32_t now_need = env.read(LM_VF_RAIL_NEED(rail_of_core(first.core))) & 0xFF;
      h.note("first failure: cycle %llu, core %u, die %.2f, ratio %.0f above fmax %u, sensor code %u, level-2 "
             "assert below code %u (need %u), stretch expected and not seen",
             static_cast<unsigned long long>(first.cycle), first.core, first.vdie, first.ratio, first.fmax,
             first.code, threshold_of(baseline, run.k_gain, now_need, run.margin_set), now_need);
    }
    h.step(pick(kGapLow, kGapHigh));
  }
  h.remove_callback(watch);

  const uint64_t stretched = env.plant->stretch_cycles() - stretched_before;
  std::printf("%s seed %llu: %llu failing core-cycles in %llu cycles after the warm-up, %u droops, "
              "%llu stretched core-cycles\n",
              run.name, static_cast<unsigned long long>(args.seed), static_cast<unsigned long long>(own_failures),
              static_cast<unsigned long long>(h.cycle() - droop_start), droops,
              static_cast<unsigned long long>(stretched));
  if (seen) {
    std::printf("%s seed %llu: failures from %llu to %llu cycles after the warm-up\n", run.name,
                static_cast<unsigned long long>(args.seed), static_cast<unsigned long long>(first.cycle - droop_start),
                static_cast<unsigned long long>(last - droop_start));
  }
  h.check(stretched > 0, "the droops reached level 2");
  h.check(own_failures == 0, "no core above the table fmax of its die voltage without a stretch (%llu core-cycles)",
          static_cast<unsigned long long>(own_failures));
  h.check(env.plant->timing_failures() == own_failures, "plant counted the same failing core-cycles (%llu)",
          static_cast<unsigned long long>(env.plant->timing_failures()));
  return env.finish();
}

RegisterTest register_warmup_droop(kDroopRun.name, [](const TestArgs& args) { return warmup_run(kDroopRun, args); });
RegisterTest register_warmup_shift_raise(kShiftRaiseRun.name,
                                         [](const TestArgs& args) { return warmup_run(kShiftRaiseRun, args); });

}  // namespace
}  // namespace lm
