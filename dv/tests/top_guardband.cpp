#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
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

// Adaptive run firmware. Level 2 and the throttle ramp take their reset values
// from the register map unless a sweep option replaces them, and lm_agb
// keeps its reset configuration.
constexpr int32_t kMarginSet = static_cast<int8_t>((LM_SNS_MARGIN_RESET & LM_SNS_MARGIN_SET_L2_MASK) >>
                                                   LM_SNS_MARGIN_SET_L2_SHIFT);
constexpr int32_t kMarginRelease = static_cast<int8_t>((LM_SNS_MARGIN_RESET & LM_SNS_MARGIN_REL_L2_MASK) >>
                                                       LM_SNS_MARGIN_REL_L2_SHIFT);
constexpr uint32_t kRampDwell = (LM_DROOP_CTRL_RESET & LM_DROOP_CTRL_RAMP_DWELL_MASK) >> LM_DROOP_CTRL_RAMP_DWELL_SHIFT;
constexpr uint32_t kAgbWindow = 16;  // intervals, the reset window

// A rail between bursts may have a core stretched or throttled in at most
// this share of its cycles.
constexpr double kQuietShare = 0.05;

// The fused-minimum characterization runs on its own stimulus seed, this far
// from the judged run's.
constexpr uint64_t kCharacterizationSeed = 1000;

// Each resonant-droop loop starts with its burst of 128 cycles. The rail is
// taken as quiet from 384 cycles after the burst, when the ringing is gone,
// plus the throttle's ramp out of level 2, to the end of the loop.
constexpr uint64_t kBurstCycles = 128;
constexpr uint64_t kRingCycles = 384;

// Level-1 setting of an adaptive run: the reset one, which the target is
// measured with, or level 1 on need at the level-2 margins, which is
// reported beside it.
enum class Level1 { kReset, kAtLevel2 };

// Droop response of a run: the product path alone, or with the bench
// response in the plant at the sensor sample (edge 0) or one cycle later
// (edge 1)
enum class Response { kProduct, kEdge0, kEdge1 };

const char* response_name(Response response) {
  switch (response) {
    case Response::kEdge0:
      return "edge0";
    case Response::kEdge1:
      return "edge1";
    default:
      return "product";
  }
}

struct RunLength {
  unsigned settle;  // intervals after a guardband change
  unsigned measure;  // intervals of each search trial and of the measurement
  unsigned adapt;  // intervals for the adaptive guardband to settle
};

struct Window {
  bool valid = false;
  std::vector<double> mean_mv = std::vector<double>(kNumRails, 0.0);  // die
  std::vector<double> vreg_mv = std::vector<double>(kNumRails, 0.0);  // regulator output
  std::vector<uint64_t> failures = std::vector<uint64_t>(kNumRails, 0);
  std::vector<double> lowest_mv = std::vector<double>(kNumRails, 0.0);  // die, lowest cycle
  std::vector<double> throttled = std::vector<double>(kNumRails, 0.0);  // share of core cycles
  std::vector<double> stretched = std::vector<double>(kNumRails, 0.0);  // share of core cycles
  std::vector<uint64_t> quiet_cycles = std::vector<uint64_t>(kNumRails, 0);  // rail cycles between bursts
  std::vector<uint64_t> quiet_active = std::vector<uint64_t>(kNumRails, 0);  // of those, with a core in a level
  std::vector<uint64_t> quiet_stretched = std::vector<uint64_t>(kNumRails, 0);  // of those, with a core stretched
};

// BENCH RESPONSE
// The plant applies both levels to each core from the cycle the block
// registers its code, with the thresholds the block's visits compute. They
// are computed from the baselines, needs, acknowledged codes and current
// telemetry read through the status registers once per interval, since
// level 1 on Vnet moves with every telemetry sample.
uint32_t bench_threshold(int64_t baseline, int64_t scaled_reference) {
  const int64_t sum = baseline + scaled_reference;
  const int64_t value = sum >= 0 ? sum / 256 : -((-sum + 255) / 256);
  return static_cast<uint32_t>(std::max<int64_t>(1, std::min<int64_t>(value, 1 << kSensorW)));
}

std::vector<Plant::BenchLevels> read_thresholds(TopEnv& env) {
  std::vector<Plant::BenchLevels> thresholds(kNumCores);
  std::vector<int64_t> need(kNumRails), vnet(kNumRails);
  for (unsigned r = 0; r < kNumRails; ++r) {
    need[r] = env.read(LM_VF_RAIL_NEED(r)) & 0xFF;
    const int64_t vmodel = 16 * static_cast<int64_t>(env.read(LM_VF_RAIL_VCODE(r)) & LM_VF_RAIL_VCODE_ACK_MASK);
    const int64_t current = env.read(LM_PM_RAIL_TEL(r)) & LM_PM_RAIL_TEL_CURR_MASK;
    const int64_t ir = env.cfg.ir_gain[r] * current / 65536;
    vnet[r] = std::max<int64_t>(0, vmodel - ir);
  }
  for (unsigned c = 0; c < kNumCores; ++c) {
    const unsigned rail = rail_of_core(c);
    const int64_t baseline = static_cast<int32_t>(env.read(LM_SNS_BASELINE(c)));
    const int64_t k = env.cfg.k_gain[rail];
    Plant::BenchLevels levels;
    levels.set[1] = bench_threshold(baseline, k * (need[rail] + env.cfg.margin_set[1]));
    levels.release[1] = bench_threshold(baseline, k * (need[rail] + env.cfg.margin_rel[1]));
    if (env.cfg.l1_ref == kLevel1RefVnet) {
      const int64_t kv = (k * vnet[rail] + 8) / 16;
      levels.set[0] = bench_threshold(baseline, kv + k * env.cfg.margin_set[0]);
      levels.release[0] = bench_threshold(baseline, kv + k * env.cfg.margin_rel[0]);
    } else {
      levels.set[0] = bench_threshold(baseline, k * (need[rail] + env.cfg.margin_set[0]));
      levels.release[0] = bench_threshold(baseline, k * (need[rail] + env.cfg.margin_rel[0]));
    }
    thresholds[c] = levels;
  }
  return thresholds;
}

void arm_bench_response(TopEnv& env, Response kind) {
  Plant::BenchResponse response;
  response.delay = kind == Response::kEdge1 ? 1 : 0;
  response.stretch_hold = env.cfg.stretch_hold;
  response.throttle[0] = env.cfg.throttle_l1;
  response.throttle[1] = env.cfg.throttle_l2;
  response.ramp_dwell = env.cfg.ramp_dwell;
  response.level1_window = env.cfg.l1_ref == kLevel1RefVnet;
  response.window = env.cfg.l1_window;
  env.plant->set_bench_response(response);
  const std::vector<Plant::BenchLevels> thresholds = read_thresholds(env);
  for (unsigned c = 0; c < kNumCores; ++c) env.plant->set_bench_levels(c, thresholds[c]);
}

