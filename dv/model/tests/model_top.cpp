// Model comparison tests of lm_top: published values and fast-path outputs.
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "lm_model_impl.h"
#include "lm_regs.h"
#include "model_bench.h"

namespace {

using lm::model_bench;

struct options {
  std::string test;
  uint32_t seed = 1;
  uint32_t intervals = 0;
  bool trace = false;
};

options parse(int argc, char** argv) {
  options opt;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc) opt.test = argv[++i];
    else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) opt.seed = uint32_t(std::atoi(argv[++i]));
    else if (!std::strcmp(argv[i], "--trace")) opt.trace = true;
    else if (!std::strcmp(argv[i], "--intervals") && i + 1 < argc) opt.intervals = uint32_t(std::atoi(argv[++i]));
  }
  return opt;
}

// HELPERS
const lm::model_size kSize;
const int kWords = (kSize.cores + 31) / 32;

uint32_t ctrl_bits(bool droop, bool therm, bool pmeter, bool cal, bool limit, bool alloc, bool vfseq) {
  return 1u | (droop ? 2u : 0) | (therm ? 4u : 0) | (pmeter ? 8u : 0) | (cal ? 16u : 0) |
         (limit ? 32u : 0) | (alloc ? 64u : 0) | (vfseq ? 128u : 0);
}

// Commit the shadow set and step past the tick that applies it
void commit(model_bench& bench) {
  bench.write(LM_COMMIT, 1);
  bench.step_to_tick();
  const uint32_t status = bench.read(LM_APPLY_STATUS);
  bench.h().check((status & LM_APPLY_STATUS_CHECK_MASK) == 0, "configuration applied (APPLY_STATUS 0x%08x)", status);
}

// Wait until every rail has finished bring-up
bool wait_boot(model_bench& bench, int limit_intervals = 80) {
  for (int i = 0; i < limit_intervals; i++) {
    if (bench.read(LM_PKG_FLAGS) & (1u << LM_PKG_FLAGS_VF_BOOT_DONE_SHIFT)) return true;
    bench.step_to_tick();
  }
  return false;
}

// Read every published register of the package, the rails and a rotating
// quarter of the cores; the model compares each read as it completes.
void read_published(model_bench& bench, uint64_t interval, bool all_cores = false) {
  const uint32_t package[] = {LM_PM_PKG_POWER, LM_LIM_BUDGET,  LM_LIM_SUB_BUDGET, LM_LIM_TRIM,
                              LM_LIM_SUST_EWMA, LM_LIM_BURST_EWMA, LM_ALLOC_LEVEL, LM_PKG_FLAGS,
                              LM_APPLY_STATUS, LM_IRQ_STATUS, LM_OVERRUN, LM_STAMP};
  for (uint32_t addr : package) bench.read(addr);
  bench.read(LM_ENERGY_PKG_LO);
  bench.read(LM_ENERGY_PKG_HI);
  for (int r = 0; r < kSize.rails; r++) {
    bench.read(LM_RAIL_FLAGS(r));
    bench.read(LM_PM_RAIL_POWER(r));
    bench.read(LM_PM_RAIL_TEL(r));
    bench.read(LM_VF_RAIL_VCODE(r));
    bench.read(LM_VF_RAIL_NEED(r));
    bench.read(LM_LIM_RAIL_CEIL(r));
    bench.read(LM_VF_RAIL_VMODEL(r));
    bench.read(LM_DROOP_L1_EVENTS(r));
    bench.read(LM_DROOP_L2_EVENTS(r));
    bench.read(LM_DROOP_STRETCH_CYCLES(r));
  }
  // About 120 reads fit in the shortest interval
  const int budget = 120 - 14 - 10 * kSize.rails;
  const int slice = all_cores ? kSize.cores : std::clamp(budget / 7, 1, kSize.cores);
  const int first = all_cores ? 0 : int((interval * slice) % uint64_t(kSize.cores));
  for (int k = 0; k < slice; k++) {
    const int c = (first + k) % kSize.cores;
    bench.read(LM_CORE_FLAGS(c));
    bench.read(LM_THERM_TEMP(c));
    bench.read(LM_PM_CORE_POWER(c));
    bench.read(LM_CORE_RATIO(c));
    bench.read(LM_SNS_BASELINE(c));
    bench.read(LM_SNS_OWN_DROP(c));
    bench.read(LM_RESID(c));
  }
}

// A configuration that runs every interval unit with the loops in control
void base_config(model_bench& bench, std::mt19937& rng, bool random) {
  auto pick = [&](uint32_t lo, uint32_t hi) {
    return random ? std::uniform_int_distribution<uint32_t>(lo, hi)(rng) : lo;
  };
  const uint32_t interval = random ? pick(400, 640) : 533;
  bench.write(LM_INTERVAL, interval);
  bench.write(LM_VF_VMEAN, (pick(2, 4) << 16) | pick(16, 24));
  bench.write(LM_VF_TIMEOUT, 0x10004000);
  bench.write(LM_THERM_CTRL, (0u << 16) | (6u << 4) | pick(1, 4));
  bench.write(LM_PM_CTRL, (pick(2, 6) << 16) | (pick(0, 3) << 12) | (pick(1, 3) << 8) |
                            (uint32_t(kSize.act_w) + 12 + pick(0, 2)));
  for (int r = 0; r < kSize.rails; r++) {
    bench.write(LM_PM_GAIN_INIT(r), pick(0x3000, 0x5000) | (random ? 0 : 0x4000));
    bench.write(LM_PM_VLAW(r), random ? (pick(120, 220) << 16) | pick(0, 0xfff) : LM_PM_VLAW_RESET);
    bench.write(LM_LIM_CURR_LIMIT(r), pick(0x1800, 0x3000));
  }
  for (int e = 0; e < kSize.events; e++) bench.write(LM_PM_COEF(e), random ? pick(1, 0xfff) : 0x100 + e);
  if (random) {
    for (int i = 0; i < 64; i++) bench.write(LM_PM_LEAK(i), pick(0, 0x3ff) + 16 * i);
  }
  const uint32_t sust = random ? pick(60000, 200000) : 100000;
  bench.write(LM_LIM_SUST_LIMIT, sust);
  bench.write(LM_LIM_BURST_LIMIT, sust + sust / 5);
  bench.write(LM_LIM_SHIFT, (pick(3, 6) << 8) | pick(6, 12));
  bench.write(LM_LIM_SUST_GAIN, (pick(64, 256) << 16) | pick(16, 96));
  bench.write(LM_LIM_BURST_GAIN, (pick(64, 256) << 16) | pick(16, 96));
  bench.write(LM_LIM_CURR_GAIN, (pick(32, 128) << 16) | pick(8, 64));
  bench.write(LM_LIM_THERM_GAIN, (pick(32, 128) << 16) | pick(8, 64));
  bench.write(LM_LIM_TRIM_KI, pick(1, 8));
  bench.write(LM_LIM_TRIM_RANGE, sust / 50);
  bench.write(LM_LIM_PKG, (0xffffu << 16) | pick(8, 24));
  for (int c = 0; c < kSize.cores; c++) {
    const uint32_t temp_limit = pick(600, 760) | (random ? 0 : 700);
    const uint32_t core_max = pick(120, 225) | (random ? 0 : 225);
    const uint32_t request = pick(60, 225) | (random ? 0 : 225);
    bench.write(LM_LIM_CORE(c), (request << 24) | (core_max << 16) | temp_limit);
    bench.write(LM_ALLOC_CORE(c), (pick(8, 40) << 8) | pick(0, 255) | (random ? 0 : 0x80));
  }
}

