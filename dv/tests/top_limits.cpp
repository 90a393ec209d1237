// Current, thermal and critical-temperature runs, and saturation and release
// of every limit loop, in closed loop with the plant.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <string>

#include "lm_regs.h"
#include "top_env.h"
#include "top_loops.h"

namespace lm {
namespace {

constexpr uint32_t kAllEnables =
    kEnBlock | kEnDroop | kEnTherm | kEnPmeter | kEnCal | kEnLimit | kEnAlloc | kEnVfseq;
constexpr uint32_t kRequest = 164;
constexpr uint32_t kFloor = 40;
constexpr uint32_t kTempLimitOff = 1023;
constexpr double kCodesPerC = 8.0;  // thermal code, 0.125 C per LSB
constexpr double kTelPerAmp = 32.0;  // telemetry current, 1/32 A per LSB

// Hot cores are spread over the rails, two on each rail at the default size.
bool hot_core(unsigned core) { return core % 4 == 0; }

uint32_t temp_code(double celsius) { return static_cast<uint32_t>(std::lround(celsius * kCodesPerC)); }

// CRITICAL TEMPERATURE CHECKER
// Follows the critical flag of every core from the thermal codes at the port
// and checks every cycle that the throttle output carries the emergency level
// while the flag is set. A code in cycle t sets the flag in t+2 and the
// throttle in t+3.
class CriticalChecker {
 public:
  CriticalChecker(Harness& harness, uint32_t set, uint32_t clear, uint32_t level)
      : harness_(harness), set_(set), clear_(clear), level_(level),
        codes_(kNumCores), flag_(kNumCores, false), rises_(kNumCores, 0) {
    id_ = harness_.add_callback(Stage::kChecker, [this](Harness&) { on_edge(); });
  }
  ~CriticalChecker() { harness_.remove_callback(id_); }
  CriticalChecker(const CriticalChecker&) = delete;
  CriticalChecker& operator=(const CriticalChecker&) = delete;

  unsigned rises(unsigned core) const { return rises_[core]; }
  uint64_t flagged_cycles() const { return flagged_cycles_; }
  uint64_t misses() const { return misses_; }

 private:
  void on_edge() {
    for (unsigned c = 0; c < kNumCores; ++c) {
      // Throttle of this cycle against the flag of the previous one
      if (flag_[c]) {
        ++flagged_cycles_;
        if (harness_.out().lm_core_throttle[c] < level_) {
          ++misses_;
          harness_.check(false, "core %u throttle %u below the emergency level %u while critical",
                         c, harness_.out().lm_core_throttle[c], level_);
        }
      }
      std::deque<uint32_t>& codes = codes_[c];
      codes.push_back(harness_.in().therm_lm_code[c]);
      if (codes.size() < 3) continue;
      const uint32_t code = codes.front();
      codes.pop_front();
      const bool next = code >= set_ ? true : (code < clear_ ? false : flag_[c]);
      if (next && !flag_[c]) ++rises_[c];
      flag_[c] = next;
    }
  }

  Harness& harness_;
  uint32_t set_, clear_, level_;
  std::vector<std::deque<uint32_t>> codes_;
  std::vector<bool> flag_;
  std::vector<unsigned> rises_;
  uint64_t flagged_cycles_ = 0;
  uint64_t misses_ = 0;
  int id_ = 0;
};

// CURRENT LOOP GAINS
// The documented pair first, then in a full run the four corners of 0.75 and
// 1.25 times each gain.
struct CurrentGains {
  uint32_t kp, ki;
};

std::vector<CurrentGains> current_gains(const TopConfig& cfg, bool full) {
  std::vector<CurrentGains> gains = {{cfg.curr_kp, cfg.curr_ki}};
  if (!full) return gains;
  for (uint32_t kp_quarters : {3u, 5u}) {
    for (uint32_t ki_quarters : {3u, 5u}) {
      gains.push_back({cfg.curr_kp * kp_quarters / 4, cfg.curr_ki * ki_quarters / 4});
    }
  }
  return gains;
}

// COMMON SETUP
struct LoopRun {
  TopEnv env;
  Workload heavy, light;
  bool ok = false;
  bool pass = true;