// FAILURE TRACE
// With +gb_trace the adaptive run follows each sensor's run below its
// level-1 release, with the thresholds read once per interval as the bench
// response reads them, and prints the rail's history before each timing
// failure. A mask starts when a run reaches W.
class FailureTrace {
 public:
  struct Sample {
    uint64_t cycle, phase;
    double vdie;
    uint32_t code[kCoresPerRail], rel[kCoresPerRail], set[kCoresPerRail], run[kCoresPerRail];
    uint32_t throttle[kCoresPerRail], stretch[kCoresPerRail];
  };
  FailureTrace(TopEnv& env, uint64_t period) : env_(env), period_(period) {
    thresholds_ = read_thresholds(env_);
    failures_ = env_.plant->rail_failures();
    id_ = env_.h.add_callback(Stage::kChecker, [this](Harness& h) { sample(h); });
  }
  ~FailureTrace() { env_.h.remove_callback(id_); }
  void refresh() { thresholds_ = read_thresholds(env_); }
  void summary() {
    for (unsigned r = 0; r < kNumRails; ++r) {
      env_.h.note("trace rail %u: %llu level-1 masks, %llu starting in a burst, %llu in its ringing, longest run %u, "
                  "%llu core cycles below release, %llu below set, %llu failures",
                  r, static_cast<unsigned long long>(masks_[r]), static_cast<unsigned long long>(burst_masks_[r]),
                  static_cast<unsigned long long>(ring_masks_[r]), longest_[r],
                  static_cast<unsigned long long>(below_rel_[r]), static_cast<unsigned long long>(below_set_[r]),
                  static_cast<unsigned long long>(env_.plant->rail_failures()[r]));
    }
  }

 private:
  static constexpr unsigned kDepth = 320;
  void sample(Harness& h) {
    const uint32_t window = env_.cfg.l1_window;
    const uint64_t phase = period_ ? env_.plant->workload_cycle() % period_ : 0;
    for (unsigned r = 0; r < kNumRails; ++r) {
      Sample s{};
      s.cycle = h.cycle();
      s.phase = phase;
      s.vdie = env_.plant->vdie_min_cycle_mv(r);
      for (unsigned i = 0; i < kCoresPerRail; ++i) {
        const unsigned c = r * kCoresPerRail + i;
        const uint32_t code = env_.plant->sensor_code(c);
        uint32_t& run = run_[c];
        run = code < thresholds_[c].release[0] ? std::min(run + 1, 255u) : 0;
        longest_[r] = std::max(longest_[r], run);
        below_rel_[r] += run != 0;
        below_set_[r] += code < thresholds_[c].set[0];
        if (run == window && window != 0) {
          ++masks_[r];
          burst_masks_[r] += phase < kBurstCycles;
          ring_masks_[r] += phase >= kBurstCycles && phase < kBurstCycles + kRingCycles;
        }
        s.code[i] = code;
        s.rel[i] = thresholds_[c].release[0];
        s.set[i] = thresholds_[c].set[0];
        s.run[i] = run;
        s.throttle[i] = h.out().lm_core_throttle[c];
        s.stretch[i] = h.out().lm_core_stretch[c] != 0;
      }
      history_[r].push_back(s);
      if (history_[r].size() > kDepth) history_[r].erase(history_[r].begin());
    }
    const std::vector<uint64_t> failures = env_.plant->rail_failures();
    for (unsigned r = 0; r < kNumRails; ++r) {
      if (failures[r] != failures_[r] && printed_[r] < 6) {
        ++printed_[r];
        dump(r, failures[r] - failures_[r]);
      }
    }
    failures_ = failures;
  }
  void dump(unsigned r, uint64_t count) {
    const Sample& now = history_[r].back();
    std::printf("trace: %llu timing failures on rail %u at cycle %llu, loop cycle %llu, W %u\n",
                static_cast<unsigned long long>(count), r, static_cast<unsigned long long>(now.cycle),
                static_cast<unsigned long long>(now.phase), env_.cfg.l1_window);
    std::printf("trace: cycle loop vdie, per core code/set/release run throttle stretch\n");
    for (std::size_t k = 0; k < history_[r].size(); ++k) {
      const Sample& s = history_[r][k];
      if ((history_[r].size() - 1 - k) % 4 != 0 && history_[r].size() - 1 - k > 8) continue;
      std::printf("trace: %llu %4llu %6.1f", static_cast<unsigned long long>(s.cycle),
                  static_cast<unsigned long long>(s.phase), s.vdie);
      for (unsigned i = 0; i < kCoresPerRail; ++i) {
        std::printf(" | %3u/%3u/%3u %3u %u%s", s.code[i], s.set[i], s.rel[i], s.run[i], s.throttle[i],
                    s.stretch[i] ? "S" : " ");
      }
      std::printf("\n");
    }
  }
  TopEnv& env_;
  uint64_t period_;
  int id_ = -1;
  std::vector<Plant::BenchLevels> thresholds_;
  std::vector<uint32_t> run_ = std::vector<uint32_t>(kNumCores, 0);
  std::vector<uint64_t> failures_;
  std::vector<uint64_t> masks_ = std::vector<uint64_t>(kNumRails, 0);
  std::vector<uint64_t> burst_masks_ = std::vector<uint64_t>(kNumRails, 0);
  std::vector<uint64_t> ring_masks_ = std::vector<uint64_t>(kNumRails, 0);
  std::vector<uint64_t> below_rel_ = std::vector<uint64_t>(kNumRails, 0);
  std::vector<uint64_t> below_set_ = std::vector<uint64_t>(kNumRails, 0);
  std::vector<uint32_t> longest_ = std::vector<uint32_t>(kNumRails, 0);
  std::vector<unsigned> printed_ = std::vector<unsigned>(kNumRails, 0);
  std::vector<std::vector<Sample>> history_ = std::vector<std::vector<Sample>>(kNumRails);
};

// Rail cycles between bursts, and those in which a core of the rail is
// stretched or throttled by the block
class QuietWatch {
 public:
  QuietWatch(Harness& harness, const Plant& plant, uint64_t period, uint64_t start)
      : harness_(harness), plant_(plant) {
    id_ = harness_.add_callback(Stage::kChecker, [this, period, start](Harness& h) {
      if (period == 0 || plant_.workload_cycle() % period < start) return;
      for (unsigned r = 0; r < kNumRails; ++r) {
        bool throttled = false, stretched = false;
        for (unsigned i = 0; i < kCoresPerRail; ++i) {
          const unsigned c = r * kCoresPerRail + i;
          stretched |= h.out().lm_core_stretch[c] != 0;
          throttled |= h.out().lm_core_throttle[c] != 0;
        }
        ++cycles_[r];
        active_[r] += throttled || stretched;
        stretched_[r] += stretched;
      }
    });
  }
  ~QuietWatch() { harness_.remove_callback(id_); }
  const std::vector<uint64_t>& cycles() const { return cycles_; }
  const std::vector<uint64_t>& active() const { return active_; }
  const std::vector<uint64_t>& stretched() const { return stretched_; }

