#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "lm_regs.h"
#include "top_env.h"
#include "top_newunits.h"

namespace lm {
namespace {

constexpr uint32_t kRatio = 120;
constexpr uint32_t kGuardMax = 40;
constexpr double kTargetMv = 30.0;

// Adaptive run firmware
constexpr uint32_t kMarginSet = 4;  // both levels, voltage codes above need
constexpr uint32_t kMarginRelease = 5;
constexpr uint32_t kAgbWindow = 16;
constexpr uint32_t kAgbTarget = 32;  // low and high
constexpr uint32_t kAgbStep = 1;
constexpr uint32_t kAgbHold = 4;

struct RunLength {
  unsigned settle;  // intervals after a guardband change
  unsigned measure;  // intervals of each search trial and of the measurement
  unsigned adapt;  // intervals for the adaptive guardband to settle
};

struct Window {
  std::vector<double> mean_mv = std::vector<double>(kNumRails, 0.0);  // die
  std::vector<double> vreg_mv = std::vector<double>(kNumRails, 0.0);  // regulator output
  std::vector<uint64_t> failures = std::vector<uint64_t>(kNumRails, 0);
  std::vector<double> lowest_mv = std::vector<double>(kNumRails, 0.0);  // die, lowest cycle
};

// Lowest die voltage of each rail since the last restart
class LowestVoltage {
 public:
  LowestVoltage(Harness& harness, const Plant& plant) : harness_(harness), plant_(plant) {
    id_ = harness_.add_callback(Stage::kChecker, [this](Harness&) {
      for (unsigned r = 0; r < kNumRails; ++r) lowest_[r] = std::min(lowest_[r], plant_.vdie_min_cycle_mv(r));
    });
  }
  ~LowestVoltage() { harness_.remove_callback(id_); }
  void restart() { std::fill(lowest_.begin(), lowest_.end(), 1e9); }
  const std::vector<double>& lowest() const { return lowest_; }

 private:
  Harness& harness_;
  const Plant& plant_;
  int id_ = -1;
  std::vector<double> lowest_ = std::vector<double>(kNumRails, 1e9);
};

void next_interval(Harness& h) {
  h.step_until([&] { return h.tick(); }, 1 << 17);
  h.step();
}

// Mean die voltage and timing failures per rail over whole intervals.
Window measure(TopEnv& env, unsigned intervals) {
  Window window;
  LowestVoltage lowest(env.h, *env.plant);
  next_interval(env.h);
  lowest.restart();
  const std::size_t first = env.plant->intervals().size();
  const std::vector<uint64_t> before = env.plant->rail_failures();
  for (unsigned n = 0; n < intervals; ++n) next_interval(env.h);
  const auto& records = env.plant->intervals();
  const std::vector<uint64_t> after = env.plant->rail_failures();
  for (unsigned r = 0; r < kNumRails; ++r) {
    for (std::size_t k = first; k < records.size(); ++k) {
      window.mean_mv[r] += records[k].rail_vmean_mv[r] / (records.size() - first);
      window.vreg_mv[r] += records[k].rail_vreg_mv[r] / (records.size() - first);
    }
    window.failures[r] = after[r] - before[r];
    window.lowest_mv[r] = lowest.lowest()[r];
  }
  return window;
}

// Brings the block up on the resonant-droop workload of the given resonance,
// with every rail's PDN at that resonance. Returns false when the bring-up
// failed.
bool start(TopEnv& env, double resonance_mhz, uint32_t ctrl, Workload& workload) {
  for (unsigned r = 0; r < kNumRails; ++r) env.plant->set_resonance(r, resonance_mhz);
  const std::string name = "resonant_droop_" + std::to_string(std::lround(resonance_mhz));
  if (!env.load_workload(name, workload)) return false;
  env.cfg.request.assign(kNumCores, kRatio);
  env.cfg.floor.assign(kNumCores, 40);
  if (!env.bring_up(ctrl)) return false;
  env.plant->set_workload(&workload);
  return env.h.check(env.wait_settled(400000), "settled at ratio %u", kRatio);
}

void set_guardbands(TopEnv& env, const std::vector<uint32_t>& guard) {
  for (unsigned r = 0; r < kNumRails; ++r) {
    env.cfg.guardband[r] = guard[r];
    env.write(LM_VF_GUARD(r), guard[r]);
  }
  env.commit();
  env.h.check(env.wait_settled(400000), "settled after a guardband change");
}

// FIXED GUARDBAND
// Bisection on every rail at once, each rail on its own failures: the
// smallest guardband whose trial records no timing failure. The answer is
// then measured again, and a rail that fails in that run moves up a code.
Window fixed_guardband(TopEnv& env, const RunLength& length, std::vector<uint32_t>& guard) {
  Harness& h = env.h;
  std::vector<uint32_t> low(kNumRails, 0), high(kNumRails, kGuardMax);
  std::vector<bool> low_known(kNumRails, false);

  set_guardbands(env, high);
  h.step(length.settle * env.cfg.interval_cycles);
  Window top = measure(env, length.measure);
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.check(top.failures[r] == 0, "rail %u meets timing at the largest guardband %u", r, kGuardMax);
  }