// PORT STIMULUS
void drive_activity(model_bench& bench, std::mt19937& rng, uint32_t level) {
  for (int c = 0; c < kSize.cores; c++) {
    for (int e = 0; e < kSize.events; e++) {
      const uint32_t top = std::min<uint32_t>(level + 1, (1u << kSize.act_w) - 1);
      bench.activity[c][e] = std::uniform_int_distribution<uint32_t>(level / 2, top)(rng);
    }
  }
}

void drive_therm(model_bench& bench, std::mt19937& rng, uint32_t center) {
  for (int c = 0; c < kSize.cores; c++) {
    bench.h().in().therm_lm_code[c] = center + std::uniform_int_distribution<uint32_t>(0, 40)(rng);
  }
}

void drive_telemetry(model_bench& bench, std::mt19937& rng) {
  for (int r = 0; r < kSize.rails; r++) {
    bench.tel_volt[r] = std::uniform_int_distribution<uint32_t>(20000, 32000)(rng);
    bench.tel_curr[r] = std::uniform_int_distribution<uint32_t>(1000, 9000)(rng);
  }
}

// TESTS
// DR-1: activity of interval k-1 is snapshotted at tick k, metered at k+1,
// limited at k+2, allocated and taken by the sequencer at k+3.
int test_pipeline(model_bench& bench, const options& opt) {
  std::mt19937& rng = bench.rng();
  bench.reset();
  base_config(bench, rng, false);
  // The limit is set well above the power of a low activity and well below
  // that of a full-scale one. Caps of 100 let the targets reach their caps,
  // so the budget and the targets are steady before the step.
  bench.write(LM_LIM_SUST_LIMIT, 0xffffff);
  bench.write(LM_LIM_BURST_LIMIT, 0xffffff);
  for (int c = 0; c < kSize.cores; c++) bench.write(LM_LIM_CORE(c), (100u << 24) | (100u << 16) | 700u);
  for (int r = 0; r < kSize.rails; r++) bench.write(LM_LIM_CURR_LIMIT(r), 0xffff);
  bench.write(LM_LIM_SUST_GAIN, (1024u << 16) | 64u);
  bench.write(LM_LIM_BURST_GAIN, (1024u << 16) | 64u);
  const uint32_t full = (1u << kSize.act_w) - 1;
  drive_activity(bench, rng, full / 64);
  drive_telemetry(bench, rng);
  drive_therm(bench, rng, 300);
  bench.write(LM_CTRL, ctrl_bits(false, true, true, false, true, true, true));
  commit(bench);
  bench.h().check(wait_boot(bench), "bring-up finished");
  for (int i = 0; i < 4; i++) bench.step_to_tick();
  const uint32_t low_power = bench.read(LM_PM_PKG_POWER);
  bench.write(LM_LIM_SUST_LIMIT, std::min<uint32_t>(3 * low_power, 0xffffff));
  bench.write(LM_LIM_BURST_LIMIT, std::min<uint32_t>(4 * low_power, 0xffffff));
  commit(bench);
  for (int i = 0; i < 40; i++) {
    read_published(bench, i);
    bench.step_to_tick();
  }

  // Step the activity during interval k-1 and watch each stage move
  const uint64_t k = bench.ref().stamp() + 1;  // the next tick snapshots the step
  drive_activity(bench, rng, full);
  uint32_t power_before = bench.read(LM_PM_PKG_POWER);
  uint32_t budget_before = bench.read(LM_LIM_BUDGET);
  uint32_t target_before = bench.read(LM_ALLOC_LEVEL) >> 16;
  bool clk_moved = false;
  uint64_t clk_stamp = 0;
  const int watch = bench.h().add_callback(lm::Stage::kChecker, [&](lm::Harness& h) {
    for (int c = 0; c < kSize.cores && !clk_moved; c++) {
      if (h.out().lm_clk_req[c]) {
        clk_moved = true;
        clk_stamp = bench.ref().stamp();
      }
    }
  });
  uint64_t power_at = 0, budget_at = 0, target_at = 0;
  for (int i = 0; i < 8; i++) {
    bench.step_to_tick();
    const uint64_t stamp = bench.ref().stamp();
    const uint32_t power = bench.read(LM_PM_PKG_POWER);
    const uint32_t budget = bench.read(LM_LIM_BUDGET);
    const uint32_t target = bench.read(LM_ALLOC_LEVEL) >> 16;
    std::printf("after tick %llu: pkg_power %u budget %u target sum %u ratio0 %u\n", (unsigned long long)stamp,
                power, budget, target, bench.read(LM_CORE_RATIO(0)) >> 24);
    if (!power_at && power != power_before) power_at = stamp;
    if (!budget_at && budget != budget_before) budget_at = stamp;
    if (!target_at && target != target_before) target_at = stamp;
    power_before = power;
    budget_before = budget;
    target_before = target;
    if (i % 2 == 1) read_published(bench, i);
  }
  bench.h().remove_callback(watch);
  std::printf("activity step snapshotted at tick %llu: power moved at tick %llu, budget at %llu, "
              "target at %llu, first clock request after tick %llu\n",
              (unsigned long long)k, (unsigned long long)power_at, (unsigned long long)budget_at,
              (unsigned long long)target_at, (unsigned long long)clk_stamp);
  bench.h().check(power_at == k + 1, "package power published at tick k+1 (k = %llu, seen %llu)",
                  (unsigned long long)k, (unsigned long long)power_at);
  bench.h().check(budget_at == k + 2, "budget published at tick k+2 (seen %llu)", (unsigned long long)budget_at);
  bench.h().check(target_at == k + 3, "targets published at tick k+3 (seen %llu)", (unsigned long long)target_at);
  bench.h().check(clk_moved && clk_stamp == k + 3,
                  "first clock request in the interval after tick k+3 (seen after tick %llu)",
                  (unsigned long long)clk_stamp);
  (void)opt;
  return bench.finish("model_pipeline");
}