  explicit LoopRun(const TestArgs& args) : env(args) {
    if (env.reference) env.reference->set_mismatch_limit(1 << 16);
    TopConfig& cfg = env.cfg;
    cfg.sust_limit = 0xFFFFFF;
    cfg.burst_limit = 0xFFFFFF;
    cfg.sust_shift = 10;
    cfg.burst_shift = 5;
    cfg.trim_range = 5000;
    cfg.request.assign(kNumCores, kRequest);
    cfg.floor.assign(kNumCores, kFloor);
    cfg.temp_limit.assign(kNumCores, kTempLimitOff);
    // The plant's hot core moves about 0.3 C per ratio code through a 100 us
    // thermal pole, behind about 6 intervals of sensor period and filter.
    // These gains place the closed loop near 0.05 rad per interval with
    // damping near 0.8. The package loops keep their documented tuning.
    cfg.therm_kp = 11000;
    cfg.therm_ki = 400;
    cfg.guardband.assign(kNumRails, kHeavyLoadGuardband);
    if (!env.bring_up(kAllEnables)) return;
    if (!env.load_workload("vector", heavy) || !env.load_workload("idle", light)) return;
    env.write(LM_IRQ_ENABLE, (1u << LM_IRQ_THERM_CRIT_SHIFT) | (1u << LM_IRQ_ALLOC_INFEASIBLE_SHIFT));
    // Bring-up can end with the cores at their requested ratio, where the
    // workload on every core in one cycle is a current step that no response
    // within the latency ceilings covers.
    set_workloads([&](unsigned) { return &heavy; });
    env.plant->set_workload(&heavy);
    ok = true;
  }

  // Spreads a workload change over the cores, as in the capping run.
  void set_workloads(const std::function<const Workload*(unsigned)>& choose) {
    for (unsigned c = 0; c < kNumCores; ++c) {
      env.plant->set_core_workload(c, choose(c));
      env.h.step(32);
    }
  }

  void apply_requests() {
    env.program_requests(env.cfg);
    env.commit();
  }

  void write_package(double sust, double burst) {
    env.cfg.sust_limit = static_cast<uint32_t>(sust);
    env.cfg.burst_limit = static_cast<uint32_t>(burst);
    env.cfg.trim_range = static_cast<uint32_t>(std::min(0xFFFFFF * 1.0, 0.02 * sust));
    env.write(LM_LIM_SUST_LIMIT, env.cfg.sust_limit);
    env.write(LM_LIM_BURST_LIMIT, env.cfg.burst_limit);
    env.write(LM_LIM_TRIM_RANGE, env.cfg.trim_range);
  }

  uint32_t target(unsigned core) {
    return (env.read(LM_CORE_RATIO(core)) & LM_CORE_RATIO_ALLOC_TARGET_MASK) >>
           LM_CORE_RATIO_ALLOC_TARGET_SHIFT;
  }

  void report(const char* name, const char* unit, double limit, const Settling& s,
              const char* extra = "") {
    char line[220];
    std::snprintf(line, sizeof(line), "%-38s %9.2f %-2s  %9.0f  %9.2f  %8.2f  %s", name, limit, unit,
                  s.settle_us, s.mean, s.peak_mean8, extra);
    env.report(line);
  }

  void write_current_gains(const CurrentGains& gains) {
    env.write(LM_LIM_CURR_GAIN, gains.kp | (gains.ki << 16));
    env.commit();
  }