  auto open = [&] {
    for (unsigned r = 0; r < kNumRails; ++r) {
      if (high[r] > low[r] + 1 || (!low_known[r] && high[r] > 0)) return true;
    }
    return false;
  };
  while (open()) {
    for (unsigned r = 0; r < kNumRails; ++r) {
      const bool rail_open = high[r] > low[r] + 1 || (!low_known[r] && high[r] > 0);
      guard[r] = rail_open ? (low_known[r] ? (low[r] + high[r]) / 2 : high[r] / 2) : high[r];
    }
    set_guardbands(env, guard);
    h.step(length.settle * env.cfg.interval_cycles);
    const Window trial = measure(env, length.measure);
    for (unsigned r = 0; r < kNumRails; ++r) {
      if (guard[r] == high[r]) continue;
      if (trial.failures[r] == 0) {
        high[r] = guard[r];
      } else {
        low[r] = guard[r];
        low_known[r] = true;
      }
    }
    h.note("trial guardbands %u %u %u %u, failures %llu %llu %llu %llu", guard[0],
           guard[std::min(1u, kNumRails - 1)], guard[std::min(2u, kNumRails - 1)],
           guard[kNumRails - 1], static_cast<unsigned long long>(trial.failures[0]),
           static_cast<unsigned long long>(trial.failures[std::min(1u, kNumRails - 1)]),
           static_cast<unsigned long long>(trial.failures[std::min(2u, kNumRails - 1)]),
           static_cast<unsigned long long>(trial.failures[kNumRails - 1]));
  }