// Random legal configurations on fixed seeds, every published value compared
int test_randcfg(model_bench& bench, const options& opt) {
  std::mt19937& rng = bench.rng();
  bench.reset();
  base_config(bench, rng, true);
  drive_telemetry(bench, rng);
  drive_therm(bench, rng, 500);
  drive_activity(bench, rng, 800);
  bench.write(LM_CTRL, ctrl_bits(false, true, true, true, true, true, true));
  commit(bench);
  bench.h().check(wait_boot(bench), "bring-up finished");
  const uint32_t intervals = opt.intervals ? opt.intervals : 60;
  for (uint32_t i = 0; i < intervals; i++) {
    if (i % 4 == 0) drive_activity(bench, rng, std::uniform_int_distribution<uint32_t>(16, 8000)(rng));
    if (i % 3 == 0) drive_therm(bench, rng, std::uniform_int_distribution<uint32_t>(400, 700)(rng));
    if (i % 5 == 0) drive_telemetry(bench, rng);
    if (i % 7 == 3) {
      // A critical excursion on one core for part of an interval: emergency
      // throttle at the output two cycles after the code, and a force
      const int c = int(rng() % kSize.cores);
      bench.step(rng() % 200);
      bench.h().in().therm_lm_code[c] = 900;
      bench.step(60 + rng() % 100);
      bench.h().in().therm_lm_code[c] = 500;
    }
    if (i == intervals / 3) {
      // A code out of range sets a sticky fault, cleared by firmware later
      bench.h().in().therm_lm_code[1] = 1010;
      bench.step_to_tick();
      bench.h().in().therm_lm_code[1] = 500;
    }
    if (i == intervals / 3 + 4) {
      for (int w = 0; w < kWords; w++) bench.write(LM_THERM_FAULT_CLR(w), 0xffffffffu);
    }
    if (i == intervals / 4) {
      // A limit step in mid-run, applied at a tick
      bench.write(LM_LIM_SUST_LIMIT, std::uniform_int_distribution<uint32_t>(40000, 150000)(rng));
      bench.write(LM_COMMIT, 1);
    }
    if (i == intervals / 2) {
      // A limit below the floor sum makes the allocation infeasible, and the
      // loops must come back from it when it is raised (DR-10)
      bench.write(LM_LIM_SUST_LIMIT, 1000);
      bench.write(LM_LIM_BURST_LIMIT, 1200);
      bench.write(LM_COMMIT, 1);
    }
    if (i == intervals - 6) {
      bench.write(LM_LIM_SUST_LIMIT, 150000);
      bench.write(LM_LIM_BURST_LIMIT, 180000);
      bench.write(LM_COMMIT, 1);
    }
    read_published(bench, i);
    if (i % 7 == 3 || i == intervals / 3 + 1) {
      int crit = 0, fault = 0;
      for (int c = 0; c < kSize.cores; c++) {
        crit += bench.ref().therm().crit[c];
        fault += bench.ref().therm().fault[c];
      }
      std::printf("interval %u: %d cores critical, %d thermal faults published\n", i, crit, fault);
    }
    if (i % 5 == 4) {
      const lm::limit_pub& lim = bench.ref().limit();
      const lm::alloc_pub& al = bench.ref().alloc();
      std::printf("interval %llu: pkg_power %u budget %u (sust %u burst %u) trim %lld sum %u level %u "
                  "infeasible %d gain0 0x%x temp0 %u\n",
                  (unsigned long long)bench.ref().stamp(), bench.ref().pmeter().pkg_power, lim.budget,
                  lim.sust_budget, lim.burst_budget, (long long)lim.trim, al.sum, al.level, int(al.infeasible),
                  bench.ref().pmeter().gain[0], bench.ref().therm().temp[0]);
    }
    bench.step_to_tick();
    if (!bench.model_ok()) break;
  }
  return bench.finish("model_randcfg");
}