  int finish(const char* what) {
    env.report(pass ? std::string(what) + " targets met" : std::string(what) + " targets missed");
    list_mismatches(env);
    return env.finish();
  }
};

const char* kHeader = "phase                                  limit          settle us       mean  peak 8 mean";

// CURRENT AND THERMAL BINDING
int limits(const TestArgs& args) {
  LoopRun run(args);
  if (!run.ok) return run.env.finish();
  TopEnv& env = run.env;
  Harness& h = env.h;
  TopConfig& cfg = env.cfg;
  IntervalProbe probe(h, *env.plant);
  const unsigned quick = args.full ? 1 : 4;

  // Demand of rail 0 with every limit lifted
  double demand_amps = 0;
  for (unsigned n = 0; n < 150 / std::min(quick, 2u); ++n) {
    next_interval(h);
    if (n >= 100 / std::min(quick, 2u)) demand_amps += probe.rail_amps(0);
  }
  demand_amps /= 50 / std::min(quick, 2u);
  env.report("Limit loops with the plant, package limits lifted");
  char text[160];
  std::snprintf(text, sizeof(text), "rail 0 demand on the vector workload: %.1f A", demand_amps);
  env.report(text);
  env.report(kHeader);

  // Rail 0 peak current. The other rails keep their targets.
  struct CurrentPhase {
    const char* name;
    double fraction;
  };
  const CurrentPhase current_phases[] = {
      {"current 0.8 x demand", 0.8},
      {"current down 10%", 0.72},
      {"current up 10%", 0.8},
  };
  // Each corner starts from the lifted limit, as the documented pair does.
  bool lifted = true;
  for (const CurrentGains& gains : current_gains(cfg, args.full)) {
    if (!lifted) {
      env.write(LM_LIM_CURR_LIMIT(0), 0xFFFF);
      env.commit();
      for (unsigned n = 0; n < 100; ++n) next_interval(h);
    }
    lifted = false;
    run.write_current_gains(gains);
    char gain_text[40];
    std::snprintf(gain_text, sizeof(gain_text), "kp %u, ki %u", gains.kp, gains.ki);
    for (const CurrentPhase& phase : current_phases) {
      // Each gain pair gets rows of its own.
      char row[60];
      std::snprintf(row, sizeof(row), "%s, kp %u ki %u", phase.name, gains.kp, gains.ki);
      const uint32_t code = static_cast<uint32_t>(std::lround(phase.fraction * demand_amps * kTelPerAmp));
      const double limit_amps = code / kTelPerAmp;
      env.write(LM_LIM_CURR_LIMIT(0), code);
      env.commit();
      std::vector<double> amps;
      bool others_kept = true;
      for (unsigned n = 0; n < 400 / quick; ++n) {
        next_interval(h);
        amps.push_back(probe.rail_amps(0));
        if (n % 8 == 7) {
          for (unsigned c = kCoresPerRail; c < kNumCores; c += 3) others_kept &= run.target(c) == kRequest;
        }
      }
      const Settling s = settle(amps, limit_amps, 0.02 * limit_amps, 0.02 * limit_amps);
      const double error = 100.0 * (s.mean - limit_amps) / limit_amps;
      run.report(row, "A", limit_amps, s);
      run.pass &= h.check(s.settled && s.settle_us <= 200.0, "%s, %s: settled in %.0f us", phase.name,
                          gain_text, s.settle_us);
      run.pass &= h.check(std::fabs(error) <= 2.0, "%s, %s: mean rail current within 2%% (%.2f%%)",
                          phase.name, gain_text, error);
      run.pass &= h.check(others_kept, "%s, %s: cores of the other rails keep their requests",
                          phase.name, gain_text);
    }
  }
  env.write(LM_LIM_CURR_LIMIT(0), 0xFFFF);
  env.commit();
  run.write_current_gains(current_gains(cfg, false).front());

  // Hot cores heat through the thermal network from a cool package.
  run.set_workloads([&](unsigned) { return &run.light; });
  for (unsigned n = 0; n < 300; ++n) next_interval(h);

  struct ThermalPhase {
    const char* name;
    double limit_c;
  };
  const ThermalPhase thermal_phases[] = {
      {"thermal, hot cores step to heavy", 75.0},
      {"thermal limit down 5 C", 70.0},
      {"thermal limit up 5 C", 75.0},
  };
  bool first = true;
  for (const ThermalPhase& phase : thermal_phases) {
    cfg.temp_limit.assign(kNumCores, temp_code(phase.limit_c));
    run.apply_requests();
    if (first) {
      run.set_workloads([&](unsigned c) { return hot_core(c) ? &run.heavy : &run.light; });
      first = false;
    }
    std::vector<std::vector<double>> temps(kNumCores);
    bool cool_kept = true;
    double cool_peak = 0;
    for (unsigned n = 0; n < 400 / quick; ++n) {
      next_interval(h);
      for (unsigned c = 0; c < kNumCores; ++c) {
        temps[c].push_back(probe.temp_c(c));
        if (!hot_core(c)) cool_peak = std::max(cool_peak, probe.temp_c(c));
      }
      if (n % 8 == 7) {
        for (unsigned c = 1; c < kNumCores; c += 2) cool_kept &= run.target(c) == kRequest;
      }
    }
    Settling worst;
    worst.settled = true;
    for (unsigned c = 0; c < kNumCores; ++c) {
      if (!hot_core(c)) continue;
      const Settling s = settle(temps[c], phase.limit_c, 3.0, 1.0);
      if (!s.settled || (worst.settled && s.settle_us >= worst.settle_us)) worst = s;
      run.pass &= h.check(s.settled && s.settle_us <= 200.0, "%s: core %u settled in %.0f us",
                          phase.name, c, s.settle_us);
    }
    std::snprintf(text, sizeof(text), "cool cores peak %.1f C", cool_peak);
    run.report(phase.name, "C", phase.limit_c, worst, text);
    run.pass &= h.check(cool_kept, "%s: cool cores keep their requests", phase.name);
    run.pass &= h.check(cool_peak < phase.limit_c - 3.0, "%s: cool cores stay below the limit",
                        phase.name);
  }

  // Critical temperature on core 0, its thermal loop released. The trip
  // points are lowered in order, so core 0 crosses the critical point on
  // the vector workload.
  const uint32_t crit_set = temp_code(85.0), crit_clear = temp_code(81.0);
  const uint32_t emergency = (cfg.therm_ctrl & LM_THERM_CTRL_EMERG_THROTTLE_MASK) >>
                             LM_THERM_CTRL_EMERG_THROTTLE_SHIFT;
  cfg.therm_warn = temp_code(79.0) | (temp_code(77.0) << 16);
  cfg.therm_high = temp_code(83.0) | (temp_code(81.0) << 16);
  cfg.therm_crit = crit_set | (crit_clear << 16);
  env.write(LM_THERM_WARN, cfg.therm_warn);
  env.write(LM_THERM_HIGH, cfg.therm_high);
  env.write(LM_THERM_CRIT, cfg.therm_crit);
  cfg.temp_limit[0] = kTempLimitOff;
  env.program_requests(cfg);
  env.commit();
  env.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  {
    CriticalChecker critical(h, crit_set, crit_clear, emergency);
    bool irq_seen = false;
    for (unsigned n = 0; n < 300 / quick; ++n) {
      next_interval(h);
      irq_seen |= h.out().lm_irq;
    }
    const uint32_t status = env.read(LM_IRQ_STATUS);
    unsigned other_rises = 0;
    for (unsigned c = 1; c < kNumCores; ++c) other_rises += critical.rises(c);
    std::snprintf(text, sizeof(text),
                  "critical on core 0: %u rises, %llu critical cycles, %llu without throttle %u",
                  critical.rises(0), static_cast<unsigned long long>(critical.flagged_cycles()),
                  static_cast<unsigned long long>(critical.misses()), emergency);
    env.report(text);
    run.pass &= h.check(critical.rises(0) > 0, "core 0 reached the critical temperature");
    run.pass &= h.check(critical.misses() == 0, "emergency throttle on every critical cycle");
    run.pass &= h.check(other_rises == 0, "no other core critical (%u rises)", other_rises);
    run.pass &= h.check((status >> LM_IRQ_THERM_CRIT_SHIFT) & 1, "THERM_CRIT interrupt status set");
    run.pass &= h.check(irq_seen, "interrupt output raised");
  }
  return run.finish("limit loop");
}

// SATURATION AND RELEASE
// A loop held in saturation keeps its state exactly where the tracking clamp
// and the range put it, so nothing is stored to unwind. On release its output
// moves toward the new limit in the first pass and settles like a step.
int windup(const TestArgs& args) {
  LoopRun run(args);
  if (!run.ok) return run.env.finish();
  TopEnv& env = run.env;
  Harness& h = env.h;
  TopConfig& cfg = env.cfg;
  IntervalProbe probe(h, *env.plant);

  // One rail's worth of sensor baselines is read in the middle of every
  // interval, in turn, so a run with the model compares the baselines that
  // the droop thresholds are formed from. The reads sit away from the
  // test's own reads after each tick.
  unsigned since_tick = 0, baseline_next = 0;
  const int baseline_reads = h.add_callback(Stage::kChecker, [&](Harness& hh) {
    since_tick = hh.tick() ? 0 : since_tick + 1;
    if (since_tick != 200) return;
    for (unsigned i = 0; i < kCoresPerRail; ++i) {
      ApbTransfer read;
      read.addr = LM_SNS_BASELINE(baseline_next);
      hh.apb_post(read);
      baseline_next = (baseline_next + 1) % kNumCores;
    }
  });

  const unsigned quick = args.full ? 1 : 4;
  const unsigned hold = 400 / quick;
  const unsigned release = 400 / quick;
  // The short run still releases the current loop for longer than the 200 us
  // it is held to, so a late excursion inside that time fails it too.
  const unsigned release_current = args.full ? 400 : 256;
  const double limit = 250000.0;
  const double below_floors = 40000.0;
  const uint32_t margin = std::min<uint32_t>(cfg.aw_margin * kNumCores, 0xFFFF);
  const uint32_t floor_sum = kFloor * kNumCores;
  char text[200];

  env.report("Saturation and release of every limit loop");
  env.report(kHeader);

  double window = 0;
  auto interval_power = [&]() {
    next_interval(h);
    const double power = env.plant->intervals().back().pkg_nj;
    window += (power - window) / 32.0;
    return power;
  };
  auto sub_budget = [&](bool sustained) {
    const uint32_t budgets = env.read(LM_LIM_SUB_BUDGET);
    return sustained ? budgets & 0xFFFF : budgets >> 16;
  };
  auto infeasible = [&]() {
    return ((env.read(LM_PKG_FLAGS) >> LM_PKG_FLAGS_ALLOC_INFEASIBLE_SHIFT) & 1) != 0;
  };

  // Held below the floors, the package loop waits one margin below the floor
  // sum, the allocator reports infeasible and every core sits at its floor.
  auto hold_infeasible = [&](const char* name, bool sustained) {
    env.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
    bool flagged = true, floors = true, waiting = true, trim_held = true;
    int32_t trim_first = 0;
    for (unsigned n = 0; n < hold; ++n) {
      interval_power();
      if (n < 16) continue;
      flagged &= infeasible();
      const uint32_t sum = env.read(LM_ALLOC_LEVEL) >> LM_ALLOC_LEVEL_SUM_SHIFT;
      waiting &= sum == floor_sum && sub_budget(sustained) == floor_sum - margin;
      const int32_t trim = static_cast<int32_t>(env.read(LM_LIM_TRIM));
      if (n == 16) trim_first = trim;
      trim_held &= trim == trim_first;
      if (n % 16 == 0) {
        for (unsigned c = 0; c < kNumCores; c += 5) floors &= run.target(c) == kFloor;
      }
    }
    const uint32_t status = env.read(LM_IRQ_STATUS);
    std::snprintf(text, sizeof(text), "%-38s %9.0f nJ  infeasible %s, budget %s, trim %s", name,
                  below_floors, flagged ? "held" : "lost", waiting ? "one margin below" : "off",
                  trim_held ? "held" : "moved");
    env.report(text);
    run.pass &= h.check(flagged, "%s: allocation infeasible throughout", name);
    run.pass &= h.check(floors, "%s: every core at its floor", name);
    run.pass &= h.check(waiting, "%s: budget one margin below the floor sum", name);
    run.pass &= h.check(!sustained || trim_held, "%s: trim held", name);
    run.pass &= h.check((status >> LM_IRQ_ALLOC_INFEASIBLE_SHIFT) & 1,
                        "%s: ALLOC_INFEASIBLE interrupt status set", name);
    run.pass &= h.check(h.out().lm_irq, "%s: interrupt output high", name);
  };

  auto release_package = [&](const char* name, double target, double burst_limit, bool sustained) {
    std::vector<double> power;
    double window_peak = 0;
    uint32_t first_budget = 0;
    for (unsigned n = 0; n < release; ++n) {
      power.push_back(interval_power());
      if (n == 0) first_budget = sub_budget(sustained);
      window_peak = std::max(window_peak, window);
    }
    const Settling s = settle(power, target, 0.02 * target, 0.02 * target);
    const double error = 100.0 * (s.mean - target) / target;
    std::snprintf(text, sizeof(text), "first peak 8 %.3f, burst window peak %.3f of %.0f",
                  peak_mean8(power) / target, window_peak / burst_limit, burst_limit);
    run.report(name, "nJ", target, s, text);
    run.pass &= h.check(first_budget > floor_sum - margin, "%s: budget rises in the first pass (%u)",
                        name, first_budget);
    run.pass &= h.check(s.settled && s.settle_us <= 200.0, "%s: settled in %.0f us", name, s.settle_us);
    run.pass &= h.check(std::fabs(error) <= 2.0, "%s: mean within 2%% (%.2f%%)", name, error);
    run.pass &= h.check(window_peak < 1.05 * burst_limit, "%s: burst window peak %.3f of the limit",
                        name, window_peak / burst_limit);
    run.pass &= h.check(!infeasible(), "%s: infeasible flag cleared", name);
  };

  // Sustained loop
  run.write_package(limit, 1.2 * limit);
  env.commit();
  for (unsigned n = 0; n < 300 / quick; ++n) interval_power();
  run.write_package(below_floors, 1.2 * limit);
  env.commit();
  hold_infeasible("sustained below the floors", true);
  run.write_package(limit, 1.2 * limit);
  env.commit();
  release_package("sustained released", limit, 1.2 * limit, true);

  // Burst loop, the sustained limit above demand
  run.write_package(2.8 * limit, below_floors);
  env.commit();
  hold_infeasible("burst below the floors", false);
  run.write_package(2.8 * limit, limit);
  env.commit();
  release_package("burst released", limit, limit, false);

  // A loop driven to zero holds its output at zero and rises in the first
  // pass after release.
  auto held_at_zero = [&](const char* name, const std::vector<uint32_t>& outputs) {
    bool zero = outputs.size() >= 2;
    for (size_t k = outputs.size() / 2; k < outputs.size(); ++k) zero &= outputs[k] == 0;
    run.pass &= h.check(zero, "%s: output held at 0 over the second half of the hold", name);
    return zero;
  };

  // Current loop of rail 0, package limits lifted
  run.write_package(0xFFFFFF, 0xFFFFFF);
  env.commit();
  double demand_amps = 0;
  for (unsigned n = 0; n < 100 / std::min(quick, 2u); ++n) {
    next_interval(h);
    if (n >= 50 / std::min(quick, 2u)) demand_amps += probe.rail_amps(0);
  }
  demand_amps /= 50 / std::min(quick, 2u);
  for (const CurrentGains& gains : current_gains(cfg, args.full)) {
    run.write_current_gains(gains);
    char gain_text[40];
    std::snprintf(gain_text, sizeof(gain_text), "kp %u, ki %u", gains.kp, gains.ki);
    env.write(LM_LIM_CURR_LIMIT(0), static_cast<uint32_t>(kTelPerAmp));
    env.commit();
    std::vector<uint32_t> ceilings;
    for (unsigned n = 0; n < hold; ++n) {
      next_interval(h);
      ceilings.push_back(env.read(LM_LIM_RAIL_CEIL(0)) & 0xFF);
    }
    const bool current_held = held_at_zero("current at 1 A", ceilings);
    char held_row[60];
    std::snprintf(held_row, sizeof(held_row), "current at 1 A, kp %u ki %u", gains.kp, gains.ki);
    std::snprintf(text, sizeof(text), "%-38s %9.2f A   rail ceiling %s", held_row, 1.0,
                  current_held ? "held at 0" : "not held");
    env.report(text);

    const uint32_t code = static_cast<uint32_t>(std::lround(0.8 * demand_amps * kTelPerAmp));
    const double limit_amps = code / kTelPerAmp;
    env.write(LM_LIM_CURR_LIMIT(0), code);
    env.commit();
    std::vector<double> amps;
    uint32_t first_ceiling = 0;
    for (unsigned n = 0; n < release_current; ++n) {
      next_interval(h);
      amps.push_back(probe.rail_amps(0));
      if (n == 0) first_ceiling = env.read(LM_LIM_RAIL_CEIL(0)) & 0xFF;
    }
    const Settling s = settle(amps, limit_amps, 0.02 * limit_amps, 0.02 * limit_amps);
    const double error = 100.0 * (s.mean - limit_amps) / limit_amps;
    std::snprintf(text, sizeof(text), "first peak 8 %.3f of the limit", peak_mean8(amps) / limit_amps);
    char row[60];
    std::snprintf(row, sizeof(row), "current released, kp %u ki %u", gains.kp, gains.ki);
    run.report(row, "A", limit_amps, s, text);
    run.pass &= h.check(first_ceiling > 0, "current released, %s: ceiling rises in the first pass",
                        gain_text);
    run.pass &= h.check(s.settled && s.settle_us <= 200.0, "current released, %s: settled in %.0f us",
                        gain_text, s.settle_us);
    run.pass &= h.check(std::fabs(error) <= 2.0, "current released, %s: mean within 2%% (%.2f%%)",
                        gain_text, error);
  }
  env.write(LM_LIM_CURR_LIMIT(0), 0xFFFF);
  env.commit();
  run.write_current_gains(current_gains(cfg, false).front());

  // Thermal loops of the hot cores, held below ambient
  run.set_workloads([&](unsigned c) { return hot_core(c) ? &run.heavy : &run.light; });
  const double release_c = 75.0;
  for (unsigned c = 0; c < kNumCores; ++c) {
    cfg.temp_limit[c] = temp_code(hot_core(c) ? 35.0 : release_c);
  }
  run.apply_requests();
  std::vector<std::vector<uint32_t>> therm_ceilings(kNumCores);
  auto therm_ceiling = [&](unsigned c) {
    return (env.read(LM_CORE_RATIO(c)) & LM_CORE_RATIO_LIM_THERM_CEIL_MASK) >>
           LM_CORE_RATIO_LIM_THERM_CEIL_SHIFT;
  };
  // The hold is not shortened in the short run, because the hot cores must
  // cool below the release limit through the 100 us thermal pole first.
  for (unsigned n = 0; n < 400; ++n) {
    next_interval(h);
    for (unsigned c = 0; c < kNumCores; c += 4) therm_ceilings[c].push_back(therm_ceiling(c));
  }
  bool thermal_held = true;
  for (unsigned c = 0; c < kNumCores; c += 4) thermal_held &= held_at_zero("thermal below ambient", therm_ceilings[c]);
  std::snprintf(text, sizeof(text), "%-38s %9.2f C   thermal ceilings %s", "thermal below ambient",
                35.0, thermal_held ? "held at 0" : "not held");
  env.report(text);
  cfg.temp_limit.assign(kNumCores, temp_code(release_c));
  run.apply_requests();
  std::vector<std::vector<double>> temps(kNumCores);
  for (unsigned n = 0; n < release; ++n) {
    next_interval(h);
    for (unsigned c = 0; c < kNumCores; c += 4) {
      temps[c].push_back(probe.temp_c(c));
      if (n == 0) {
        const uint32_t ceiling = therm_ceiling(c);
        run.pass &= h.check(ceiling > 0, "thermal released: core %u ceiling rises in the first pass (%u, %.2f C)",
                            c, ceiling, probe.temp_c(c));
      }
    }
  }
  Settling worst;
  worst.settled = true;
  double worst_peak = 0;
  for (unsigned c = 0; c < kNumCores; c += 4) {
    const Settling s = settle(temps[c], release_c, 3.0, 1.0);
    if (!s.settled || (worst.settled && s.settle_us >= worst.settle_us)) worst = s;
    worst_peak = std::max(worst_peak, peak_mean8(temps[c]));
    run.pass &= h.check(s.settled && s.settle_us <= 200.0, "thermal released: core %u settled in %.0f us",
                        c, s.settle_us);
  }
  std::snprintf(text, sizeof(text), "first peak 8 %.2f C", worst_peak);
  run.report("thermal released", "C", release_c, worst, text);
  h.remove_callback(baseline_reads);
  return run.finish("windup");
}

RegisterTest register_limits("limits", limits);
RegisterTest register_windup("windup", windup);

}  // namespace
}  // namespace lm
