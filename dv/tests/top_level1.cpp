#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <vector>

#include "lm_regs.h"
#include "top_env.h"
#include "top_newunits.h"

namespace lm {
namespace {

constexpr uint32_t kBaseCtrl = kEnBlock | kEnTherm | kEnVfseq | kEnAlloc | kEnDroop;
constexpr double kMvPerCode = 5.0;

// Extra rail current that sags a rail by the given codes through its
// resistance
double sag_current(const Plant& plant, unsigned rail, double codes) {
  return codes * kMvPerCode / (plant.params().rails[rail].r_ohm * 1e3);
}

// A test of the level-1 reference fails at once on a register map without it.
bool require_level1_ref(Harness& h) {
  return h.check(kHaveLevel1Ref, "the register map has the level-1 reference register SNS_L1");
}

uint32_t refresh_pass() { return 6 * kNumCores + 11; }

// The Fast path document requires the tracking time constant to be long
// against the telemetry lag, which the reset base_shift meets and the
// tests' usual 4 does not.
uint32_t reset_base_shift() {
  return (LM_SNS_CTRL_RESET(kNumCores) & LM_SNS_CTRL_BASE_SHIFT_MASK) >> LM_SNS_CTRL_BASE_SHIFT_SHIFT;
}

bool rail_throttled(Harness& h, unsigned rail) {
  for (unsigned i = 0; i < kCoresPerRail; ++i) {
    if (h.out().lm_core_throttle[rail * kCoresPerRail + i] != 0) return true;
  }
  return false;
}

bool rail_stretched(Harness& h, unsigned rail) {
  for (unsigned i = 0; i < kCoresPerRail; ++i) {
    if (h.out().lm_core_stretch[rail * kCoresPerRail + i] != 0) return true;
  }
  return false;
}

// Level-2 assert threshold of a sensor from a baseline and a need, as the
// Fast path document writes it
int64_t level2_from_baseline(TopEnv& env, unsigned core, int64_t baseline, int64_t need) {
  const int64_t sum = baseline + static_cast<int64_t>(env.cfg.k_gain[rail_of_core(core)]) *
                                     (need + env.cfg.margin_set[1]);
  const int64_t value = sum >= 0 ? sum / 256 : -((-sum + 255) / 256);
  return std::max<int64_t>(0, std::min<int64_t>(value, 1 << kSensorW));
}

int64_t read_baseline(TopEnv& env, unsigned core) {
  return static_cast<int32_t>(env.read(LM_SNS_BASELINE(core)));
}

int64_t level2_threshold(TopEnv& env, unsigned core, int64_t need) {
  return level2_from_baseline(env, core, read_baseline(env, core), need);
}

std::vector<int64_t> level2_thresholds(TopEnv& env, const std::vector<int64_t>& need) {
  std::vector<int64_t> thresholds(kNumCores);
  for (unsigned c = 0; c < kNumCores; ++c) thresholds[c] = level2_threshold(env, c, need[rail_of_core(c)]);
  return thresholds;
}

std::vector<int64_t> rail_needs(TopEnv& env) {
  std::vector<int64_t> need(kNumRails);
  for (unsigned r = 0; r < kNumRails; ++r) need[r] = env.read(LM_VF_RAIL_NEED(r)) & 0xFF;
  return need;
}

// Steps until the rail's current telemetry status changes, so a step made
// now holds for a whole telemetry period.
bool wait_telemetry(TopEnv& env, unsigned rail) {
  const uint32_t before = env.read(LM_PM_RAIL_TEL(rail)) & LM_PM_RAIL_TEL_CURR_MASK;
  return env.h.step_until(
      [&] { return (env.read(LM_PM_RAIL_TEL(rail)) & LM_PM_RAIL_TEL_CURR_MASK) != before; },
      4 * env.cfg.interval_cycles);
}

// Waits until the current telemetry of every rail has changed twice, so the
// second sample's window holds a step made before the wait.
bool wait_telemetry_all(TopEnv& env) {
  std::vector<uint32_t> last(kNumRails);
  std::vector<unsigned> changes(kNumRails, 0);
  for (unsigned r = 0; r < kNumRails; ++r) last[r] = env.read(LM_PM_RAIL_TEL(r)) & LM_PM_RAIL_TEL_CURR_MASK;
  return env.h.step_until(
      [&] {
        bool done = true;
        for (unsigned r = 0; r < kNumRails; ++r) {
          const uint32_t now = env.read(LM_PM_RAIL_TEL(r)) & LM_PM_RAIL_TEL_CURR_MASK;
          if (now != last[r]) {
            last[r] = now;
            ++changes[r];
          }
          done &= changes[r] >= 2;
        }
        return done;
      },
      8 * env.cfg.interval_cycles);
}

// Mean residual of every sensor over some cycles, code * 2^8 - KV as the
// Fast path document writes it, with Vnet from the acknowledged code and the
// current telemetry
std::vector<double> quiet_residuals(TopEnv& env, unsigned cycles) {
  std::vector<double> code(kNumCores, 0.0);
  for (unsigned n = 0; n < cycles; ++n) {
    env.h.step();
    for (unsigned c = 0; c < kNumCores; ++c) code[c] += env.plant->sensor_code(c);
  }
  std::vector<int64_t> kv(kNumRails);
  for (unsigned r = 0; r < kNumRails; ++r) {
    const int64_t vmodel = 16 * static_cast<int64_t>(env.read(LM_VF_RAIL_VCODE(r)) & LM_VF_RAIL_VCODE_ACK_MASK);
    const int64_t current = env.read(LM_PM_RAIL_TEL(r)) & LM_PM_RAIL_TEL_CURR_MASK;
    const int64_t vnet = std::max<int64_t>(0, vmodel - env.cfg.ir_gain[r] * current / 65536);
    kv[r] = (static_cast<int64_t>(env.cfg.k_gain[r]) * vnet + 8) / 16;
  }
  std::vector<double> residual(kNumCores);
  for (unsigned c = 0; c < kNumCores; ++c) residual[c] = code[c] * 256.0 / cycles - kv[rail_of_core(c)];
  return residual;
}

// STATIC SAG INSIDE AN INTERVAL
// Rail 0 runs the compute workload at the reset base_shift with a guardband
// of 18 codes, which leaves room for a level-1 droop above level 2 after the sag. Right after a
// telemetry sample it takes an extra load that sags it about 6.5 codes and
// holds it, deep enough that the ripple of the workload never brings a
// sensor back to its level-1 release. Vnet learns the sag only from the next
// sample. Level 1 on Vnet asserts at the onset, its flags are masked after W
// cycles below release so the throttle ramps out with the sag still there,
// and a deeper dip during the mask raises nothing. Once the next sample has
// moved Vnet (the first may hold only part of the sag in its window) and a
// refresh pass has rewritten the thresholds, the mask is gone and a new
// droop raises level 1 again.
int level1_sag(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  if (!require_level1_ref(h)) return env.finish();
  reset_level1(env.cfg);
  if (level1_plusargs(args, env.cfg)) {
    h.note("level 1 from the command line, margins %d/%d, W %u", env.cfg.margin_set[0], env.cfg.margin_rel[0],
           env.cfg.l1_window);
  }
  env.cfg.base_shift = reset_base_shift();
  const unsigned rail = 0;
  env.cfg.guardband[rail] = 18;
  env.cfg.request.assign(kNumCores, 100);
  Workload compute;
  if (!h.check(env.load_workload("compute", compute), "compute workload loaded")) return env.finish();
  if (!env.bring_up(kBaseCtrl)) return env.finish();
  env.plant->set_workload(&compute);
  h.check(env.wait_settled(400000), "settled at ratio 100");
  h.step(8 * env.cfg.interval_cycles);

  const uint32_t window = env.cfg.l1_window;
  const double sag_amps = sag_current(*env.plant, rail, 6.5);
  const uint64_t ramp_cycles = 40;
  const uint32_t ramp_out = env.cfg.throttle_l1 * std::max(1u, env.cfg.ramp_dwell);
  const uint64_t failures = env.plant->timing_failures();
  const uint32_t stretch_before = env.read(LM_DROOP_STRETCH_CYCLES(rail));

  h.check(!rail_throttled(h, rail), "rail %u quiet before the step", rail);
  if (!h.check(wait_telemetry(env, rail), "telemetry sample on rail %u", rail)) return env.finish();
  const uint32_t tel_before = env.read(LM_PM_RAIL_TEL(rail)) & LM_PM_RAIL_TEL_CURR_MASK;

  // Quiet codes before the sag
  std::vector<double> quiet_code(kCoresPerRail, 0.0);
  for (unsigned n = 0; n < 64; ++n) {
    h.step();
    for (unsigned i = 0; i < kCoresPerRail; ++i) quiet_code[i] += env.plant->sensor_code(rail * kCoresPerRail + i) / 64.0;
  }

  // Onset
  const uint64_t onset = h.cycle();
  env.plant->set_rail_extra_current(rail, sag_amps, ramp_cycles * env.plant->params().cycle_ns);

  // The level-1 release lies one code below the quiet code, within a code of
  // rounding, so a sensor that comes within two codes of its quiet code may
  // have left its run.
  bool sag_on = false;
  std::vector<uint64_t> near_release(kCoresPerRail, 0);
  const int sag_watch = h.add_callback(Stage::kChecker, [&](Harness& hh) {
    if (!sag_on || hh.cycle() < onset + ramp_cycles) return;
    for (unsigned i = 0; i < kCoresPerRail; ++i) {
      near_release[i] += env.plant->sensor_code(rail * kCoresPerRail + i) > quiet_code[i] - 2.0;
    }
  });
  sag_on = true;
  const bool asserted = h.step_until([&] { return rail_throttled(h, rail); }, ramp_cycles + 64);
  h.check(asserted, "level 1 asserts on rail %u within %llu cycles of the onset", rail,
          static_cast<unsigned long long>(ramp_cycles + 64));
  const uint64_t assert_cycle = h.cycle();
  h.note("level 1 on rail %u %llu cycles after the onset", rail,
         static_cast<unsigned long long>(assert_cycle - onset));

  // Masked after W
  const uint64_t release_limit = window + ramp_out + ramp_cycles + 64;
  const bool released = h.step_until([&] { return !rail_throttled(h, rail); }, release_limit);
  h.check(released, "throttle of rail %u ends within %llu cycles of the assert, with the sag held", rail,
          static_cast<unsigned long long>(release_limit));
  h.note("throttle of rail %u ended %llu cycles after the assert", rail,
         static_cast<unsigned long long>(h.cycle() - assert_cycle));
  h.check((env.read(LM_RAIL_FLAGS(rail)) & (1u << LM_RAIL_FLAGS_DROOP_RAIL_SHIFT)) == 0,
          "no rail droop on rail %u while masked", rail);
  const uint32_t tel_masked = env.read(LM_PM_RAIL_TEL(rail)) & LM_PM_RAIL_TEL_CURR_MASK;
  h.check(tel_masked == tel_before, "the mask came before the next telemetry sample (0x%04x, 0x%04x)", tel_before,
          tel_masked);

  // A deeper dip on one sensor during the mask
  const unsigned probe = rail * kCoresPerRail;
  const int64_t level2 = level2_threshold(env, probe, env.read(LM_VF_RAIL_NEED(rail)) & 0xFF);
  const double quiet = mean_code(env, probe, 8);
  const uint32_t dip = static_cast<uint32_t>(std::max<int64_t>(level2 + 1, static_cast<int64_t>(quiet) - 2));
  env.force_code(probe, dip);
  bool raised = false;
  for (unsigned n = 0; n < 16; ++n) {
    h.step();
    raised |= h.out().lm_core_throttle[probe] != 0;
  }
  env.release_code(probe);
  h.check(!raised, "a dip to code %u on sensor %u during the mask raises no throttle", dip, probe);

  // Next telemetry and a refresh pass
  sag_on = false;
  for (unsigned i = 0; i < kCoresPerRail; ++i) {
    h.check(near_release[i] == 0, "sensor %u held more than two codes below its quiet code %.1f through the sag "
            "(%llu cycles not)", rail * kCoresPerRail + i, quiet_code[i],
            static_cast<unsigned long long>(near_release[i]));
  }
  h.remove_callback(sag_watch);
  const bool landed = h.step_until(
      [&] {
        const uint32_t now = env.read(LM_PM_RAIL_TEL(rail)) & LM_PM_RAIL_TEL_CURR_MASK;
        return now >= tel_before + static_cast<uint32_t>(0.7 * sag_amps * 32);
      },
      3 * env.cfg.interval_cycles);
  h.check(landed, "telemetry of rail %u shows the extra load", rail);
  h.check(wait_telemetry(env, rail), "a second telemetry sample on rail %u, whose window holds the whole sag", rail);
  h.step(refresh_pass() + 16);
  h.check(!rail_throttled(h, rail), "rail %u quiet once Vnet includes the sag", rail);

  // New droop on the same sensor
  const double sagged = mean_code(env, probe, 16);
  const int64_t level2_now = level2_threshold(env, probe, env.read(LM_VF_RAIL_NEED(rail)) & 0xFF);
  const uint32_t droop = static_cast<uint32_t>(std::max<int64_t>(level2_now + 1, static_cast<int64_t>(sagged) - 5));
  h.check(droop + 3 <= sagged, "new droop code %u at least 3 codes below the quiet code %.1f", droop, sagged);
  env.force_code(probe, droop);
  const bool again = h.step_until([&] { return h.out().lm_core_throttle[probe] != 0; }, 8);
  env.release_code(probe);
  h.check(again, "level 1 rises again on sensor %u on a new droop after the telemetry", probe);

  env.plant->set_rail_extra_current(rail, 0.0, ramp_cycles * env.plant->params().cycle_ns);
  h.step(2 * env.cfg.interval_cycles);
  h.check(env.read(LM_DROOP_STRETCH_CYCLES(rail)) == stretch_before, "the sag never reached level 2 on rail %u",
          rail);
  h.check(env.plant->timing_failures() == failures, "no timing failure (%llu)",
          static_cast<unsigned long long>(env.plant->timing_failures() - failures));
  return env.finish();
}

// LIGHT TO HEAVY WORKLOAD STEP
// Every core goes from the idle to the vector workload in one cycle, at the
// acknowledge of the regulator raise that precedes an increase from ratio
// 100 to 110, so the increase phase opens on the sag. Level 1 is on Vnet and
// tracking runs at the reset base_shift, whose time constant the Fast path
// document requires to be long against the telemetry lag. The level-2
// thresholds at the need before the step are within one code of their value
// before it once two telemetry samples and a refresh pass have followed it.
// Each rail's first increase request comes within the Sequencer document's
// bound, max(freeze_max, W) + 6N + 11 cycles from the sag, plus 32 cycles for
// the increase phase to start after the droop condition and 32 for the sag
// to fall below the level-1 release.
// Vnet holds the rail's IR drop but not a core's drop across its own local
// resistance, nor the ripple below the rail's mean that a sensor reading the
// lowest voltage of a cycle sees (Verification document, Plant). The heavy
// load lowers a sensor's quiet code against Vnet by that much for as long as
// it runs, and the baseline tracks it (Fast path document, Shared datapath).
// From then on the thresholds stay within one code of the range between
// their value before the step and the shift of the measured residual.
int level1_workload_step(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  if (!require_level1_ref(h)) return env.finish();
  reset_level1(env.cfg);
  env.cfg.base_shift = reset_base_shift();
  env.cfg.request.assign(kNumCores, 100);
  Workload idle, heavy;
  if (!h.check(env.load_workload("idle", idle) && env.load_workload("vector", heavy), "workloads loaded")) {
    return env.finish();
  }
  if (!env.bring_up(kBaseCtrl)) return env.finish();
  env.plant->set_workload(&idle);
  h.check(env.wait_settled(400000), "settled at ratio 100");
  h.step(24 * env.cfg.interval_cycles);

  const std::vector<double> residual_before = quiet_residuals(env, 256);
  const std::vector<int64_t> need = rail_needs(env);
  const std::vector<int64_t> before = level2_thresholds(env, need);
  const uint64_t failures = env.plant->timing_failures();

  // Raise, and the step at its first acknowledge
  std::vector<uint32_t> ratio(kNumCores);
  for (unsigned c = 0; c < kNumCores; ++c) ratio[c] = env.checker->exposure(c);
  std::vector<uint64_t> ack(kNumRails, 0), increase(kNumRails, 0);
  uint64_t step_cycle = 0;
  const int watch = h.add_callback(Stage::kChecker, [&](Harness& hh) {
    for (unsigned r = 0; r < kNumRails; ++r) {
      if (hh.in().vr_lm_ack[r] && ack[r] == 0) ack[r] = hh.cycle();
      if (step_cycle == 0 && ack[r] != 0) {
        step_cycle = hh.cycle();
        env.plant->set_workload(&heavy);
      }
      for (unsigned i = 0; i < kCoresPerRail && increase[r] == 0; ++i) {
        const unsigned c = r * kCoresPerRail + i;
        if (hh.out().lm_clk_req[c] && hh.out().lm_clk_ratio[c] > ratio[c]) increase[r] = hh.cycle();
      }
    }
  });
  env.set_requests(std::vector<uint32_t>(kNumCores, 110));
  h.step_until(
      [&] { return std::all_of(increase.begin(), increase.end(), [](uint64_t t) { return t != 0; }); },
      20 * env.cfg.interval_cycles);
  h.remove_callback(watch);

  const uint64_t bound = std::max(env.cfg.freeze_max, env.cfg.l1_window) + refresh_pass() + 32 + 32;
  for (unsigned r = 0; r < kNumRails; ++r) {
    const uint64_t from = std::max(step_cycle, ack[r]);
    h.check(step_cycle != 0 && ack[r] != 0 && increase[r] != 0, "rail %u: raise acknowledged and increase seen", r);
    if (increase[r] == 0 || step_cycle == 0) continue;
    const uint64_t wait = increase[r] > from ? increase[r] - from : 0;
    h.note("rail %u: increase %llu cycles after the step and its acknowledge", r,
           static_cast<unsigned long long>(wait));
    h.check(wait <= bound, "rail %u: increase wait %llu within %llu cycles", r,
            static_cast<unsigned long long>(wait), static_cast<unsigned long long>(bound));
  }

  // Thresholds once the telemetry holds the step
  h.check(wait_telemetry_all(env), "two telemetry samples on every rail after the step");
  h.step(refresh_pass());
  const std::vector<int64_t> landed = level2_thresholds(env, need);
  int64_t worst = 0;
  unsigned worst_core = 0;
  for (unsigned c = 0; c < kNumCores; ++c) {
    if (std::llabs(landed[c] - before[c]) > std::llabs(worst)) {
      worst = landed[c] - before[c];
      worst_core = c;
    }
  }
  h.note("largest level-2 threshold change %lld codes on core %u once the telemetry holds the step",
         static_cast<long long>(worst), worst_core);
  h.check(std::llabs(worst) <= 1, "level-2 thresholds within one code of their value before the step (%lld on core %u)",
          static_cast<long long>(worst), worst_core);
  h.check(env.wait_settled(400000), "settled at ratio 110 on the heavy workload");

  // Thresholds against the residual on the heavy load
  std::vector<int64_t> lowest(before), highest(before);
  for (unsigned n = 0; n < 12; ++n) {
    h.step(env.cfg.interval_cycles);
    const std::vector<int64_t> after = level2_thresholds(env, need);
    for (unsigned c = 0; c < kNumCores; ++c) {
      lowest[c] = std::min(lowest[c], after[c]);
      highest[c] = std::max(highest[c], after[c]);
    }
  }
  const std::vector<double> residual_after = quiet_residuals(env, 256);
  for (unsigned c = 0; c < kNumCores; ++c) {
    const double shift = (residual_after[c] - residual_before[c]) / 256.0;
    const int64_t low = before[c] + static_cast<int64_t>(std::floor(std::min(0.0, shift))) - 1;
    const int64_t high = before[c] + static_cast<int64_t>(std::ceil(std::max(0.0, shift))) + 1;
    h.note("core %u: residual shift %.2f codes, level-2 threshold %lld to %lld against %lld before", c, shift,
           static_cast<long long>(lowest[c]), static_cast<long long>(highest[c]), static_cast<long long>(before[c]));
    h.check(lowest[c] >= low && highest[c] <= high,
            "core %u: level-2 threshold within one code between its value before the step and the residual shift "
            "(%lld to %lld, allowed %lld to %lld)",
            c, static_cast<long long>(lowest[c]), static_cast<long long>(highest[c]), static_cast<long long>(low),
            static_cast<long long>(high));
  }
  h.check(env.plant->timing_failures() == failures, "no timing failure (%llu)",
          static_cast<unsigned long long>(env.plant->timing_failures() - failures));
  return env.finish();
}

// LEVEL-1 APPLY CHECKS
// Each illegal level-1 or level-2 setting is rejected whole: APPLY_STATUS
// names the check and index, and a field written with it is not applied.
// The legal edges are taken.
int level1_apply_checks(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  if (!require_level1_ref(h)) return env.finish();
#ifdef LM_SNS_L1
  struct MarginCase {
    int set[2];
    int release[2];
    uint32_t ref;
    uint32_t window;
    uint32_t check;
    uint32_t index;
  };
  const auto margin_word = [](const MarginCase& m) {
    return (static_cast<uint32_t>(m.set[0]) & 0xFF) | ((static_cast<uint32_t>(m.set[1]) & 0xFF) << 8) |
           ((static_cast<uint32_t>(m.release[0]) & 0xFF) << 16) |
           ((static_cast<uint32_t>(m.release[1]) & 0xFF) << 24);
  };
  env.start(env.cfg.boot_vcode, env.cfg.tables[0].ratio[0]);

  // Reset values as the Interface document gives them
  h.check(env.read(LM_SNS_MARGIN) == LM_SNS_MARGIN_RESET, "SNS_MARGIN reset 0x%08x", env.read(LM_SNS_MARGIN));
  h.check(env.read(LM_SNS_L1) == LM_SNS_L1_RESET, "SNS_L1 reset 0x%08x", env.read(LM_SNS_L1));

  const uint32_t ctrl_marker = 0x00000503;
  const std::vector<MarginCase> cases = {
      // Vnet, legal edge and reset
      {{-3, 4}, {-1, 5}, 1, 32, LM_CHECK_NONE, 0},
      {{-2, 0}, {-1, 0}, 1, 255, LM_CHECK_NONE, 0},
      {{-128, 0}, {-127, 0}, 1, 0, LM_CHECK_NONE, 0},
      {{-1, 4}, {-1, 6}, 1, 32, LM_CHECK_SNS_L1_VNET, 0},
      {{-2, 4}, {-3, 6}, 1, 32, LM_CHECK_SNS_MARGIN_REL, 0},
      {{-2, 4}, {-2, 6}, 1, 32, LM_CHECK_SNS_L1_VNET, 0},
      {{-3, 4}, {0, 6}, 1, 32, LM_CHECK_SNS_L1_VNET, 0},
      {{-3, 4}, {2, 6}, 1, 32, LM_CHECK_SNS_L1_VNET, 0},
      {{0, 4}, {1, 6}, 1, 32, LM_CHECK_SNS_L1_VNET, 0},
      {{-3, 4}, {-1, 6}, 1, 256, LM_CHECK_SNS_L1_WINDOW, 0},
      {{-3, 4}, {-1, 6}, 1, 0xFFFF, LM_CHECK_SNS_L1_WINDOW, 0},
      // Level 2 never below need, whatever level 1 is on
      {{-3, -1}, {-1, 6}, 1, 32, LM_CHECK_SNS_L2_MARGIN, 0},
      {{-3, 0}, {-1, -1}, 1, 32, LM_CHECK_SNS_MARGIN_REL, 1},
      {{8, -1}, {10, 0}, 0, 32, LM_CHECK_SNS_L2_MARGIN, 0},
      // Order of the levels, checked only on need, which also keeps level 1
      // at or above need there
      {{-3, 4}, {-1, 6}, 0, 32, LM_CHECK_SNS_MARGIN_ORDER, 0},
      {{8, 4}, {10, 6}, 0, 32, LM_CHECK_NONE, 0},
      {{4, 4}, {5, 5}, 0, 32, LM_CHECK_NONE, 0},
      {{3, 4}, {10, 6}, 0, 32, LM_CHECK_SNS_MARGIN_ORDER, 0},
      {{-3, 4}, {-1, 6}, 1, 32, LM_CHECK_NONE, 0},
      {{-3, 6}, {-1, 8}, 1, 32, LM_CHECK_NONE, 0},
  };

  for (std::size_t i = 0; i < cases.size(); ++i) {
    const MarginCase& m = cases[i];
    const uint32_t l1_word = (m.ref & 1) | (m.window << LM_SNS_L1_WINDOW_SHIFT);
    const uint32_t active_before = env.read(LM_ACTIVE(LM_SNS_MARGIN));
    const uint32_t active_l1_before = env.read(LM_ACTIVE(LM_SNS_L1));
    const uint32_t active_ctrl_before = env.read(LM_ACTIVE(LM_SNS_CTRL));
    env.write(LM_SNS_MARGIN, margin_word(m));
    env.write(LM_SNS_L1, l1_word);
    env.write(LM_SNS_CTRL, ctrl_marker + static_cast<uint32_t>(i));
    const uint32_t status = env.commit(m.check == LM_CHECK_NONE);
    const uint32_t check = status & LM_APPLY_STATUS_CHECK_MASK;
    const uint32_t index = (status & LM_APPLY_STATUS_INDEX_MASK) >> LM_APPLY_STATUS_INDEX_SHIFT;
    const uint32_t active = env.read(LM_ACTIVE(LM_SNS_MARGIN));
    const uint32_t active_l1 = env.read(LM_ACTIVE(LM_SNS_L1));
    const uint32_t active_ctrl = env.read(LM_ACTIVE(LM_SNS_CTRL));
    if (m.check == LM_CHECK_NONE) {
      h.check(check == 0 && active == margin_word(m) && active_l1 == (l1_word & (LM_SNS_L1_REF_MASK | LM_SNS_L1_WINDOW_MASK)) &&
                  active_ctrl == ctrl_marker + i,
              "case %zu: margins %d/%d %d/%d on %s, W %u accepted (status 0x%08x, active 0x%08x 0x%08x)", i,
              m.set[0], m.release[0], m.set[1], m.release[1], m.ref ? "Vnet" : "need", m.window, status, active,
              active_l1);
    } else {
      h.check(check == m.check && index == m.index,
              "case %zu: margins %d/%d %d/%d on %s, W %u rejected by check %u index %u (status 0x%08x)", i,
              m.set[0], m.release[0], m.set[1], m.release[1], m.ref ? "Vnet" : "need", m.window, m.check, m.index,
              status);
      h.check(active == active_before && active_l1 == active_l1_before && active_ctrl == active_ctrl_before,
              "case %zu: active copies unchanged after the rejection (0x%08x 0x%08x 0x%08x)", i, active, active_l1,
              active_ctrl);
    }
  }

  // LOCK does not cover the droop margins or SNS_L1
  env.write(LM_LOCK, 1);
  bool error = false;
  error |= h.apb_write(LM_SNS_MARGIN, LM_SNS_MARGIN_RESET);
  error |= h.apb_write(LM_SNS_L1, LM_SNS_L1_RESET);
  h.check(!error, "SNS_MARGIN and SNS_L1 writable under LOCK");
  h.check(env.read(LM_SNS_MARGIN) == LM_SNS_MARGIN_RESET && env.read(LM_SNS_L1) == LM_SNS_L1_RESET,
          "shadow copies written under LOCK");
#endif
  return env.finish();
}

// REGULATOR AND TELEMETRY FAULTS ON A TRIMMED RAIL
// Rail 0 runs with a guardband of 8 codes, at the tests' base_shift of 4
// and, for the dead regulator, also at the reset one. In the first case its
// regulator takes a raise and neither moves nor acknowledges, so Vmodel
// ramps to the requested code while the rail stays where it was. In the
// second its current telemetry stops, and a static extra load the IR term
// never sees then sags it. In both, tracking holds, so the level-2
// thresholds at the need before the fault stay within one code, and every
// droop injected afterwards is stretched with no timing failure. Once the
// regulator has timed out the forced cores lower the need, level 2 follows
// it on the unchanged baselines, and the later droops are sized to cross it.
enum class RailFault { kDeadRegulator, kNoTelemetry };

int level1_rail_fault(const TestArgs& args, RailFault fault, bool reset_shift) {
  TopEnv env(args);
  Harness& h = env.h;
  if (!require_level1_ref(h)) return env.finish();
  reset_level1(env.cfg);
  if (reset_shift) env.cfg.base_shift = reset_base_shift();
  const unsigned rail = 0;
  env.cfg.guardband[rail] = 8;
  env.cfg.request.assign(kNumCores, 100);
  Workload compute;
  if (!h.check(env.load_workload("compute", compute), "compute workload loaded")) return env.finish();
  if (!env.bring_up(kBaseCtrl)) return env.finish();
  env.plant->set_workload(&compute);
  h.check(env.wait_settled(400000), "settled at ratio 100");
  h.step(8 * env.cfg.interval_cycles);

  const std::vector<int64_t> need = rail_needs(env);
  const std::vector<int64_t> before = level2_thresholds(env, need);
  std::vector<int64_t> baseline(kNumCores);
  for (unsigned c = 0; c < kNumCores; ++c) baseline[c] = read_baseline(env, c);
  const uint64_t failures = env.plant->timing_failures();

  bool tel_off = false;
  double hold_amps = 0.0;
  const int telemetry = h.add_callback(Stage::kStimulus, [&](Harness& hh) {
    if (tel_off) hh.in().vr_lm_tel_valid[rail] = 0;
  });

  if (fault == RailFault::kDeadRegulator) {
    env.plant->set_vr_agent(rail, VrAgent::kDead);
    std::vector<uint32_t> request(kNumCores, 100);
    for (unsigned i = 0; i < kCoresPerRail; ++i) request[rail * kCoresPerRail + i] = 130;
    env.set_requests(request);
    const bool opened = h.step_until([&] { return h.out().lm_vr_req[rail] != 0; }, 4 * env.cfg.interval_cycles);
    h.check(opened, "raise requested on rail %u", rail);
    h.note("raise to code %u from %u on rail %u", h.out().lm_vr_code[rail], env.plant->vr_acked_code(rail), rail);
    h.step(4 * env.cfg.interval_cycles);
  } else {
    tel_off = true;
    const bool stale = h.step_until(
        [&] { return (env.read(LM_RAIL_FLAGS(rail)) & (1u << LM_RAIL_FLAGS_PM_TEL_STALE_SHIFT)) != 0; },
        (env.cfg.tel_timeout + 4) * env.cfg.interval_cycles);
    h.check(stale, "telemetry of rail %u stale", rail);
    hold_amps = sag_current(*env.plant, rail, 2.0);
    env.plant->set_rail_extra_current(rail, hold_amps, 400.0);
    h.step(4 * env.cfg.interval_cycles);
  }

  // Droops from an extra load pulse, one every two intervals, and for the
  // dead regulator more once its request has timed out. Each droop must take
  // a sensor of the rail below its expected level-2 assert threshold, or the
  // stimulus is too weak to show anything.
  std::vector<int64_t> expected = before;
  double pulse_amps = 50.0;
  double codes_per_amp = 1e9;
  unsigned droops = 0, crossed = 0, stretched = 0;
  double lowest_mv = 1e9;
  const uint32_t events_before = env.droop_events(1)[rail];
  const auto quiet_codes = [&] {
    std::vector<double> quiet(kCoresPerRail, 0.0);
    for (unsigned k = 0; k < 16; ++k) {
      h.step();
      for (unsigned i = 0; i < kCoresPerRail; ++i) quiet[i] += env.plant->sensor_code(rail * kCoresPerRail + i) / 16.0;
    }
    return quiet;
  };
  const auto inject = [&](unsigned count) {
    for (unsigned n = 0; n < count; ++n) {
      const std::vector<double> quiet = quiet_codes();
      std::vector<double> lowest(kCoresPerRail, 1e9);
      bool seen = false, below = false;
      env.plant->set_rail_extra_current(rail, hold_amps + pulse_amps, 5.0);
      for (unsigned k = 0; k < 64; ++k) {
        if (k == 48) env.plant->set_rail_extra_current(rail, hold_amps, 5.0);
        h.step();
        seen |= rail_stretched(h, rail);
        lowest_mv = std::min(lowest_mv, env.plant->vdie_min_cycle_mv(rail));
        for (unsigned i = 0; i < kCoresPerRail; ++i) {
          const unsigned c = rail * kCoresPerRail + i;
          const uint32_t code = env.plant->sensor_code(c);
          lowest[i] = std::min<double>(lowest[i], code);
          below |= static_cast<int64_t>(code) < expected[c];
        }
      }
      double depth = 0.0;
      for (unsigned i = 0; i < kCoresPerRail; ++i) depth = std::max(depth, quiet[i] - lowest[i]);
      codes_per_amp = std::min(codes_per_amp, depth / pulse_amps);
      ++droops;
      crossed += below;
      stretched += seen;
      h.step(2 * env.cfg.interval_cycles - 64 - 16);
    }
  };
  const auto check_thresholds = [&](const std::vector<int64_t>& at_need, const char* when) {
    const std::vector<int64_t> now = level2_thresholds(env, at_need);
    for (unsigned i = 0; i < kCoresPerRail; ++i) {
      const unsigned c = rail * kCoresPerRail + i;
      h.check(std::llabs(now[c] - expected[c]) <= 1, "core %u %s: level-2 threshold %lld, expected %lld", c, when,
              static_cast<long long>(now[c]), static_cast<long long>(expected[c]));
    }
  };

  inject(6);
  h.check(rail_needs(env)[rail] == need[rail], "need of rail %u unchanged at %lld through the fault", rail,
          static_cast<long long>(need[rail]));
  check_thresholds(need, "at the need of before the fault");

  if (fault == RailFault::kDeadRegulator) {
    const bool timed_out = h.step_until(
        [&] { return (env.read(LM_RAIL_FLAGS(rail)) & (1u << LM_RAIL_FLAGS_VF_VR_FAULT_SHIFT)) != 0; },
        2 * env.cfg.vr_timeout);
    h.check(timed_out, "regulator request of rail %u timed out", rail);

    // The timeout forces the rail's cores to the fail-safe ratio (Sequencer
    // document, Regulator timeout), which lowers the rail's need. Level 2
    // sits at the need plus its margin above the baseline (Fast path, Shared
    // datapath), so it moves down with the need while the baselines must
    // keep their values of before the fault.
    const bool lowered = h.step_until([&] { return rail_needs(env)[rail] != need[rail]; },
                                      4 * env.cfg.interval_cycles);
    h.check(lowered, "need of rail %u changed after the timeout", rail);
    int64_t settled = rail_needs(env)[rail];
    for (unsigned n = 0; n < 16; ++n) {
      h.step(2 * refresh_pass());
      const int64_t now = rail_needs(env)[rail];
      if (now == settled) break;
      settled = now;
    }
    const std::vector<int64_t> forced = rail_needs(env);
    for (unsigned c = 0; c < kNumCores; ++c) {
      expected[c] = level2_from_baseline(env, c, baseline[c], forced[rail_of_core(c)]);
    }
    check_thresholds(forced, "at the forced need");

    // Later droops are aimed 3 codes below the expected threshold at the
    // forced need, from the smallest depth per ampere seen so far. A pulse
    // reaches its depth within a few cycles and ends up to 4 codes deeper
    // than aimed, while level 2 at the forced need sits about 7 codes above
    // the plant's timing limit of core 0 at the fail-safe ratio. A deeper aim
    // fails timing in the cycle of the crossing, before any response can
    // stretch the core.
    const std::vector<double> quiet = quiet_codes();
    double headroom = 1e9;
    for (unsigned i = 0; i < kCoresPerRail; ++i) {
      headroom = std::min(headroom, quiet[i] - static_cast<double>(expected[rail * kCoresPerRail + i]));
    }
    if (h.check(codes_per_amp > 0.0 && codes_per_amp < 1e9, "droops on rail %u measurable", rail)) {
      pulse_amps = std::max(pulse_amps, (headroom + 3.0) / codes_per_amp);
    }
    h.note("rail %u: need %lld from %lld, level 2 of core %u at %lld from %lld, %.1f codes of headroom, "
           "pulses of %.0f A", rail, static_cast<long long>(forced[rail]), static_cast<long long>(need[rail]),
           rail * kCoresPerRail, static_cast<long long>(expected[rail * kCoresPerRail]),
           static_cast<long long>(before[rail * kCoresPerRail]), headroom, pulse_amps);
    inject(4);
    check_thresholds(forced, "after the droops at the forced need");
  }
  const uint32_t events = env.droop_events(1)[rail] - events_before;
  h.note("rail %u: %u droops, %u below the expected level-2 threshold, %u stretched, "
         "%u level-2 events, lowest die voltage %.1f mV", rail, droops, crossed, stretched, events, lowest_mv);
  h.check(crossed == droops, "every droop on rail %u crosses the expected level-2 threshold (%u of %u)", rail,
          crossed, droops);
  h.check(stretched == droops, "every droop on rail %u stretched (%u of %u)", rail, stretched, droops);
  h.check(env.plant->timing_failures() == failures, "no timing failure (%llu)",
          static_cast<unsigned long long>(env.plant->timing_failures() - failures));
  h.remove_callback(telemetry);
  return env.finish();
}

RegisterTest register_sag("level1_sag", level1_sag);
RegisterTest register_step("level1_workload_step", level1_workload_step);
RegisterTest register_apply("level1_apply_checks", level1_apply_checks);
RegisterTest register_dead_vr("level1_dead_regulator",
                              [](const TestArgs& a) { return level1_rail_fault(a, RailFault::kDeadRegulator, false); });
RegisterTest register_dead_vr_reset("level1_dead_regulator_reset_shift", [](const TestArgs& a) {
  return level1_rail_fault(a, RailFault::kDeadRegulator, true);
});
RegisterTest register_no_tel("level1_no_telemetry",
                             [](const TestArgs& a) { return level1_rail_fault(a, RailFault::kNoTelemetry, false); });

}  // namespace
}  // namespace lm