// Fast path: random sensor codes around the thresholds, outputs every cycle
int test_fastrand(model_bench& bench, const options& opt) {
  std::mt19937& rng = bench.rng();
  bench.reset();
  base_config(bench, rng, false);
  bench.write(LM_SNS_CTRL, (2u << 16) | (3u << 8) | 2u);   // range_limit 2, base_shift 3, vote 2
  bench.write(LM_SNS_TIME, (4u << 16) | 64u);              // warmup 4, freeze_max 64
  const uint32_t top = (1u << kSize.sensor_w) - 1;
  bench.write(LM_SNS_RANGE, ((top - 2) << 16) | 2u);
  bench.write(LM_SNS_STUCK, 400);
  for (int r = 0; r < kSize.rails; r++) {
    bench.write(LM_SNS_RAIL(r), (0x40u << 16) | 0x40u);  // K = 0.25 keeps 6-bit baselines in range
    bench.write(LM_VF_GUARD(r), 20);
  }
  drive_telemetry(bench, rng);
  bench.write(LM_DROOP_CTRL, (3u << 16) | (4u << 8) | (6u << 4) | 2u);
  // Level 1 on need, assert 8 and release 10 codes above it
  bench.write(LM_SNS_MARGIN, 0x060A0408u);
  if (LM_SNS_L1_RESET & LM_SNS_L1_REF_MASK) bench.write(LM_SNS_L1, LM_SNS_L1_RESET & ~LM_SNS_L1_REF_MASK);
  bench.write(LM_CTRL, ctrl_bits(false, false, false, false, false, false, true));
  commit(bench);
  bench.h().check(wait_boot(bench), "bring-up finished");

  // Sensor code model: each core sits a few codes above its level-1 threshold
  // (K x (V - need - margin) = 0.25 x 12 = 3 codes) and random droops pull one
  // sensor or a whole rail below it.
  const int sensor_top = int(top);
  std::vector<int> base(kSize.cores);
  for (int c = 0; c < kSize.cores; c++) base[c] = sensor_top / 2 + int(rng() % 8);
  auto set_code = [&](int c, int value) {
    bench.h().in().sns_lm_code[c] = uint32_t(std::clamp(value, 0, sensor_top));
  };
  for (int c = 0; c < kSize.cores; c++) set_code(c, base[c] + 20);

  // The codes hold still for the first intervals, so every sensor goes bad as
  // stuck and every rail blind until the first clear.
  bench.write(LM_CTRL, ctrl_bits(true, false, false, false, false, false, true));
  commit(bench);
  for (int i = 0; i < 4; i++) bench.step_to_tick();
  for (int c = 0; c < kSize.cores; c++) bench.write(LM_RESID(c), 0);

  const uint32_t intervals = opt.intervals ? opt.intervals : 40;
  std::uniform_int_distribution<int> noise(-1, 1);
  const int stuck_core = kSize.cores - 1;
  for (uint32_t i = 0; i < intervals; i++) {
    // One sensor stops changing for three intervals and goes bad as stuck
    const bool stuck = i >= intervals / 4 && i < intervals / 4 + 3;
    if (i == intervals / 2) {
      // Sensor 0 is switched off and back on, and warms up again
      bench.write(LM_SNS_OFF(0), 1);
      bench.write(LM_COMMIT, 1);
    }
    if (i == intervals / 2 + 2) {
      bench.write(LM_SNS_OFF(0), 0);
      bench.write(LM_COMMIT, 1);
    }
    for (int n = 0; n < 520; n++) {
      for (int c = 0; c < kSize.cores; c++) {
        if (!(stuck && c == stuck_core)) set_code(c, base[c] + 20 + noise(rng));
      }
      const uint32_t event = rng() % 64;
      if (event == 0) {
        const int c = int(rng() % kSize.cores);
        set_code(c, base[c] + 20 - int(rng() % 30));
      } else if (event == 1) {
        const int r = int(rng() % kSize.rails);
        const int depth = int(rng() % 30);
        for (int c = r * kSize.cores_per_rail(); c < (r + 1) * kSize.cores_per_rail(); c++) {
          set_code(c, base[c] + 20 - depth);
        }
      } else if (event == 2 && i > intervals / 2) {
        set_code(int(rng() % kSize.cores), sensor_top);
      }
      bench.step();
    }
    read_published(bench, i);
    int bad = 0, warm = 0;
    for (int c = 0; c < kSize.cores; c++) {
      bad += bench.ref().snsif().bad[c];
      warm += bench.ref().snsif().warm[c];
    }
    if (i % 4 == 3) std::printf("interval %u: %d sensors bad, %d warm\n", i, bad, warm);
    if (i % 8 == 7) {
      // Clear whatever went bad
      for (int w = 0; w < kWords; w++) bench.write(LM_SNS_BAD_CLR(w), 0xffffffffu);
    }
    if (!bench.model_ok()) break;
  }
  return bench.finish("model_fastrand");
}

// Level 1 on Vnet: sags of every length around the transient window, the
// window and the reference changed at ticks, and rails held by missing
// telemetry and by a regulator request left open past its ramp
int test_fastvnet(model_bench& bench, const options& opt) {
  std::mt19937& rng = bench.rng();
  bench.reset();
  base_config(bench, rng, false);
  bench.write(LM_SNS_CTRL, (2u << 16) | (3u << 8) | 2u);   // range_limit 2, base_shift 3, vote 2
  bench.write(LM_SNS_TIME, (4u << 16) | 64u);              // warmup 4, freeze_max 64
  const uint32_t top = (1u << kSize.sensor_w) - 1;
  bench.write(LM_SNS_RANGE, ((top - 2) << 16) | 2u);
  bench.write(LM_SNS_STUCK, 400);
  // K = 0.25: level 1 at 3 codes and release 1 code below the quiet code,
  // level 2 at need + 4 and release at need + 6
  bench.write(LM_SNS_MARGIN, (6u << 24) | (0xfcu << 16) | (4u << 8) | 0xf4u);
  bench.write(LM_SNS_L1, (32u << LM_SNS_L1_WINDOW_SHIFT) | 1u);
  for (int r = 0; r < kSize.rails; r++) {
    bench.write(LM_SNS_RAIL(r), (0x200u << 16) | 0x40u);  // IR drop of 1/8 code per A
    bench.write(LM_VF_GUARD(r), 20);
  }
  drive_telemetry(bench, rng);
  bench.write(LM_DROOP_CTRL, (3u << 16) | (4u << 8) | (6u << 4) | 2u);
  bench.write(LM_VF_SLEW, (0x400u << 16) | 2u);             // 1/64 code per cycle
  bench.write(LM_CTRL, ctrl_bits(false, false, true, false, false, false, true));
  commit(bench);
  bench.h().check(wait_boot(bench), "bring-up finished");

  const int sensor_top = int(top);
  std::vector<int> base(kSize.cores), sag_left(kSize.cores, 0), sag_depth(kSize.cores, 0);
  for (int c = 0; c < kSize.cores; c++) base[c] = sensor_top / 2 + int(rng() % 8);
  auto set_code = [&](int c, int value) {
    bench.h().in().sns_lm_code[c] = uint32_t(std::clamp(value, 0, sensor_top));
  };
  for (int c = 0; c < kSize.cores; c++) set_code(c, base[c] + 20);
  bench.write(LM_CTRL, ctrl_bits(true, false, true, false, false, false, true));
  commit(bench);
  for (int i = 0; i < 4; i++) bench.step_to_tick();
  for (int w = 0; w < kWords; w++) bench.write(LM_SNS_BAD_CLR(w), 0xffffffffu);

  const uint32_t intervals = opt.intervals ? opt.intervals : 48;
  std::uniform_int_distribution<int> noise(-1, 1);
  for (uint32_t i = 0; i < intervals; i++) {
    // Window and reference changes, applied at the next tick
    if (i == intervals / 4) {
      bench.write(LM_SNS_L1, (8u << LM_SNS_L1_WINDOW_SHIFT) | 1u);
      bench.write(LM_COMMIT, 1);
    }
    if (i == intervals / 3) {
      bench.write(LM_SNS_L1, (255u << LM_SNS_L1_WINDOW_SHIFT) | 1u);
      bench.write(LM_COMMIT, 1);
    }
    if (i == intervals / 2) {
      bench.write(LM_SNS_MARGIN, (6u << 24) | (40u << 16) | (4u << 8) | 32u);
      bench.write(LM_SNS_L1, 8u << LM_SNS_L1_WINDOW_SHIFT);
      bench.write(LM_COMMIT, 1);
    }
    if (i == intervals / 2 + 3) {
      bench.write(LM_SNS_MARGIN, (6u << 24) | (0xfcu << 16) | (4u << 8) | 0xf4u);
      bench.write(LM_SNS_L1, (32u << LM_SNS_L1_WINDOW_SHIFT) | 1u);
      bench.write(LM_COMMIT, 1);
    }

    // Telemetry missing for five intervals makes every rail stale
    bench.tel_enable = !(i >= intervals / 5 && i < intervals / 5 + 5);
    if (i % 3 == 0) drive_telemetry(bench, rng);

    // A guardband step on rail 1 acknowledged long after its ramp
    if (i == 2 * intervals / 3 || i == 2 * intervals / 3 + 4) {
      bench.vr_fixed[1] = 1500;
      bench.write(LM_VF_GUARD(1), i == 2 * intervals / 3 ? 24 : 20);
      bench.write(LM_COMMIT, 1);
    }
    if (i == 2 * intervals / 3 + 8) bench.vr_fixed[1] = -1;

    for (int n = 0; n < 520; n++) {
      for (int c = 0; c < kSize.cores; c++) {
        if (sag_left[c] > 0) {
          sag_left[c]--;
          set_code(c, base[c] + 20 - sag_depth[c] + noise(rng));
        } else {
          set_code(c, base[c] + 20 + noise(rng));
        }
      }
      const uint32_t event = rng() % 64;
      if (event == 0) {
        // A single-cycle dip of one sensor
        const int c = int(rng() % kSize.cores);
        set_code(c, base[c] + 20 - int(rng() % 30));
      } else if (event == 1 || event == 2) {
        // A sag of one sensor or a whole rail, shorter or longer than W
        const bool rail = event == 2;
        const int first = int(rng() % kSize.cores);
        const int r = first / kSize.cores_per_rail();
        const int depth = 2 + int(rng() % 5);
        const int length = rng() % 2 ? 2 + int(rng() % 40) : 40 + int(rng() % 300);
        for (int c = rail ? r * kSize.cores_per_rail() : first;
             c < (rail ? (r + 1) * kSize.cores_per_rail() : first + 1); c++) {
          sag_left[c] = length;
          sag_depth[c] = depth;
        }
      }
      bench.step();
    }
    read_published(bench, i);
    if (i % 8 == 7) {
      for (int w = 0; w < kWords; w++) bench.write(LM_SNS_BAD_CLR(w), 0xffffffffu);
    }
    if (i % 4 == 3) {
      std::printf("interval %u: level-1 events %u, level-2 events %u on rail 0\n", i,
                  bench.ref().droop().l1_events[0], bench.ref().droop().l2_events[0]);
    }
    if (!bench.model_ok()) break;
  }
  return bench.finish("model_fastvnet");
}

