// Short run for the gate-level netlist: bring-up, droop, capping and read-back.
#include <cstdio>
#include <string>

#include "lm_regs.h"
#include "top_env.h"
#include "top_loops.h"

namespace lm {
namespace {

constexpr uint64_t kMissed = 99;

bool quiet(const Harness& h) {
  for (unsigned c = 0; c < kNumCores; ++c) {
    if (h.out().lm_core_stretch[c] || h.out().lm_core_throttle[c]) return false;
  }
  return true;
}

// GATE SMOKE
int gate_smoke(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  TopConfig& cfg = env.cfg;
  cfg.ctrl = kEnBlock | kEnDroop | kEnTherm | kEnPmeter | kEnCal | kEnLimit | kEnAlloc | kEnVfseq;
  cfg.ramp_dwell = 4;
  cfg.temp_limit.assign(kNumCores, 960);
  cfg.sust_limit = 0xFFFFFF;
  cfg.burst_limit = 0xFFFFFF;
  if (!env.bring_up(cfg.ctrl)) return env.finish();

  // Register read-back
  h.check(env.read(LM_ID) == LM_ID_RESET, "ID reads 0x%08x", LM_ID_RESET);
  const uint32_t param = kNumCores | (kNumRails << 8) | (kSensorW << 12) | (kNumEvents << 16) |
                         (kActW << 24);
  h.check(env.read(LM_PARAM) == param, "PARAM reads the size 0x%08x", param);
  h.check(env.read(LM_ACTIVE(LM_CTRL)) == cfg.ctrl, "active CTRL holds the enables 0x%02x", cfg.ctrl);
  h.check(env.read(LM_ACTIVE(LM_LIM_BURST_LIMIT)) == cfg.burst_limit, "active burst limit read back");
  env.write(LM_LIM_TRIM_KI, cfg.trim_ki + 1);
  h.check(env.read(LM_LIM_TRIM_KI) == cfg.trim_ki + 1, "shadow TRIM_KI read back");
  h.check(env.read(LM_ACTIVE(LM_LIM_TRIM_KI)) == cfg.trim_ki, "active TRIM_KI unchanged before COMMIT");
  env.write(LM_LIM_TRIM_KI, cfg.trim_ki);

  env.set_requests(std::vector<uint32_t>(kNumCores, 100));
  h.check(env.wait_settled(400000), "settled at ratio 100");
  h.step(20000);

  // Droop on two cores of every rail, so the rail vote is carried
  for (unsigned r = 0; r < kNumRails; ++r) {
    const unsigned cores[2] = {r * kCoresPerRail, r * kCoresPerRail + 1};
    bool in_range = true;
    for (unsigned core : cores) {
      const uint32_t set2 = env.assert_threshold(core, 1);
      in_range = h.check(set2 >= 3 && set2 - 3 >= cfg.range_lo && set2 - 3 <= cfg.range_hi,
                         "level-2 crossing code in range on core %u", core) && in_range;
      if (in_range) env.force_code(core, set2 - 3);
    }
    if (!in_range) {
      for (unsigned core : cores) env.release_code(core);
      continue;
    }
    const uint64_t flop_cycle = h.cycle() + 1;
    uint64_t stretch[2] = {kMissed, kMissed}, throttle[2] = {kMissed, kMissed};
    for (unsigned n = 0; n < 12; ++n) {
      h.step();
      if (n == 2) {
        for (unsigned core : cores) env.release_code(core);
      }
      for (unsigned i = 0; i < 2; ++i) {
        if (h.out().lm_core_stretch[cores[i]] && stretch[i] == kMissed) stretch[i] = h.cycle() - flop_cycle;
        if (h.out().lm_core_throttle[cores[i]] >= cfg.throttle_l2 && throttle[i] == kMissed) {
          throttle[i] = h.cycle() - flop_cycle;
        }
      }
    }
    for (unsigned i = 0; i < 2; ++i) {
      h.check(stretch[i] <= 2, "core %u stretches %llu cycles after the crossing",
              cores[i], static_cast<unsigned long long>(stretch[i]));
      h.check(throttle[i] <= 3, "core %u throttles %llu cycles after the crossing",
              cores[i], static_cast<unsigned long long>(throttle[i]));
    }
    h.check(h.step_until([&] { return quiet(h); }, 20000), "outputs return to zero after the droop");
  }
  const std::vector<uint32_t> events = env.droop_events(1);
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.check(events[r] > 0, "rail %u counted its level-2 droop", r);
  }

  // Capping at 70% of the measured package power
  Workload heavy;
  if (!env.load_workload("vector", heavy)) return env.finish();
  env.plant->set_workload(&heavy);
  env.set_requests(std::vector<uint32_t>(kNumCores, 164));
  for (unsigned n = 0; n < 16; ++n) next_interval(h);
  const double uncapped = env.plant->intervals().back().pkg_nj;
  cfg.burst_limit = static_cast<uint32_t>(0.7 * uncapped);
  env.write(LM_LIM_BURST_LIMIT, cfg.burst_limit);
  env.commit();
  double capped = 0;
  const unsigned intervals = 96;
  for (unsigned n = 0; n < intervals; ++n) {
    next_interval(h);
    if (n >= intervals - 8) capped += env.plant->intervals().back().pkg_nj / 8;
  }
  char text[160];
  std::snprintf(text, sizeof(text), "package power %.0f nJ uncapped, %.0f nJ capped at %u nJ",
                uncapped, capped, cfg.burst_limit);
  env.report(text);
  h.check(capped < 0.8 * uncapped, "capped power %.0f nJ below 80%% of %.0f nJ", capped, uncapped);
  h.check(env.read(LM_OVERRUN) == 0, "no interval unit overran");
  return env.finish();
}

RegisterTest register_gate_smoke("gate_smoke", gate_smoke);

}  // namespace
}  // namespace lm