 private:
  Harness& harness_;
  const Plant& plant_;
  int id_ = -1;
  std::vector<uint64_t> cycles_ = std::vector<uint64_t>(kNumRails, 0);
  std::vector<uint64_t> active_ = std::vector<uint64_t>(kNumRails, 0);
  std::vector<uint64_t> stretched_ = std::vector<uint64_t>(kNumRails, 0);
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

std::vector<int> read_offsets(TopEnv& env) {
  std::vector<int> offsets(kNumRails);
  for (unsigned r = 0; r < kNumRails; ++r) {
    offsets[r] = static_cast<int8_t>(env.read(LM_AGB_RAIL(r)) & LM_AGB_RAIL_OFFSET_MASK);
  }
  return offsets;
}

// Offsets at which each rail spent an interval while adapting, with the
// timing failures of those intervals. An interval counts at the offset read
// at its start, since a step takes effect at the tick that starts it.
struct OffsetLog {
  std::vector<int> lowest = std::vector<int>(kNumRails, 0);
  std::vector<int> highest_failing = std::vector<int>(kNumRails, INT32_MIN);
  std::vector<uint64_t> failures = std::vector<uint64_t>(kNumRails, 0);
};

// One interval of an adaptive run, with the bench response and trace
// thresholds read at its start
void adapt_interval(TopEnv& env, Response bench, FailureTrace* trace, OffsetLog* log) {
  if (bench != Response::kProduct) arm_bench_response(env, bench);
  if (trace) trace->refresh();
  const std::vector<int> offsets = log ? read_offsets(env) : std::vector<int>();
  const std::vector<uint64_t> failures = env.plant->rail_failures();
  next_interval(env.h);
  if (!log) return;
  const std::vector<uint64_t> after = env.plant->rail_failures();
  for (unsigned r = 0; r < kNumRails; ++r) {
    log->lowest[r] = std::min(log->lowest[r], offsets[r]);
    log->failures[r] += after[r] - failures[r];
    if (after[r] != failures[r]) log->highest_failing[r] = std::max(log->highest_failing[r], offsets[r]);
  }
}

// Mean die voltage and timing failures per rail over whole intervals. The
// quiet share is kept only when a workload loop is given.
Window measure(TopEnv& env, unsigned intervals, Response bench = Response::kProduct, uint64_t loop = 0,
               FailureTrace* trace = nullptr, OffsetLog* log = nullptr) {
  Window window;
  window.valid = true;
  LowestVoltage lowest(env.h, *env.plant);
  next_interval(env.h);
  lowest.restart();
  const uint64_t ramp_out = static_cast<uint64_t>(env.cfg.throttle_l2) * std::max(1u, env.cfg.ramp_dwell);
  QuietWatch quiet(env.h, *env.plant, loop, kBurstCycles + kRingCycles + ramp_out);
  const std::size_t first = env.plant->intervals().size();
  const uint64_t first_cycle = env.h.cycle();
  const std::vector<uint64_t> before = env.plant->rail_failures();
  const std::vector<uint64_t> throttle_before = env.plant->rail_throttle_cycles();
  const std::vector<uint64_t> stretch_before = env.plant->rail_stretch_cycles();
  for (unsigned n = 0; n < intervals; ++n) adapt_interval(env, bench, trace, log);
  const auto& records = env.plant->intervals();
  const std::vector<uint64_t> after = env.plant->rail_failures();
  const std::vector<uint64_t> throttle_after = env.plant->rail_throttle_cycles();
  const std::vector<uint64_t> stretch_after = env.plant->rail_stretch_cycles();
  const double core_cycles = static_cast<double>(env.h.cycle() - first_cycle) * kCoresPerRail;
  for (unsigned r = 0; r < kNumRails; ++r) {
    window.throttled[r] = (throttle_after[r] - throttle_before[r]) / core_cycles;
    window.stretched[r] = (stretch_after[r] - stretch_before[r]) / core_cycles;
    for (std::size_t k = first; k < records.size(); ++k) {
      window.mean_mv[r] += records[k].rail_vmean_mv[r] / (records.size() - first);
      window.vreg_mv[r] += records[k].rail_vreg_mv[r] / (records.size() - first);
    }
    window.failures[r] = after[r] - before[r];
    window.lowest_mv[r] = lowest.lowest()[r];
    window.quiet_cycles[r] = quiet.cycles()[r];
    window.quiet_active[r] = quiet.active()[r];
    window.quiet_stretched[r] = quiet.stretched()[r];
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

// With the droop response on, a rail held in droop keeps its higher code
// until the droop ends, so that run does not wait for the rails to settle
// and measures whatever voltage they hold.
void set_guardbands(TopEnv& env, const std::vector<uint32_t>& guard, bool droop) {
  for (unsigned r = 0; r < kNumRails; ++r) {
    env.cfg.guardband[r] = guard[r];
    env.write(LM_VF_GUARD(r), guard[r]);
  }
  env.commit();
  if (!droop) env.h.check(env.wait_settled(400000), "settled after a guardband change");
}

// FIXED GUARDBAND
// Bisection on every rail at once, each rail on its own failures: the
// smallest guardband whose trial records no timing failure. The answer is
// then measured again, and a rail that fails in that run moves up a code.
Window fixed_guardband(TopEnv& env, const RunLength& length, std::vector<uint32_t>& guard, bool droop) {
  Harness& h = env.h;
  std::vector<uint32_t> low(kNumRails, 0), high(kNumRails, kGuardMax);
  std::vector<bool> low_known(kNumRails, false);

  set_guardbands(env, high, droop);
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
    set_guardbands(env, guard, droop);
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
    set_guardbands(env, guard, droop);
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

// With +gb_fixed=C0,C1,... the fixed run skips the search and measures the
// given codes once.
bool fixed_codes(const TestArgs& args, std::vector<uint32_t>& guard) {
  const char* list = plusarg(args, "gb_fixed");
  if (!list) return false;
  for (unsigned r = 0; r < kNumRails; ++r) {
    char* rest = nullptr;
    guard[r] = static_cast<uint32_t>(std::strtoul(list, &rest, 0));
    if (rest && *rest == ',') list = rest + 1;
  }
  return true;
}

Window fixed_at(TopEnv& env, const RunLength& length, const std::vector<uint32_t>& guard) {
  set_guardbands(env, guard, false);
  env.h.step(length.settle * env.cfg.interval_cycles);
  const Window window = measure(env, length.measure);
  for (unsigned r = 0; r < kNumRails; ++r) {
    env.h.check(window.failures[r] == 0, "rail %u meets timing at the given guardband %u", r, guard[r]);
  }
  return window;
}

// DIE AND SETTING
// +gb_die=SEED runs every part on the die of that silicon seed, with the
// tables and meter fit characterized on it. +gb_l2=SET/RELEASE places level
// 2 and +gb_ramp=DWELL sets the throttle ramp step of every run with the
// droop response.
void use_die(TopEnv& env) {
  const char* die = plusarg(env.args, "gb_die");
  if (!die) return;
  env.params.silicon_seed = std::strtoull(die, nullptr, 0);
  env.plant.reset(new Plant(env.h, env.params, env.args.seed));
  env.checker.reset(new PortChecker(env.h, *env.plant));
  env.default_config();
}

uint64_t die_seed(const TestArgs& args) {
  const char* die = plusarg(args, "gb_die");
  return die ? std::strtoull(die, nullptr, 0) : PlantParams().silicon_seed;
}

struct Level2 {
  int32_t set = kMarginSet;
  int32_t release = kMarginRelease;
};

Level2 level2_setting(const TestArgs& args) {
  Level2 level2;
  if (const char* margins = plusarg(args, "gb_l2")) {
    char* rest = nullptr;
    level2.set = static_cast<int32_t>(std::strtol(margins, &rest, 0));
    if (rest && *rest == '/') level2.release = static_cast<int32_t>(std::strtol(rest + 1, nullptr, 0));
  }
  return level2;
}

uint32_t ramp_setting(const TestArgs& args) {
  const char* dwell = plusarg(args, "gb_ramp");
  return dwell ? static_cast<uint32_t>(std::strtoul(dwell, nullptr, 0)) : kRampDwell;
}

// ADAPTIVE GUARDBAND
// The static guardband stays at its reset value, with the fused maximum at 0
// so that the offset starts there and a fused minimum that lets it trim the
// whole guardband. The fixed run's answer is not used.
void program_droop(TopEnv& env, Level1 level1) {
  const Level2 level2 = level2_setting(env.args);
  env.cfg.margin_set[1] = level2.set;
  env.cfg.margin_rel[1] = level2.release;
  env.cfg.ramp_dwell = ramp_setting(env.args);
  if (level1 == Level1::kAtLevel2) {
    env.cfg.margin_set[0] = level2.set;
    env.cfg.margin_rel[0] = level2.release;
    env.cfg.l1_ref = kLevel1RefNeed;
  } else {
    reset_level1(env.cfg);
    level1_plusargs(env.args, env.cfg);
  }
}

struct Adaptive {
  Window window;
  std::vector<int> offset = std::vector<int>(kNumRails, 0);
  uint64_t failures = 0;
  std::vector<uint64_t> rail_failures = std::vector<uint64_t>(kNumRails, 0);  // adapting and measuring
};

Adaptive adaptive_guardband(TopEnv& env, const RunLength& length, Response bench, uint64_t loop = 0,
                            bool trace = false, OffsetLog* log = nullptr) {
  Harness& h = env.h;
  Adaptive result;
  std::unique_ptr<FailureTrace> tracer;
  if (trace) tracer.reset(new FailureTrace(env, loop));
  h.check((env.read(LM_AGB_WINDOW) & LM_AGB_WINDOW_WINDOW_MASK) == kAgbWindow, "reset window of %u intervals",
          kAgbWindow);
  const uint64_t failures_before = env.plant->timing_failures();
  const std::vector<uint64_t> rail_before = env.plant->rail_failures();
  for (unsigned n = 0; n < length.adapt; ++n) adapt_interval(env, bench, tracer.get(), log);
  result.window = measure(env, length.measure, bench, loop, tracer.get(), log);
  if (tracer) tracer->summary();
  result.failures = env.plant->timing_failures() - failures_before;
  const std::vector<uint64_t> rail_after = env.plant->rail_failures();
  for (unsigned r = 0; r < kNumRails; ++r) result.rail_failures[r] = rail_after[r] - rail_before[r];
  const std::vector<uint32_t> l2 = env.droop_events(1);
  for (unsigned r = 0; r < kNumRails; ++r) {
    const uint32_t status = env.read(LM_AGB_RAIL(r));
    const uint32_t steps = env.read(LM_AGB_RAIL_STEPS(r));
    result.offset[r] = static_cast<int8_t>(status & LM_AGB_RAIL_OFFSET_MASK);
    h.note("rail %u: offset %d, last window count %u, steps up %u down %u, flags 0x%02x, level-2 events %u",
           r, result.offset[r], status >> LM_AGB_RAIL_COUNT_SHIFT, steps & 0xFFFF, steps >> 16,
           env.read(LM_RAIL_FLAGS(r)), l2[r]);
  }
  h.note("%s run: %llu stretched core cycles", response_name(bench),
         static_cast<unsigned long long>(env.plant->stretch_cycles()));
  return result;
}

// Options of an adaptive run. The fused minimum of each rail is open unless
// given. A run that measures timing failures does not count them as failed
// checks.
struct RunOptions {
  Response bench = Response::kProduct;
  Level1 level1 = Level1::kReset;
  std::vector<int32_t> fuse_min = std::vector<int32_t>(kNumRails, -static_cast<int32_t>(kGuardMax));
  OffsetLog* log = nullptr;
  bool failures_measured = false;
};

Adaptive adaptive_run(const TestArgs& args, double mhz, uint32_t ctrl, const RunLength& length,
                      const RunOptions& options, Harness& report_h, bool& pass) {
  const Response bench = options.bench;
  const Level1 level1 = options.level1;
  TopEnv env(args);
  use_die(env);
  for (unsigned r = 0; r < kNumRails; ++r) {
    env.fuse_agb_max[r] = 0;
    env.fuse_agb_min[r] = options.fuse_min[r];
  }
  if (options.failures_measured) env.checker->set_timing_check(false);
  Workload workload;
  Adaptive result;
  program_droop(env, level1);
  const bool trace = bench == Response::kProduct && level1 == Level1::kReset && plusarg(args, "gb_trace");
  if (start(env, mhz, ctrl, workload)) {
    result = adaptive_guardband(env, length, bench, workload.period(), trace, options.log);
  }
  char what[64];
  std::snprintf(what, sizeof(what), "%.0f MHz %s run", mhz,
                bench == Response::kProduct ? "adaptive" : response_name(bench));
  pass &= env.run_held(report_h, what);
  pass &= report_h.check(result.window.valid, "%s measured", what);
  return result;
}

// FUSED MINIMUM
// The adaptive loop with the fused minimum open, on the same die with its
// own stimulus seed, on the resonant-droop workload of the resonance. A
// rail's minimum is one code above the highest offset at which it failed
// timing, or the lowest offset it reached when it never failed.
struct Minimum {
  OffsetLog log;
  std::vector<int32_t> fuse_min = std::vector<int32_t>(kNumRails, 0);
  bool valid = false;
};

Minimum characterize_minimum(const TestArgs& args, double mhz, const RunLength& length, Harness& report_h) {
  TestArgs own = args;
  own.seed = args.seed + kCharacterizationSeed;
  Minimum minimum;
  bool pass = true;
  const uint32_t ctrl = kEnBlock | kEnTherm | kEnVfseq | kEnAlloc | kEnDroop | kEnAgb;
  RunOptions options;
  options.log = &minimum.log;
  options.failures_measured = true;
  adaptive_run(own, mhz, ctrl, length, options, report_h, pass);
  for (unsigned r = 0; r < kNumRails; ++r) {
    const int failing = minimum.log.highest_failing[r];
    minimum.fuse_min[r] = failing == INT32_MIN ? minimum.log.lowest[r] : failing + 1;
  }
  minimum.valid = pass;
  return minimum;
}

void report_minimum_header(TopEnv& report_env) {
  char line[160];
  std::snprintf(line, sizeof(line),
                "Fused minimum offset per rail, adaptive run with the minimum open on die %llu and seed %llu",
                static_cast<unsigned long long>(die_seed(report_env.args)),
                static_cast<unsigned long long>(report_env.args.seed + kCharacterizationSeed));
  report_env.report(line);
  report_env.report("Failures are the rail's timing failures over the run");
  report_env.report("resonance MHz  rail  lowest offset  highest failing  failures  fused minimum");
}

void report_minimum(TopEnv& report_env, double mhz, const Minimum& minimum) {
  for (unsigned r = 0; r < kNumRails; ++r) {
    const int failing = minimum.log.highest_failing[r];
    char failing_text[16] = "none";
    if (failing != INT32_MIN) std::snprintf(failing_text, sizeof(failing_text), "%d", failing);
    char line[160];
    std::snprintf(line, sizeof(line), "%13.0f  %4u  %13d  %15s  %8llu  %13d", mhz, r, minimum.log.lowest[r],
                  failing_text, static_cast<unsigned long long>(minimum.log.failures[r]), minimum.fuse_min[r]);
    report_env.report(line);
  }
}

// STATIC GUARDBAND
// The fixed baseline has the droop response and lm_agb off. The static
// bound keeps the droop response on with the adaptive run's thresholds, so
// its answer is the lowest any setting of lm_agb could hold without a
// failure.
Window static_run(const TestArgs& args, double mhz, uint32_t ctrl, bool droop, const RunLength& length,
                  std::vector<uint32_t>& guard, Harness& report_h, bool& pass) {
  TopEnv env(args);
  use_die(env);

  Workload workload;
  Window result;
  if (droop) program_droop(env, Level1::kReset);
  env.checker->set_timing_check(false);
  if (start(env, mhz, ctrl, workload)) {
    result = !droop && fixed_codes(args, guard) ? fixed_at(env, length, guard)
                                                : fixed_guardband(env, length, guard, droop);
  }
  char what[64];
  std::snprintf(what, sizeof(what), "%.0f MHz %s run", mhz, droop ? "static bound" : "fixed");
  pass &= env.run_held(report_h, what);
  pass &= report_h.check(result.valid, "%s found a guardband without failures", what);
  return result;
}

// TARGET VERDICT
// The saving and the quiet share have a verdict of their own, printed as
// "PASS NAME_target" or "FAIL NAME_target" beside the run's. The exit code
// carries the run's checks alone (timing failures, the invariant, the
// harness and the model), so a listed miss of a figure does not hide them.
class TargetVerdict {
 public:
  explicit TargetVerdict(const std::string& name) : name_(name + "_target") {}
  bool check(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4))) {
    char text[320];
    va_list list;
    va_start(list, format);
    std::vsnprintf(text, sizeof(text), format, list);
    va_end(list);
    ++checks_;
    failures_ += !condition;
    std::printf("target %s: %s\n", condition ? "met" : "missed", text);
    return condition;
  }
  bool met() const { return checks_ != 0 && failures_ == 0; }
  void finish() const {
    if (met()) {
      std::printf("PASS %s: %u checks\n", name_.c_str(), checks_);
    } else {
      std::printf("FAIL %s: %u of %u checks failed\n", name_.c_str(), failures_, checks_);
    }
  }

 private:
  std::string name_;
  unsigned checks_ = 0;
  unsigned failures_ = 0;
};

// TARGET
// The full run first characterizes each rail's fused minimum on its own
// seed and takes it into the judged adaptive run. It also measures the
// bounds of every resonance: the adaptive run with the bench response at
// edge 0 and at edge 1 and the static guardband with the droop response on,
// and an adaptive run with level 1 on need at the level-2 margins, which is
// reported and not judged.
int guardband_run(const TestArgs& args, const std::vector<double>& resonances, const RunLength& length,
                  bool bounds, bool characterize, const RunLength& bound_length) {
  TopEnv report_env(args);
  Harness& h = report_env.h;
  const char* bounds_arg = plusarg(args, "gb_bounds");
  bounds = bounds && !(bounds_arg && std::strcmp(bounds_arg, "0") == 0);
  const char* minimum_arg = plusarg(args, "gb_fusemin");
  characterize = characterize && !(minimum_arg && std::strcmp(minimum_arg, "0") == 0);
  const Level2 level2_margins = level2_setting(args);
  char line[320];
  report_env.report("Guardband on the resonant-droop workload at ratio 120, fixed against adaptive");
  std::snprintf(line, sizeof(line), "Die %llu, level 2 at %d/%d codes above need, throttle ramp step %u cycles",
                static_cast<unsigned long long>(die_seed(args)), level2_margins.set, level2_margins.release,
                ramp_setting(args));
  report_env.report(line);
  TopConfig level1;
  reset_level1(level1);
  if (level1_plusargs(args, level1)) {
    std::snprintf(line, sizeof(line), "Adaptive runs take level 1 from the command line, margins %d/%d, W %u",
                  level1.margin_set[0], level1.margin_rel[0], level1.l1_window);
    report_env.report(line);
  } else {
    report_env.report(kHaveLevel1Ref ? "Adaptive runs keep the reset level-1 setting, level 1 on Vnet or need as reset"
                                     : "Adaptive runs keep the reset level-1 margins, level 1 on need");
  }
  std::vector<uint32_t> given(kNumRails, 0);
  if (fixed_codes(args, given)) report_env.report("The fixed run measures the guardbands given on the command line");

  bool pass = true;
  TargetVerdict target(args.test);
  const uint32_t base_ctrl = kEnBlock | kEnTherm | kEnVfseq | kEnAlloc;
  std::vector<Minimum> minimums;
  if (characterize) {
    report_env.report("");
    report_minimum_header(report_env);
    for (double mhz : resonances) {
      minimums.push_back(characterize_minimum(args, mhz, bound_length, h));
      pass &= h.check(minimums.back().valid, "%.0f MHz fused-minimum characterization ran", mhz);
      report_minimum(report_env, mhz, minimums.back());
    }
  }

  report_env.report("");
  report_env.report(characterize ? "The adaptive run takes the characterized fused minimum of each rail"
                                 : "The adaptive run has the fused minimum open");
  report_env.report("Voltages are interval means of the die voltage, with the regulator output in parentheses");
  report_env.report("Lowest is the lowest die voltage of any cycle in the measurement, fixed / adaptive");
  report_env.report("Throttled and stretched are shares of the adaptive run's core cycles");
  report_env.report("Quiet is the share of rail cycles between bursts with a core stretched or throttled,");
  report_env.report("and with a core stretched");
  report_env.report(
      "resonance MHz  rail  fixed codes  fixed mV        adaptive mV     saved mV       offset  adaptive failures"
      "  lowest mV        throttled  stretched  quiet, stretched");

  struct Bound {
    double mhz;
    unsigned rail;
    double adaptive, edge0, edge1, static_saved;
    uint32_t static_codes;
    uint64_t adaptive_failures, edge0_failures, edge1_failures;
    double adaptive_stretched, adaptive_throttled, edge0_stretched, edge0_throttled, edge1_stretched,
        edge1_throttled;
    double static_stretched, static_throttled;
    double at_level2, at_level2_throttled;
    int at_level2_offset;
    uint64_t at_level2_failures;
  };
  std::vector<Bound> table;
  for (std::size_t k = 0; k < resonances.size(); ++k) {
    const double mhz = resonances[k];
    std::vector<uint32_t> guard(kNumRails, 0);
    const Window fixed = static_run(args, mhz, base_ctrl, false, length, guard, h, pass);
    RunOptions judged;
    if (characterize) judged.fuse_min = minimums[k].fuse_min;
    const Adaptive adaptive = adaptive_run(args, mhz, base_ctrl | kEnDroop | kEnAgb, length, judged, h, pass);

    for (unsigned r = 0; r < kNumRails; ++r) {
      const double saved = fixed.mean_mv[r] - adaptive.window.mean_mv[r];
      const double quiet_cycles = std::max<double>(1.0, adaptive.window.quiet_cycles[r]);
      const double quiet = adaptive.window.quiet_active[r] / quiet_cycles;
      const double quiet_stretch = adaptive.window.quiet_stretched[r] / quiet_cycles;
      std::snprintf(line, sizeof(line),
                    "%13.0f  %4u  %11u  %6.1f (%6.1f) %6.1f (%6.1f) %5.1f (%5.1f)  %6d  %17llu  %5.1f / %5.1f"
                    "  %8.1f%%  %8.1f%%  %5.1f%% / %4.1f%%",
                    mhz, r, guard[r], fixed.mean_mv[r], fixed.vreg_mv[r], adaptive.window.mean_mv[r],
                    adaptive.window.vreg_mv[r], saved, fixed.vreg_mv[r] - adaptive.window.vreg_mv[r],
                    adaptive.offset[r], static_cast<unsigned long long>(adaptive.failures),
                    fixed.lowest_mv[r], adaptive.window.lowest_mv[r], 100.0 * adaptive.window.throttled[r],
                    100.0 * adaptive.window.stretched[r], 100.0 * quiet, 100.0 * quiet_stretch);
      report_env.report(line);
      target.check(fixed.valid && adaptive.window.valid && saved >= kTargetMv,
                   "%.0f MHz rail %u: adaptive %.1f mV below the fixed guardband (at least %.0f mV)", mhz, r,
                   saved, kTargetMv);
      // A share, not zero events: the sensor noise and the rate target of
      // lm_agb, which accepts mitigations by design, keep some between bursts.
      target.check(adaptive.window.quiet_cycles[r] != 0 && quiet <= kQuietShare,
                   "%.0f MHz rail %u: a core stretched or throttled in %llu of %llu rail cycles between "
                   "bursts (%.1f%%, at most %.0f%%)", mhz, r,
                   static_cast<unsigned long long>(adaptive.window.quiet_active[r]),
                   static_cast<unsigned long long>(adaptive.window.quiet_cycles[r]), 100.0 * quiet,
                   100.0 * kQuietShare);
    }
    pass &= h.check(adaptive.failures == 0, "%.0f MHz: no timing failure with the adaptive guardband (%llu)",
                    mhz, static_cast<unsigned long long>(adaptive.failures));

    if (!bounds) continue;
    bool bound_pass = true;
    RunOptions edge0_options, edge1_options, level2_options;
    edge0_options.bench = Response::kEdge0;
    edge0_options.failures_measured = true;
    edge1_options.bench = Response::kEdge1;
    edge1_options.failures_measured = true;
    level2_options.level1 = Level1::kAtLevel2;
    const Adaptive edge0 =
        adaptive_run(args, mhz, base_ctrl | kEnDroop | kEnAgb, bound_length, edge0_options, h, bound_pass);
    const Adaptive edge1 =
        adaptive_run(args, mhz, base_ctrl | kEnDroop | kEnAgb, bound_length, edge1_options, h, bound_pass);
    std::vector<uint32_t> static_guard(kNumRails, 0);
    const Window floor =
        static_run(args, mhz, base_ctrl | kEnDroop, true, bound_length, static_guard, h, bound_pass);
    const Adaptive level2 =
        adaptive_run(args, mhz, base_ctrl | kEnDroop | kEnAgb, length, level2_options, h, bound_pass);
    pass &= bound_pass;
    for (unsigned r = 0; r < kNumRails; ++r) {
      Bound b{};
      b.mhz = mhz;
      b.rail = r;
      b.adaptive = fixed.mean_mv[r] - adaptive.window.mean_mv[r];
      b.edge0 = fixed.mean_mv[r] - edge0.window.mean_mv[r];
      b.edge1 = fixed.mean_mv[r] - edge1.window.mean_mv[r];
      b.static_saved = fixed.mean_mv[r] - floor.mean_mv[r];
      b.static_codes = static_guard[r];
      b.adaptive_failures = adaptive.rail_failures[r];
      b.edge0_failures = edge0.rail_failures[r];
      b.edge1_failures = edge1.rail_failures[r];
      b.adaptive_stretched = adaptive.window.stretched[r];
      b.adaptive_throttled = adaptive.window.throttled[r];
      b.edge0_stretched = edge0.window.stretched[r];
      b.edge0_throttled = edge0.window.throttled[r];
      b.edge1_stretched = edge1.window.stretched[r];
      b.edge1_throttled = edge1.window.throttled[r];
      b.static_stretched = floor.stretched[r];
      b.static_throttled = floor.throttled[r];
      b.at_level2 = fixed.mean_mv[r] - level2.window.mean_mv[r];
      b.at_level2_throttled = level2.window.throttled[r];
      b.at_level2_offset = level2.offset[r];
      b.at_level2_failures = level2.rail_failures[r];
      table.push_back(b);
    }
  }

  if (bounds) {
    report_env.report("");
    report_env.report("Bounds, die voltage saved against the fixed guardband in mV");
    report_env.report("(a) adaptive run, (b0) the same with the bench response of both levels at the sensor sample");
    report_env.report("(edge 0), (b1) with the bench response one cycle later (edge 1), lm_agb following the product");
    report_env.report("path in both, (c) smallest static guardband without failures, droop response on and lm_agb off");
    report_env.report("Failures are the rail's timing failures while adapting and measuring");
    report_env.report("Stretched and throttled are shares of the core cycles of each measurement");
    report_env.report(
        "resonance MHz  rail  (a) saved  failures  stretched  throttled  (b0) saved  failures  stretched  throttled"
        "  (b1) saved  failures  stretched  throttled  (c) saved  codes  stretched  throttled");
    for (const Bound& b : table) {
      std::snprintf(line, sizeof(line),
                    "%13.0f  %4u  %9.1f  %8llu  %8.1f%%  %8.1f%%  %10.1f  %8llu  %8.1f%%  %8.1f%%  %10.1f  %8llu"
                    "  %8.1f%%  %8.1f%%  %9.1f  %5u  %8.1f%%  %8.1f%%",
                    b.mhz, b.rail, b.adaptive, static_cast<unsigned long long>(b.adaptive_failures),
                    100.0 * b.adaptive_stretched, 100.0 * b.adaptive_throttled, b.edge0,
                    static_cast<unsigned long long>(b.edge0_failures), 100.0 * b.edge0_stretched,
                    100.0 * b.edge0_throttled, b.edge1, static_cast<unsigned long long>(b.edge1_failures),
                    100.0 * b.edge1_stretched, 100.0 * b.edge1_throttled, b.static_saved, b.static_codes,
                    100.0 * b.static_stretched, 100.0 * b.static_throttled);
      report_env.report(line);
    }
    for (const Bound& b : table) {
      if (b.edge1 >= kTargetMv && b.edge1_failures == 0 && b.adaptive_failures != 0) {
        std::snprintf(line, sizeof(line),
                      "%.0f MHz rail %u: the edge-1 response is clean at %.1f mV where the product path fails",
                      b.mhz, b.rail, b.edge1);
        report_env.report(line);
      }
    }
    report_env.report("");
    std::snprintf(line, sizeof(line),
                  "Adaptive run with level 1 on need and both levels at %d and %d codes above need, reported only",
                  level2_margins.set, level2_margins.release);
    report_env.report(line);
    report_env.report("resonance MHz  rail  saved mV  offset  failures  throttled");
    for (const Bound& b : table) {
      std::snprintf(line, sizeof(line), "%13.0f  %4u  %8.1f  %6d  %8llu  %8.1f%%", b.mhz, b.rail, b.at_level2,
                    b.at_level2_offset, static_cast<unsigned long long>(b.at_level2_failures),
                    100.0 * b.at_level2_throttled);
      report_env.report(line);
    }
  }
  report_env.report(target.met() ? "guardband target met" : "guardband target missed");
  target.finish();
  h.check(pass, "guardband runs");
  return report_env.finish();
}

// COST ON STEADY WORKLOADS
// The vector and compute workloads at the reset configuration of the droop
// response and lm_agb, at ratio 120 on the PDN at 100 MHz, with the fuses
// of the adaptive runs. Reported, not judged.
int guardband_cost(const TestArgs& args) {
  TopEnv report_env(args);
  Harness& h = report_env.h;
  report_env.report("Cost of the droop response at the reset configuration, ratio 120, PDN at 100 MHz");
  report_env.report("workload  rail  mean mV  offset  failures  throttled  stretched");
  const RunLength length{20, 60, 100};
  for (const char* name : {"vector", "compute"}) {
    TopEnv env(args);
    use_die(env);
    for (unsigned r = 0; r < kNumRails; ++r) {
      env.fuse_agb_max[r] = 0;
      env.fuse_agb_min[r] = -static_cast<int32_t>(kGuardMax);
      env.plant->set_resonance(r, 100.0);
    }
    env.cfg.margin_set[1] = kMarginSet;
    env.cfg.margin_rel[1] = kMarginRelease;
    reset_level1(env.cfg);
    Workload workload;
    bool ok = h.check(env.load_workload(name, workload), "%s workload loaded", name);
    env.cfg.request.assign(kNumCores, kRatio);
    env.cfg.floor.assign(kNumCores, 40);
    ok = ok && h.check(env.bring_up(kEnBlock | kEnTherm | kEnVfseq | kEnAlloc | kEnDroop | kEnAgb),
                       "%s: bring-up", name);
    if (!ok) continue;
    env.plant->set_workload(&workload);
    const Adaptive result = adaptive_guardband(env, length, Response::kProduct);
    char what[64];
    std::snprintf(what, sizeof(what), "%s run", name);
    env.run_held(h, what);
    h.check(result.window.valid, "%s measured", what);
    for (unsigned r = 0; r < kNumRails; ++r) {
      char line[160];
      std::snprintf(line, sizeof(line), "%8s  %4u  %7.1f  %6d  %8llu  %8.1f%%  %8.1f%%", name, r,
                    result.window.mean_mv[r], result.offset[r], static_cast<unsigned long long>(result.failures),
                    100.0 * result.window.throttled[r], 100.0 * result.window.stretched[r]);
      report_env.report(line);
    }
  }
  return report_env.finish();
}

// The bound runs use the short lengths, which keeps make guardband near an
// hour on two cores.
constexpr RunLength kFullLength{40, 200, 600};
constexpr RunLength kShortLength{20, 60, 300};
constexpr RunLength kSweepLength{20, 60, 300};

int guardband_full(const TestArgs& args, double mhz) {
  return guardband_run(args, {mhz}, kFullLength, true, true, kShortLength);
}

int guardband_short(const TestArgs& args) {
  return guardband_run(args, {100.0}, kShortLength, false, false, kShortLength);
}

// One resonance with its bounds and the short lengths, for iteration
int guardband_bounds(const TestArgs& args, double mhz) {
  return guardband_run(args, {mhz}, kShortLength, true, false, kShortLength);
}

// PLACEMENT SWEEP
// One setting of level 2 and the throttle ramp on one die at one resonance,
// with each of the three responses. lm_agb follows the product path in every
// run, so what the responses change is the timing failures. The fixed
// baseline of the die is its own run, and the sweep report joins them.
int guardband_sweep(const TestArgs& args, double mhz) {
  TopEnv report_env(args);
  Harness& h = report_env.h;
  const Level2 level2 = level2_setting(args);
  const unsigned long long die = die_seed(args);
  const uint32_t ramp = ramp_setting(args);
  const uint32_t ctrl = kEnBlock | kEnTherm | kEnVfseq | kEnAlloc | kEnDroop | kEnAgb;
  bool pass = true;
  for (Response response : {Response::kProduct, Response::kEdge0, Response::kEdge1}) {
    RunOptions options;
    options.bench = response;
    options.failures_measured = true;
    const Adaptive run = adaptive_run(args, mhz, ctrl, kSweepLength, options, h, pass);
    for (unsigned r = 0; r < kNumRails; ++r) {
      const double quiet_cycles = std::max<double>(1.0, run.window.quiet_cycles[r]);
      char line[320];
      std::snprintf(line, sizeof(line),
                    "sweep die %llu mhz %.0f l2 %d/%d ramp %u response %s rail %u failures %llu measured %llu"
                    " mean_mv %.2f offset %d throttled %.4f stretched %.4f quiet %.4f",
                    die, mhz, level2.set, level2.release, ramp, response_name(response), r,
                    static_cast<unsigned long long>(run.rail_failures[r]),
                    static_cast<unsigned long long>(run.window.failures[r]), run.window.mean_mv[r], run.offset[r],
                    run.window.throttled[r], run.window.stretched[r], run.window.quiet_active[r] / quiet_cycles);
      report_env.report(line);
    }
  }
  h.check(pass, "sweep runs completed");
  return report_env.finish();
}

// The fused-minimum characterization of one resonance on its own
int guardband_minimum(const TestArgs& args, double mhz) {
  TopEnv report_env(args);
  const Level2 level2 = level2_setting(args);
  char line[160];
  std::snprintf(line, sizeof(line), "Level 2 at %d/%d codes above need, throttle ramp step %u cycles", level2.set,
                level2.release, ramp_setting(args));
  report_env.report(line);
  report_minimum_header(report_env);
  const Minimum minimum = characterize_minimum(args, mhz, kShortLength, report_env.h);
  report_env.h.check(minimum.valid, "%.0f MHz fused-minimum characterization ran", mhz);
  report_minimum(report_env, mhz, minimum);
  return report_env.finish();
}

// The fixed baseline of a die at one resonance, searched at the sweep's
// lengths
int guardband_baseline(const TestArgs& args, double mhz) {
  TopEnv report_env(args);
  Harness& h = report_env.h;
  bool pass = true;
  std::vector<uint32_t> guard(kNumRails, 0);
  const Window fixed =
      static_run(args, mhz, kEnBlock | kEnTherm | kEnVfseq | kEnAlloc, false, kSweepLength, guard, h, pass);
  for (unsigned r = 0; r < kNumRails; ++r) {
    char line[160];
    std::snprintf(line, sizeof(line), "baseline die %llu mhz %.0f rail %u codes %u mean_mv %.2f",
                  static_cast<unsigned long long>(die_seed(args)), mhz, r, guard[r], fixed.mean_mv[r]);
    report_env.report(line);
  }
  h.check(pass, "baseline found");
  return report_env.finish();
}

// SAG WITH A LOW IR GAIN
// The IR gain of every rail is programmed 20% low, so the rail model
// underestimates the sag of a heavy phase. The vector phase then holds the
// rail in droop past the baseline freeze. The adaptive guardband must raise
// the offset before tracking takes the sag into the thresholds, with no
// timing failure.
int guardband_ir_low(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  for (unsigned r = 0; r < kNumRails; ++r) {
    env.fuse_agb_max[r] = 0;
    env.fuse_agb_min[r] = -static_cast<int32_t>(kGuardMax);
    env.cfg.ir_gain[r] = env.cfg.ir_gain[r] * 4 / 5;
  }
  program_droop(env, Level1::kReset);
  Workload resonant, heavy;
  if (!h.check(env.load_workload("vector", heavy), "vector workload loaded")) return env.finish();
  if (!start(env, 100.0, kEnBlock | kEnTherm | kEnVfseq | kEnAlloc | kEnDroop | kEnAgb, resonant)) {
    return env.finish();
  }
  const RunLength length{20, 40, 300};
  const Adaptive before = adaptive_guardband(env, length, Response::kProduct);
  h.check(before.failures == 0, "no timing failure on the resonant workload (%llu)",
          static_cast<unsigned long long>(before.failures));
  std::vector<uint32_t> ups(kNumRails);
  for (unsigned r = 0; r < kNumRails; ++r) ups[r] = env.read(LM_AGB_RAIL_STEPS(r)) & 0xFFFF;

  const uint64_t failures = env.plant->timing_failures();
  env.plant->set_workload(&heavy);
  h.step(3 * kAgbWindow * env.cfg.interval_cycles);
  for (unsigned r = 0; r < kNumRails; ++r) {
    const int offset = static_cast<int8_t>(env.read(LM_AGB_RAIL(r)) & LM_AGB_RAIL_OFFSET_MASK);
    const uint32_t steps_up = env.read(LM_AGB_RAIL_STEPS(r)) & 0xFFFF;
    h.note("rail %u: offset %d before the heavy phase, %d after, steps up %u", r, before.offset[r], offset,
           steps_up - ups[r]);
    h.check(offset > before.offset[r] && steps_up > ups[r], "rail %u: the offset rises in the heavy phase", r);
  }
  h.check(env.plant->timing_failures() == failures, "no timing failure in the heavy phase (%llu)",
          static_cast<unsigned long long>(env.plant->timing_failures() - failures));
  return env.finish();
}

RegisterTest register_guardband_50("guardband_50", [](const TestArgs& a) { return guardband_full(a, 50); });
RegisterTest register_guardband_100("guardband_100", [](const TestArgs& a) { return guardband_full(a, 100); });
RegisterTest register_guardband_150("guardband_150", [](const TestArgs& a) { return guardband_full(a, 150); });
RegisterTest register_guardband_ir_low("guardband_ir_low", guardband_ir_low);
RegisterTest register_guardband_short("guardband_short", guardband_short);
RegisterTest register_guardband_cost("guardband_cost", guardband_cost);
RegisterTest register_bounds_50("guardband_bounds_50", [](const TestArgs& a) { return guardband_bounds(a, 50); });
RegisterTest register_bounds_100("guardband_bounds_100", [](const TestArgs& a) { return guardband_bounds(a, 100); });
RegisterTest register_sweep_50("guardband_sweep_50", [](const TestArgs& a) { return guardband_sweep(a, 50); });
RegisterTest register_sweep_100("guardband_sweep_100", [](const TestArgs& a) { return guardband_sweep(a, 100); });
RegisterTest register_sweep_150("guardband_sweep_150", [](const TestArgs& a) { return guardband_sweep(a, 150); });
RegisterTest register_baseline_50("guardband_baseline_50", [](const TestArgs& a) { return guardband_baseline(a, 50); });
RegisterTest register_baseline_100("guardband_baseline_100",
                                   [](const TestArgs& a) { return guardband_baseline(a, 100); });
RegisterTest register_baseline_150("guardband_baseline_150",
                                   [](const TestArgs& a) { return guardband_baseline(a, 150); });
RegisterTest register_minimum_50("guardband_minimum_50", [](const TestArgs& a) { return guardband_minimum(a, 50); });
RegisterTest register_minimum_100("guardband_minimum_100",
                                  [](const TestArgs& a) { return guardband_minimum(a, 100); });
RegisterTest register_minimum_150("guardband_minimum_150",
                                  [](const TestArgs& a) { return guardband_minimum(a, 150); });
RegisterTest register_bounds_150("guardband_bounds_150", [](const TestArgs& a) { return guardband_bounds(a, 150); });

}  // namespace
}  // namespace lm