// Own drop: heavy and light activity, the meter switched off and on at
// ticks and own-drop gains and worst cases changed at random, with level 1
// on Vnet and sags around the thresholds
int test_fastown(model_bench& bench, const options& opt) {
  std::mt19937& rng = bench.rng();
  bench.reset();
  base_config(bench, rng, false);
  bench.write(LM_SNS_CTRL, (2u << 16) | (3u << 8) | 2u);   // range_limit 2, base_shift 3, vote 2
  bench.write(LM_SNS_TIME, (4u << 16) | 64u);              // warmup 4, freeze_max 64
  const uint32_t top = (1u << kSize.sensor_w) - 1;
  bench.write(LM_SNS_RANGE, ((top - 2) << 16) | 2u);
  bench.write(LM_SNS_STUCK, 400);
  bench.write(LM_SNS_MARGIN, (6u << 24) | (0xfcu << 16) | (4u << 8) | 0xf4u);
  bench.write(LM_SNS_L1, (32u << LM_SNS_L1_WINDOW_SHIFT) | 1u);
  auto own_word = [&]() {
    const uint32_t gain = rng() % 4 == 0 ? 0xfffu : rng() % 0x1000;
    return (gain << LM_SNS_OWN_GAIN_SHIFT) | ((rng() % 256) << LM_SNS_OWN_WORST_SHIFT);
  };
  for (int r = 0; r < kSize.rails; r++) {
    bench.write(LM_SNS_RAIL(r), (0x200u << 16) | 0x40u);  // IR drop of 1/8 code per A, K = 0.25
    bench.write(LM_SNS_OWN(r), own_word());
    bench.write(LM_VF_GUARD(r), 20);
  }
  drive_telemetry(bench, rng);
  drive_therm(bench, rng, 500);
  drive_activity(bench, rng, 4000);
  bench.write(LM_DROOP_CTRL, (3u << 16) | (4u << 8) | (6u << 4) | 2u);
  bench.write(LM_CTRL, ctrl_bits(false, true, true, false, false, false, true));
  commit(bench);
  bench.h().check(wait_boot(bench), "bring-up finished");

  const int sensor_top = int(top);
  std::vector<int> base(kSize.cores);
  for (int c = 0; c < kSize.cores; c++) base[c] = sensor_top / 2 + int(rng() % 8);
  auto set_code = [&](int c, int value) {
    bench.h().in().sns_lm_code[c] = uint32_t(std::clamp(value, 0, sensor_top));
  };
  for (int c = 0; c < kSize.cores; c++) set_code(c, base[c] + 20);
  bool meter = true;
  bench.write(LM_CTRL, ctrl_bits(true, true, meter, false, false, false, true));
  commit(bench);
  for (int i = 0; i < 4; i++) bench.step_to_tick();
  for (int w = 0; w < kWords; w++) bench.write(LM_SNS_BAD_CLR(w), 0xffffffffu);

  const uint32_t intervals = opt.intervals ? opt.intervals : 48;
  std::uniform_int_distribution<int> noise(-1, 1);
  uint32_t meter_changes = 0, own_changes = 0;
  for (uint32_t i = 0; i < intervals; i++) {
    if (i % 3 == 0) drive_activity(bench, rng, rng() % 2 ? 8000 : 64);
    if (i % 5 == 0) drive_telemetry(bench, rng);
    if (i % 6 == 5) {
      meter = !meter;
      bench.write(LM_CTRL, ctrl_bits(true, true, meter, false, false, false, true));
      bench.write(LM_COMMIT, 1);
      meter_changes++;
    }
    if (i % 7 == 2) {
      bench.write(LM_SNS_OWN(int(rng() % kSize.rails)), own_word());
      bench.write(LM_COMMIT, 1);
      own_changes++;
    }
    for (int n = 0; n < 520; n++) {
      for (int c = 0; c < kSize.cores; c++) set_code(c, base[c] + 20 + noise(rng));
      if (rng() % 64 == 0) {
        const int r = int(rng() % kSize.rails);
        const int depth = int(rng() % 30);
        for (int c = r * kSize.cores_per_rail(); c < (r + 1) * kSize.cores_per_rail(); c++) {
          set_code(c, base[c] + 20 - depth);
        }
      }
      bench.step();
    }
    read_published(bench, i);
    if (i % 4 == 3) {
      uint32_t valid = 0, low = 255, high = 0;
      for (int c = 0; c < kSize.cores; c++) {
        const uint32_t word = bench.read(LM_SNS_OWN_DROP(c));
        valid += (word & LM_SNS_OWN_DROP_VALID_MASK) != 0;
        low = std::min(low, word & LM_SNS_OWN_DROP_DROP_MASK);
        high = std::max(high, word & LM_SNS_OWN_DROP_DROP_MASK);
      }
      std::printf("interval %u: meter %s, %u estimates valid, own drop %u to %u sixteenths\n", i,
                  meter ? "on" : "off", valid, low, high);
    }
    if (i % 8 == 7) {
      for (int w = 0; w < kWords; w++) bench.write(LM_SNS_BAD_CLR(w), 0xffffffffu);
    }
    if (!bench.model_ok()) break;
  }
  std::printf("%u meter switches, %u own-drop changes\n", meter_changes, own_changes);
  return bench.finish("model_fastown");
}