  guard = high;
  for (unsigned attempt = 0; attempt < 4; ++attempt) {
    set_guardbands(env, guard);
    h.step(length.settle * env.cfg.interval_cycles);
    const Window final_window = measure(env, length.measure);
    bool clean = true;
    for (unsigned r = 0; r < kNumRails; ++r) {
      if (final_window.failures[r] != 0) {
        ++guard[r];
        clean = false;
      }
    }
    if (clean) return final_window;
  }
  Window failed;
  for (unsigned r = 0; r < kNumRails; ++r) failed.failures[r] = 1;
  return failed;
}

// ADAPTIVE GUARDBAND
// The static guardband stays at its reset value, with the fused maximum at 0
// so that the offset starts there and a fused minimum that lets it trim the
// whole guardband. The fixed run's answer is not used.
//
// Both droop levels assert 4 codes above need and release at 5. A level-1
// band above the level-2 one would sit over the trimmed rail and throttle it
// without a stretch for lm_agb to count. The bursts of the workload start 5
// to 10 stretches a window even at the reset guardband, so the step-down
// target must be above that or the offset never leaves the fused maximum.
void program_adaptive(TopEnv& env) {
  for (unsigned level = 0; level < 2; ++level) {
    env.cfg.margin_set[level] = kMarginSet;
    env.cfg.margin_rel[level] = kMarginRelease;
  }
}

Window adaptive_guardband(TopEnv& env, const RunLength& length, std::vector<int>& offset,
                          uint64_t& failures) {
  Harness& h = env.h;
  env.write(LM_AGB_WINDOW, (kAgbWindow << LM_AGB_WINDOW_WINDOW_SHIFT) |
                               (kAgbStep << LM_AGB_WINDOW_STEP_SHIFT) |
                               (kAgbHold << LM_AGB_WINDOW_HOLD_SHIFT));
  env.write(LM_AGB_TARGET, (kAgbTarget << LM_AGB_TARGET_LOW_SHIFT) |
                               (kAgbTarget << LM_AGB_TARGET_HIGH_SHIFT));
  const uint64_t failures_before = env.plant->timing_failures();
  env.commit();
  h.step(length.adapt * env.cfg.interval_cycles);
  const Window window = measure(env, length.measure);
  failures = env.plant->timing_failures() - failures_before;
  const std::vector<uint32_t> l2 = env.droop_events(1);
  for (unsigned r = 0; r < kNumRails; ++r) {
    const uint32_t status = env.read(LM_AGB_RAIL(r));
    const uint32_t steps = env.read(LM_AGB_RAIL_STEPS(r));
    offset[r] = static_cast<int8_t>(status & LM_AGB_RAIL_OFFSET_MASK);
    h.note("rail %u: offset %d, last window count %u, steps up %u down %u, flags 0x%02x, level-2 events %u",
           r, offset[r], status >> LM_AGB_RAIL_COUNT_SHIFT, steps & 0xFFFF, steps >> 16,
           env.read(LM_RAIL_FLAGS(r)), l2[r]);
  }
  h.note("adaptive run: %llu stretched core cycles",
         static_cast<unsigned long long>(env.plant->stretch_cycles()));
  return window;
}

// TARGET
int guardband_run(const TestArgs& args, const std::vector<double>& resonances,
                  const RunLength& length) {
  TopEnv report_env(args);
  Harness& h = report_env.h;
  report_env.report("Guardband on the resonant-droop workload at ratio 120, fixed against adaptive");
  report_env.report("Voltages are interval means of the die voltage, with the regulator output in parentheses");
  report_env.report("Lowest is the lowest die voltage of any cycle in the measurement, fixed / adaptive");
  report_env.report(
      "resonance MHz  rail  fixed codes  fixed mV        adaptive mV     saved mV       offset  adaptive failures  lowest mV");

  bool pass = true;
  for (double mhz : resonances) {
    const uint32_t base_ctrl = kEnBlock | kEnTherm | kEnVfseq | kEnAlloc;

    // Fixed run, droop response and adaptive guardband off
    TopEnv fixed_env(args);
    Workload fixed_workload;
    std::vector<uint32_t> guard(kNumRails, 0);
    Window fixed;
    fixed_env.checker->set_timing_check(false);
    if (start(fixed_env, mhz, base_ctrl, fixed_workload)) {
      fixed = fixed_guardband(fixed_env, length, guard);
    }
    pass &= h.check(fixed_env.h.failures() == 0, "%.0f MHz fixed run: %llu failed checks", mhz,
                    static_cast<unsigned long long>(fixed_env.h.failures()));

    // Adaptive run, the same workload and seed
    TopEnv adaptive_env(args);
    for (unsigned r = 0; r < kNumRails; ++r) {
      adaptive_env.fuse_agb_max[r] = 0;
      adaptive_env.fuse_agb_min[r] = -static_cast<int32_t>(kGuardMax);
    }
    Workload adaptive_workload;
    std::vector<int> offset(kNumRails, 0);
    uint64_t adaptive_failures = 0;
    Window adaptive;
    program_adaptive(adaptive_env);
    if (start(adaptive_env, mhz, base_ctrl | kEnDroop | kEnAgb, adaptive_workload)) {
      adaptive = adaptive_guardband(adaptive_env, length, offset, adaptive_failures);
    }
    pass &= h.check(adaptive_env.h.failures() == 0, "%.0f MHz adaptive run: %llu failed checks", mhz,
                    static_cast<unsigned long long>(adaptive_env.h.failures()));

    for (unsigned r = 0; r < kNumRails; ++r) {
      const double saved = fixed.mean_mv[r] - adaptive.mean_mv[r];
      char line[240];
      std::snprintf(line, sizeof(line),
                    "%13.0f  %4u  %11u  %6.1f (%6.1f) %6.1f (%6.1f) %5.1f (%5.1f)  %6d  %17llu  %5.1f / %5.1f",
                    mhz, r, guard[r], fixed.mean_mv[r], fixed.vreg_mv[r], adaptive.mean_mv[r],
                    adaptive.vreg_mv[r], saved, fixed.vreg_mv[r] - adaptive.vreg_mv[r], offset[r],
                    static_cast<unsigned long long>(adaptive_failures), fixed.lowest_mv[r],
                    adaptive.lowest_mv[r]);
      report_env.report(line);
      pass &= h.check(saved >= kTargetMv, "%.0f MHz rail %u: adaptive %.1f mV below the fixed guardband",
                      mhz, r, saved);
    }
    pass &= h.check(adaptive_failures == 0, "%.0f MHz: no timing failure with the adaptive guardband (%llu)",
                    mhz, static_cast<unsigned long long>(adaptive_failures));
  }
  report_env.report(pass ? "guardband target met" : "guardband target missed");
  h.check(pass, "guardband target");
  return report_env.finish();
}

int guardband_full(const TestArgs& args) {
  return guardband_run(args, {50.0, 100.0, 150.0}, RunLength{40, 200, 600});
}

int guardband_short(const TestArgs& args) {
  return guardband_run(args, {100.0}, RunLength{20, 60, 300});
}

RegisterTest register_guardband("guardband", guardband_full);
RegisterTest register_guardband_short("guardband_short", guardband_short);

}  // namespace
}  // namespace lm