// V-F tables committed while the sequencer runs: shadow writes to pending
// rails, commits at random times, adoption and the active read-back
int test_tables(model_bench& bench, const options& opt) {
  std::mt19937& rng = bench.rng();
  bench.reset();
  base_config(bench, rng, false);
  drive_telemetry(bench, rng);
  drive_therm(bench, rng, 400);
  drive_activity(bench, rng, 800);

  // A table written before the sequencer runs is adopted at bring-up
  for (int p = 0; p < 32; p++) bench.write(LM_VF_TABLE(0, p), ((121u + 3 * p) << 8) | (8u + 7 * p));
  bench.write(LM_CTRL, ctrl_bits(false, true, true, false, true, true, true));
  commit(bench);
  bench.h().check(wait_boot(bench), "bring-up finished");
  bench.h().check(bench.read(LM_ACTIVE(LM_VF_TABLE(0, 0))) == ((121u << 8) | 8u),
                  "the table committed before bring-up is in use");

  const uint32_t intervals = opt.intervals ? opt.intervals : 60;
  int refused = 0, accepted = 0;
  for (uint32_t i = 0; i < intervals; i++) {
    if (i % 4 == 0) drive_activity(bench, rng, std::uniform_int_distribution<uint32_t>(16, 8000)(rng));
    // Write a shifted table into one rail, some of the words while an
    // earlier table of that rail may still be pending
    const int r = int(rng() % kSize.rails);
    const uint32_t lift = rng() % 8;
    const uint32_t ratio_cut = rng() % 4 == 0 ? 10 : 0;
    for (int p = 0; p < 32; p++) {
      const uint32_t ratio = std::max<int>(8 + 7 * p - int(ratio_cut), 1);
      const uint32_t code = 120 + 3 * p + lift;
      if (bench.write(LM_VF_TABLE(r, p), (code << 8) | ratio)) accepted++;
      else refused++;
      if (rng() % 8 == 0) bench.step(rng() % 64);
    }
    if (rng() % 3) bench.write(LM_COMMIT, 1);
    for (int q = 0; q < kSize.rails; q++) {
      bench.read(LM_ACTIVE(LM_VF_TABLE(q, int(rng() % 32))));
      bench.read(LM_RAIL_FLAGS(q));
    }
    read_published(bench, i);
    bench.step_to_tick();
    if (!bench.model_ok()) break;
  }
  std::printf("table writes: %d accepted, %d refused on a pending rail\n", accepted, refused);
  bench.h().check(refused > 0, "some table writes met a pending rail");
  bench.h().check(accepted > 0, "some table writes were taken");
  return bench.finish("model_tables");
}

// Late acknowledges: a regulator and a clock generator answer after their
// timeouts while the targets move, then recover
int test_faults(model_bench& bench, const options& opt) {
  std::mt19937& rng = bench.rng();
  bench.reset();
  base_config(bench, rng, true);
  bench.write(LM_VF_TIMEOUT, (300u << 16) | 400u);       // clk 300, vr 400 cycles
  drive_telemetry(bench, rng);
  drive_therm(bench, rng, 500);
  drive_activity(bench, rng, 800);
  bench.write(LM_CTRL, ctrl_bits(false, true, true, false, true, true, true));
  commit(bench);
  bench.h().check(wait_boot(bench), "bring-up finished");
  const uint32_t intervals = opt.intervals ? opt.intervals : 40;
  for (uint32_t i = 0; i < intervals; i++) {
    if (i % 3 == 0) drive_activity(bench, rng, std::uniform_int_distribution<uint32_t>(16, 8000)(rng));
    // Rail 0 and core 1 answer late for a while, then normally again
    const bool late = i >= 4 && i < intervals - 12;
    bench.vr_fixed[0] = late ? 700 : -1;
    bench.clk_fixed[1] = late ? 450 : -1;
    read_published(bench, i);
    bench.step_to_tick();
    if (!bench.model_ok()) break;
  }
  const uint32_t irq = bench.read(LM_IRQ_STATUS);
  std::printf("IRQ_STATUS 0x%08x\n", irq);
  bench.h().check(irq & (1u << LM_IRQ_VR_TIMEOUT_SHIFT), "a regulator timeout was raised");
  bench.h().check(irq & (1u << LM_IRQ_CLK_TIMEOUT_SHIFT), "a clock timeout was raised");
  return bench.finish("model_faults");
}

// Register file: random traffic, errors, commits at random times
int test_regrand(model_bench& bench, const options& opt) {
  std::mt19937& rng = bench.rng();
  bench.reset();
  std::vector<uint32_t> addrs = {LM_INTERVAL, LM_SNS_CTRL, LM_SNS_TIME, LM_SNS_RANGE, LM_SNS_STUCK,
                                 LM_SNS_MARGIN, LM_SNS_L1, LM_DROOP_CTRL, LM_THERM_CTRL, LM_THERM_WARN,
                                 LM_THERM_HIGH, LM_THERM_CRIT, LM_THERM_RANGE, LM_PM_CTRL,
                                 LM_LIM_SUST_LIMIT, LM_LIM_BURST_LIMIT, LM_LIM_SHIFT, LM_LIM_SUST_GAIN,
                                 LM_LIM_TRIM_KI, LM_LIM_TRIM_RANGE, LM_LIM_PKG, LM_VF_VRANGE, LM_VF_SLEW,
                                 LM_VF_VMEAN, LM_SAFE, LM_IRQ_ENABLE, LM_IRQ_STATUS, LM_OVERRUN,
                                 LM_ID, LM_PARAM, LM_APPLY_STATUS, LM_CYCLE, LM_STAMP, LM_LOCK};
  for (int r = 0; r < 8; r++) {
    addrs.push_back(LM_SNS_RAIL(r));
    addrs.push_back(LM_SNS_OWN(r));
    addrs.push_back(LM_PM_GAIN_INIT(r));
    addrs.push_back(LM_PM_VLAW(r));
    addrs.push_back(LM_VF_GUARD(r));
    addrs.push_back(LM_LIM_CURR_LIMIT(r));
    addrs.push_back(LM_VF_TABLE(r, rng() % 32));
  }
  for (int i = 0; i < 6; i++) {
    addrs.push_back(LM_LIM_CORE(rng() % 64));
    addrs.push_back(LM_ALLOC_CORE(rng() % 64));
    addrs.push_back(LM_PM_COEF(rng() % 16));
    addrs.push_back(LM_PM_LEAK(rng() % 64));
  }
  addrs.push_back(LM_SNS_OFF(0));
  addrs.push_back(LM_SNS_OFF(1));
  addrs.push_back(0x0ffc);
  addrs.push_back(0x0102);
  addrs.push_back(0x9000);

  // Regulator alert, its status and the unmapped words beside them
  const uint32_t alert_regs[] = {lm::kAlertEnableAddr, lm::kAlertResponseAddr, lm::kAlertHoldAddr,
                                 lm::kAlertTimeoutAddr, 0x0C7C, 0x0C90, 0x8D40, lm::kSafeRailBase};
  for (uint32_t addr : alert_regs) addrs.push_back(addr);
  for (int r = 0; r < 8; r++) {
    addrs.push_back(lm::kAlertRailBase + 4u * uint32_t(r));
    addrs.push_back(lm::kAlertTripsBase + 4u * uint32_t(r));
  }

  // Writing back the reset value of every register an apply check reads
  // makes the shadow set legal again, so some applies are taken.
  auto repair = [&]() {
    const uint32_t fixed[][2] = {{LM_INTERVAL, LM_INTERVAL_RESET},     {LM_SNS_CTRL, LM_SNS_CTRL_RESET(uint32_t(kSize.cores))},
                                 {LM_SNS_MARGIN, LM_SNS_MARGIN_RESET}, {LM_SNS_L1, LM_SNS_L1_RESET},
                                 {LM_DROOP_CTRL, LM_DROOP_CTRL_RESET},
                                 {LM_THERM_WARN, LM_THERM_WARN_RESET}, {LM_THERM_HIGH, LM_THERM_HIGH_RESET},
                                 {LM_THERM_CRIT, LM_THERM_CRIT_RESET}, {LM_THERM_RANGE, LM_THERM_RANGE_RESET},
                                 {LM_LIM_SHIFT, LM_LIM_SHIFT_RESET},   {LM_VF_VRANGE, LM_VF_VRANGE_RESET},
                                 {LM_VF_VMEAN, LM_VF_VMEAN_RESET},     {LM_SAFE, LM_SAFE_RESET},
                                 {lm::kAlertResponseAddr, lm::kAlertResponseReset},
                                 {lm::kAlertHoldAddr, lm::kAlertHoldReset},
                                 {lm::kAlertTimeoutAddr, lm::kAlertTimeoutReset}};
    for (const auto& reg : fixed) bench.write(reg[0], reg[1]);
    bench.write(LM_SNS_RANGE, LM_SNS_RANGE_RESET(kSize.sensor_w));
    for (int r = 0; r < kSize.rails; r++) {
      bench.write(LM_PM_GAIN_INIT(r), LM_PM_GAIN_INIT_RESET);
      for (int p = 0; p < 32; p++) {
        const uint32_t addr = LM_VF_TABLE(r, p);
        if (std::find(addrs.begin(), addrs.end(), addr) != addrs.end()) bench.write(addr, LM_VF_TABLE_RESET(p));
      }
    }
  };

  const uint32_t transfers = opt.intervals ? opt.intervals * 100 : 4000;
  bool locked = false;
  for (uint32_t n = 0; n < transfers; n++) {
    if (n % 400 == 200 || (!locked && n + 1 == transfers / 2)) {
      repair();
      bench.write(LM_COMMIT, 1);
    }
    const uint32_t kind = rng() % 16;
    uint32_t addr = addrs[rng() % addrs.size()];
    if (rng() % 4 == 0) addr |= LM_ACTIVE_OFFSET;
    if (kind < 6) {
      uint32_t data = rng();
      if (addr == LM_LOCK && (locked || n < transfers / 2)) continue;
      if (addr == LM_LOCK) locked = true;
      if (addr == LM_IRQ_STATUS || addr == LM_OVERRUN) data = rng();
      // Intervals stay short so that the run keeps meeting ticks; some are
      // below the legal minimum and must be rejected at apply.
      if (addr == LM_INTERVAL) data = 300 + rng() % 500;
      bench.write(addr, data, rng() % 8 == 0 ? (rng() & 0xf) : 0xf);
    } else if (kind < 8) {
      bench.write(LM_COMMIT, rng() % 4 ? 1 : 0);
    } else if (kind == 8) {
      // Aim a write at the tick cycle
      const uint32_t left = bench.ref().active().ctrl.interval_cycles - 1 - bench.ref().cycle_in_interval();
      if (left >= 3 && left < 600) bench.step(left - 2);
      bench.write(LM_COMMIT, 1);
    } else {
      bench.read(addr);
    }
    if (rng() % 8 == 0) bench.step(rng() % 8);
    if (!bench.model_ok()) break;
  }
  bench.step_to_tick();
  const uint32_t status = bench.read(LM_APPLY_STATUS);
  std::printf("APPLY_STATUS 0x%08x: %u applies taken, last check %u; LOCK %u\n", status, status >> 16,
              status & 0xff, bench.read(LM_LOCK));
  return bench.finish("model_regrand");
}


// Regulator alert: trips on random rails while the loops are in control.
// Every published value, the alert status, the trip counters and the
// throttle outputs are compared, through glitches, re-trips, counter clears
// near a trip, an apply that disables a tripped rail, and the step and
// margin extremes.
int test_alertloop(model_bench& bench, const options& opt) {
  std::mt19937& rng = bench.rng();
  lm::Harness& h = bench.h();
  auto pick = [&](uint32_t lo, uint32_t hi) { return std::uniform_int_distribution<uint32_t>(lo, hi)(rng); };
  bench.reset();
  h.set_alert_delay_all(lm::AlertDelay::kRandom);
  h.set_alert_seed(opt.seed);
  base_config(bench, rng, true);
  drive_telemetry(bench, rng);
  drive_therm(bench, rng, 500);
  drive_activity(bench, rng, 2000);
  uint32_t filter = pick(1, 8);
  bench.write(lm::kAlertResponseAddr, (pick(0, 16) << 16) | (pick(1, 7) << 8) | filter);
  bench.write(lm::kAlertHoldAddr, pick(4, 12));
  bench.write(lm::kAlertTimeoutAddr, (40u << 16) | 400u);
  bench.write(LM_IRQ_ENABLE, 1u << lm::kIrqAlertTrip);
  bench.write(LM_CTRL, ctrl_bits(pick(0, 1), true, true, true, true, true, true));
  commit(bench);
  bench.h().check(wait_boot(bench), "bring-up finished");

  auto read_alert = [&]() {
    for (int r = 0; r < kSize.rails; r++) {
      bench.read(lm::kAlertRailBase + 4u * uint32_t(r));
      bench.read(lm::kAlertTripsBase + 4u * uint32_t(r));
    }
    bench.read(LM_IRQ_STATUS);
  };

  const uint32_t intervals = opt.intervals ? opt.intervals : 80;
  uint32_t enable = (1u << kSize.rails) - 1;
  for (uint32_t i = 0; i < intervals; i++) {
    if (i % 4 == 0) drive_activity(bench, rng, pick(200, 8000));
    if (i % 5 == 0) drive_telemetry(bench, rng);
    const uint32_t event = i % 8;
    const int rail = int(rng() % kSize.rails);
    if (event == 1) {
      // A trip held for part of an interval or several
      h.alert_pulse(unsigned(rail), h.cycle() + pick(0, 300), pick(filter + 2, 1600));
    } else if (event == 3) {
      // A glitch shorter than the filter, which a delayed edge may shorten further
      h.alert_pulse(unsigned(rail), h.cycle() + pick(0, 300), pick(1, filter));
    } else if (event == 5) {
      // A counter clear aimed at the cycle of a trip
      const uint64_t start = h.cycle() + 20;
      h.alert_pulse(unsigned(rail), start, pick(filter + 2, 400));
      bench.step(20 + filter + pick(0, 4));
      bench.write(lm::kAlertTripsBase + 4u * uint32_t(rail), 0);
    } else if (event == 7 && i % 16 == 7) {
      // Every rail at once, one of them tripping again while still tripped
      for (int r = 0; r < kSize.rails; r++) h.alert_pulse(unsigned(r), h.cycle() + 10, pick(filter + 2, 900));
      h.alert_pulse(unsigned(rail), h.cycle() + 1000, pick(filter + 2, 100));
    }
    if (i == intervals / 3) {
      // An apply that disables a rail while it is tripped
      h.alert_pulse(0, h.cycle() + 10, 3000);
      bench.step(200);
      enable &= ~1u;
      bench.write(lm::kAlertEnableAddr, enable);
      bench.write(LM_COMMIT, 1);
    }
    if (i == intervals / 3 + 6) {
      enable |= 1u;
      bench.write(lm::kAlertEnableAddr, enable);
      bench.write(LM_COMMIT, 1);
    }
    if (i == intervals / 2) {
      // Step and margin extremes: the step takes the ceiling to the table's
      // lowest ratio, and a margin of 0 pins the frozen loop to the ceiling
      filter = pick(1, 8);
      bench.write(lm::kAlertResponseAddr, (255u << 16) | (7u << 8) | filter);
      bench.write(LM_LIM_PKG, 0xffffu << 16);
      bench.write(LM_COMMIT, 1);
    }
    if (i == 3 * intervals / 4) {
      filter = pick(1, 8);
      bench.write(lm::kAlertResponseAddr, (1u << 16) | (1u << 8) | filter);
      bench.write(LM_LIM_PKG, (0xffffu << 16) | 255u);
      bench.write(LM_COMMIT, 1);
    }
    if (i % 3 == 2) bench.write(LM_IRQ_STATUS, 1u << lm::kIrqAlertTrip);
    read_published(bench, i);
    read_alert();
    if (i % 8 == 0) {
      std::printf("interval %llu: ceilings", (unsigned long long)bench.ref().stamp());
      for (int r = 0; r < kSize.rails; r++) {
        std::printf(" %u%s", bench.ref().limit().rail_ceil[r], bench.ref().valert_status().trip[r] ? "*" : "");
      }
      std::printf(", trips");
      for (int r = 0; r < kSize.rails; r++) std::printf(" %u", bench.read(lm::kAlertTripsBase + 4u * uint32_t(r)));
      std::printf("\n");
    }
    bench.step_to_tick();
    if (!bench.model_ok()) break;
  }
  std::printf("passes on an undecided alert record: %llu\n",
              (unsigned long long)bench.ref().alert_undecided_passes());
  return bench.finish("model_alertloop");
}
}  // namespace

int main(int argc, char** argv) {
  const options opt = parse(argc, argv);
  model_bench bench(argc, argv, opt.seed);
  bench.trace_apb = opt.trace;
  if (opt.test == "pipeline") return test_pipeline(bench, opt);
  if (opt.test == "randcfg") return test_randcfg(bench, opt);
  if (opt.test == "fastrand") return test_fastrand(bench, opt);
  if (opt.test == "regrand") return test_regrand(bench, opt);
  if (opt.test == "faults") return test_faults(bench, opt);
  if (opt.test == "fastvnet") return test_fastvnet(bench, opt);
  if (opt.test == "tables") return test_tables(bench, opt);
  if (opt.test == "fastown") return test_fastown(bench, opt);
  if (opt.test == "alertloop") return test_alertloop(bench, opt);
  std::printf("FAIL unknown test '%s'\n", opt.test.c_str());
  return 1;
}
