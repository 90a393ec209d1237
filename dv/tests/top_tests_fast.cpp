// Fast-path tests at the top level: latency, vote, sensor faults, commanded moves.
#include <algorithm>
#include <cstdio>
#include <string>

#include "lm_regs.h"
#include "top_env.h"

namespace lm {
namespace {

constexpr unsigned kMissed = 99;

struct Latency {
  unsigned stretch = kMissed;
  unsigned throttle = kMissed;
};

bool quiet(const Harness& h) {
  for (unsigned c = 0; c < kNumCores; ++c) {
    if (h.out().lm_core_stretch[c] || h.out().lm_core_throttle[c]) return false;
  }
  return true;
}

// Code that crosses the given level's assert threshold and, for level 1, not
// the level-2 one. Returns false when no such in-range code exists.
bool crossing_code(TopEnv& env, unsigned core, unsigned level, uint32_t& code) {
  const uint32_t set1 = env.assert_threshold(core, 0);
  const uint32_t set2 = env.assert_threshold(core, 1);
  if (level == 1) {
    if (set2 < 3) return false;
    code = set2 - 3;
  } else {
    if (set1 < set2 + 4) return false;
    code = set1 - 2;
  }
  return code >= env.cfg.range_lo && code <= env.cfg.range_hi;
}

// Forces the codes in the current cycle, holds them for a few cycles and
// measures each core's latency from the input flop to its outputs.
std::vector<Latency> cross(TopEnv& env, const std::vector<unsigned>& cores,
                           const std::vector<uint32_t>& codes, unsigned level,
                           unsigned hold) {
  Harness& h = env.h;
  std::vector<Latency> result(kNumCores);
  const uint32_t throttle_level = level == 1 ? env.cfg.throttle_l2 : env.cfg.throttle_l1;
  for (std::size_t i = 0; i < cores.size(); ++i) env.force_code(cores[i], codes[i]);
  const uint64_t flop_cycle = h.cycle() + 1;
  for (unsigned n = 0; n < 12; ++n) {
    h.step();
    if (n + 1 == hold) {
      for (unsigned core : cores) env.release_code(core);
    }
    const unsigned latency = static_cast<unsigned>(h.cycle() - flop_cycle);
    for (unsigned c = 0; c < kNumCores; ++c) {
      if (h.out().lm_core_stretch[c] && result[c].stretch == kMissed) result[c].stretch = latency;
      if (h.out().lm_core_throttle[c] >= throttle_level && result[c].throttle == kMissed) {
        result[c].throttle = latency;
      }
    }
  }
  if (hold > 12) {
    for (unsigned core : cores) env.release_code(core);
  }
  h.check(h.step_until([&] { return quiet(h); }, 20000), "outputs return to zero after a crossing");
  return result;
}

TopConfig fast_config(TopEnv& env) {
  TopConfig cfg = env.cfg;
  cfg.ctrl = kEnBlock | kEnDroop | kEnVfseq | kEnAlloc;
  cfg.ramp_dwell = 4;
  cfg.stretch_hold = 8;
  return cfg;
}

// LATENCY
int latency_run(const TestArgs& args, bool full) {
  TopEnv env(args);
  Harness& h = env.h;
  env.cfg = fast_config(env);
  if (!env.bring_up(env.cfg.ctrl)) return env.finish();
  env.set_requests(std::vector<uint32_t>(kNumCores, 100));
  h.check(env.wait_settled(400000), "settled at ratio 100");
  h.step(20000);

  std::vector<unsigned> worst_stretch(kNumCores, 0), worst_throttle(kNumCores, 0);
  std::vector<unsigned> worst_l1(kNumCores, 0);
  unsigned crossings = 0;
  auto record = [&](const std::vector<Latency>& lat, const std::vector<unsigned>& cores,
                    unsigned level) {
    for (unsigned c : cores) {
      ++crossings;
      if (level == 1) {
        worst_stretch[c] = std::max(worst_stretch[c], lat[c].stretch);
        worst_throttle[c] = std::max(worst_throttle[c], lat[c].throttle);
        h.check(lat[c].stretch <= 2, "core %u stretch latency %u", c, lat[c].stretch);
        h.check(lat[c].throttle <= 3, "core %u throttle latency %u", c, lat[c].throttle);
      } else {
        worst_l1[c] = std::max(worst_l1[c], lat[c].throttle);
        h.check(lat[c].throttle <= 3, "core %u level-1 throttle latency %u", c, lat[c].throttle);
      }
    }
  };

  const unsigned rounds = full ? 4 : 1;
  for (unsigned round = 0; round < rounds; ++round) {
    // One sensor at a time on every core
    for (unsigned c = 0; c < kNumCores; ++c) {
      uint32_t code = 0;
      h.step(1 + (c * 7 + round * 5) % 13);
      if (!h.check(crossing_code(env, c, 1, code), "level-2 crossing code for core %u", c)) continue;
      auto lat = cross(env, {c}, {code}, 1, 1 + round % 3);
      record(lat, {c}, 1);
      if (full) {
        uint32_t code1 = 0;
        if (crossing_code(env, c, 0, code1)) {
          auto lat1 = cross(env, {c}, {code1}, 0, 2);
          record(lat1, {c}, 0);
        }
      }
    }
    // Whole rails
    for (unsigned r = 0; r < kNumRails; ++r) {
      std::vector<unsigned> cores;
      std::vector<uint32_t> codes;
      for (unsigned c = r * kCoresPerRail; c < (r + 1) * kCoresPerRail; ++c) {
        uint32_t code = 0;
        if (crossing_code(env, c, 1, code)) {
          cores.push_back(c);
          codes.push_back(code);
        }
      }
      h.step(3 + round);
      auto lat = cross(env, cores, codes, 1, 3);
      record(lat, cores, 1);
    }
    // Every core at once
    std::vector<unsigned> cores;
    std::vector<uint32_t> codes;
    for (unsigned c = 0; c < kNumCores; ++c) {
      uint32_t code = 0;
      if (crossing_code(env, c, 1, code)) {
        cores.push_back(c);
        codes.push_back(code);
      }
    }
    auto lat = cross(env, cores, codes, 1, 2);
    record(lat, cores, 1);
  }

  env.report("Response latency, cycles from the crossing sample at the input flop");
  env.report("core  stretch  throttle  level-1 throttle");
  unsigned max_stretch = 0, max_throttle = 0, max_l1 = 0;
  for (unsigned c = 0; c < kNumCores; ++c) {
    char line[96];
    std::snprintf(line, sizeof(line), "%4u  %7u  %8u  %16s", c, worst_stretch[c], worst_throttle[c],
                  full ? std::to_string(worst_l1[c]).c_str() : "-");
    env.report(line);
    max_stretch = std::max(max_stretch, worst_stretch[c]);
    max_throttle = std::max(max_throttle, worst_throttle[c]);
    max_l1 = std::max(max_l1, worst_l1[c]);
  }
  char line[160];
  std::snprintf(line, sizeof(line),
                "worst over %u crossings: stretch %u (limit 2), throttle %u (limit 3)", crossings,
                max_stretch, max_throttle);
  env.report(line);
  if (full) {
    std::snprintf(line, sizeof(line), "worst level-1 throttle %u (limit 3)", max_l1);
    env.report(line);
  }
  return env.finish();
}

int latency_short(const TestArgs& args) { return latency_run(args, false); }
int latency_full(const TestArgs& args) { return latency_run(args, true); }

// VOTE: A SINGLE CROSSING STAYS ON ITS CORE, TWO CARRY THE RAIL
int vote(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.cfg = fast_config(env);
  if (!env.bring_up(env.cfg.ctrl)) return env.finish();
  env.set_requests(std::vector<uint32_t>(kNumCores, 100));
  h.check(env.wait_settled(400000), "settled");
  h.step(20000);
  if (kCoresPerRail < 3) {
    h.note("fewer than three cores per rail, the vote cases need three");
    return env.finish();
  }

  for (unsigned r = 0; r < kNumRails; ++r) {
    const unsigned first = r * kCoresPerRail;
    uint32_t code0 = 0, code1 = 0;
    if (!h.check(crossing_code(env, first, 1, code0) && crossing_code(env, first + 1, 1, code1),
                 "crossing codes on rail %u", r)) {
      continue;
    }

    // One sensor
    auto lat = cross(env, {first}, {code0}, 1, 2);
    h.check(lat[first].stretch <= 2, "rail %u single crossing: own core stretches in %u", r,
            lat[first].stretch);
    for (unsigned c = 0; c < kNumCores; ++c) {
      if (c == first) continue;
      h.check(lat[c].stretch == kMissed && lat[c].throttle == kMissed,
              "rail %u single crossing: core %u not affected", r, c);
    }

    // Two sensors in the same cycle
    lat = cross(env, {first, first + 1}, {code0, code1}, 1, 2);
    for (unsigned c = 0; c < kNumCores; ++c) {
      if (rail_of_core(c) == r) {
        h.check(lat[c].stretch <= 2 && lat[c].throttle <= 3,
                "rail %u vote: core %u follows with stretch %u throttle %u", r, c,
                lat[c].stretch, lat[c].throttle);
      } else {
        h.check(lat[c].stretch == kMissed, "rail %u vote: core %u on rail %u untouched", r, c,
                rail_of_core(c));
      }
    }

    // Two sensors one cycle apart
    crossing_code(env, first, 1, code0);
    crossing_code(env, first + 1, 1, code1);
    env.force_code(first, code0);
    const uint64_t flop0 = h.cycle() + 1;
    h.step();
    env.force_code(first + 1, code1);
    const uint64_t flop1 = h.cycle() + 1;
    std::vector<uint64_t> seen(kNumCores, 0);
    for (unsigned n = 0; n < 10; ++n) {
      h.step();
      if (n == 1) {
        env.release_code(first);
        env.release_code(first + 1);
      }
      for (unsigned c = first; c < first + kCoresPerRail; ++c) {
        if (h.out().lm_core_stretch[c] && !seen[c]) seen[c] = h.cycle();
      }
    }
    h.check(seen[first] && seen[first] - flop0 <= 2, "first crossing core stretches in 2");
    for (unsigned c = first + 1; c < first + kCoresPerRail; ++c) {
      h.check(seen[c] && seen[c] - flop1 <= 2, "core %u follows the second crossing in %lld", c,
              static_cast<long long>(seen[c] ? seen[c] - flop1 : 99));
    }
    h.check(h.step_until([&] { return quiet(h); }, 20000), "quiet again");
  }
  return env.finish();
}

// SENSOR FAULTS
int sensor_faults(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.cfg = fast_config(env);
  env.cfg.stuck_window = 2048;
  env.cfg.range_limit = 16;
  if (!env.bring_up(env.cfg.ctrl)) return env.finish();
  env.set_requests(std::vector<uint32_t>(kNumCores, 100));
  h.check(env.wait_settled(400000), "settled");
  h.step(10000);
  env.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  env.write(LM_IRQ_ENABLE, 1u << LM_IRQ_SNS_BAD_SHIFT);

  struct Case {
    SensorFault fault;
    const char* name;
    bool must_go_bad;
    bool own_core_may_react;
  };
  const Case cases[] = {
      {SensorFault::kStuck, "stuck in range", true, false},
      {SensorFault::kStuckLow, "stuck below threshold", true, true},
      {SensorFault::kRangeHigh, "out of range high", true, false},
      {SensorFault::kRangeLow, "out of range low", true, false},
      {SensorFault::kNoise, "noisy", false, true},
  };
  const uint32_t full = (1u << kSensorW) - 1;
  unsigned index = 0;
  for (const Case& fault_case : cases) {
    const unsigned rail = index % kNumRails;
    const unsigned sensor = rail * kCoresPerRail + (index % kCoresPerRail);
    ++index;
    uint32_t value = 0;
    if (fault_case.fault == SensorFault::kStuckLow) {
      uint32_t code = 0;
      if (!crossing_code(env, sensor, 1, code)) continue;
      value = code;
    } else if (fault_case.fault == SensorFault::kRangeHigh) {
      if (env.cfg.range_hi >= full) continue;
      value = env.cfg.range_hi + 1;
    } else if (fault_case.fault == SensorFault::kRangeLow) {
      if (env.cfg.range_lo == 0) continue;
      value = env.cfg.range_lo - 1;
    }

    // Watch the rest of the rail and the faulty core every cycle
    uint64_t others = 0, own = 0;
    const int watch = h.add_callback(Stage::kChecker, [&](Harness& hh) {
      for (unsigned c = rail * kCoresPerRail; c < (rail + 1) * kCoresPerRail; ++c) {
        const bool active = hh.out().lm_core_stretch[c] || hh.out().lm_core_throttle[c];
        if (c == sensor) own += active;
        else others += active;
      }
    });
    const std::vector<uint32_t> l1_before = env.droop_events(0);
    const std::vector<uint32_t> l2_before = env.droop_events(1);
    env.plant->set_sensor_fault(sensor, fault_case.fault, value);
    const uint64_t limit = 3 * env.cfg.stuck_window + 2000;
    bool bad = false;
    for (uint64_t waited = 0; waited < limit && !bad; waited += 200) {
      h.step(200);
      bad = env.read(LM_CORE_FLAGS(sensor)) & 1;
    }
    if (fault_case.must_go_bad) {
      h.check(bad, "%s sensor %u marked bad", fault_case.name, sensor);
    }
    if (bad) {
      // Past the stretch hold and the ramp a bad sensor must leave its core alone.
      h.step(200);
      const uint64_t own_mark = own;
      h.step(300);
      h.check(own == own_mark, "%s: core %u quiet once its sensor is bad", fault_case.name, sensor);
    }
    h.check(others == 0, "%s sensor %u: no droop response on the other cores of rail %u (%llu)",
            fault_case.name, sensor, rail, static_cast<unsigned long long>(others));
    if (!fault_case.own_core_may_react) {
      h.check(own == 0, "%s sensor %u: its own core did not react", fault_case.name, sensor);
      h.check(env.droop_events(0) == l1_before && env.droop_events(1) == l2_before,
              "%s sensor %u: no droop event counted", fault_case.name, sensor);
    }
    h.remove_callback(watch);

    // Clear and re-admit
    env.plant->set_sensor_fault(sensor, SensorFault::kNone);
    h.step(10);
    env.write(LM_SNS_BAD_CLR(sensor / 32), 1u << (sensor % 32));
    bool warm = false;
    for (unsigned n = 0; n < 400 && !warm; ++n) {
      h.step(100);
      const uint32_t flags = env.read(LM_CORE_FLAGS(sensor));
      warm = !(flags & 1) && (flags & 2);
    }
    h.check(warm, "%s sensor %u re-admitted and warm after clear", fault_case.name, sensor);
  }
  h.check(env.read(LM_IRQ_STATUS) & (1u << LM_IRQ_SNS_BAD_SHIFT), "SNS_BAD interrupt status set");
  return env.finish();
}

// COMMANDED 50 MV MOVES
int commanded_step(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.cfg = fast_config(env);
  env.cfg.ctrl |= kEnTherm | kEnPmeter;
  if (!env.bring_up(env.cfg.ctrl)) return env.finish();
  env.set_requests(std::vector<uint32_t>(kNumCores, 100));
  h.check(env.wait_settled(400000), "settled");
  h.step(30000);

  const std::vector<uint32_t> l1_before = env.droop_events(0);
  const std::vector<uint32_t> l2_before = env.droop_events(1);
  uint64_t active = 0;
  const int watch = h.add_callback(Stage::kChecker, [&](Harness& hh) {
    active += !quiet(hh);
  });

  std::vector<double> vdie_before(kNumRails);
  for (unsigned r = 0; r < kNumRails; ++r) vdie_before[r] = env.plant->vdie_mv(r);
  for (int direction : {+1, -1}) {
    for (unsigned r = 0; r < kNumRails; ++r) {
      env.cfg.guardband[r] = static_cast<uint32_t>(static_cast<int>(env.cfg.guardband[r]) + 10 * direction);
      env.write(LM_VF_GUARD(r), env.cfg.guardband[r]);
    }
    env.commit();
    h.check(env.wait_settled(200000), "settled after a %s of 50 mV", direction > 0 ? "rise" : "fall");
    for (unsigned r = 0; r < kNumRails; ++r) {
      h.note("rail %u die voltage %.1f mV", r, env.plant->vdie_mv(r));
    }
    h.step(5000);
  }
  h.remove_callback(watch);
  h.check(active == 0, "no stretch or throttle during the commanded moves (%llu cycles)",
          static_cast<unsigned long long>(active));
  const std::vector<uint32_t> l1_after = env.droop_events(0);
  const std::vector<uint32_t> l2_after = env.droop_events(1);
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.check(l1_after[r] == l1_before[r] && l2_after[r] == l2_before[r],
            "rail %u droop events unchanged (%u->%u, %u->%u)", r, l1_before[r], l1_after[r],
            l2_before[r], l2_after[r]);
  }
  return env.finish();
}

RegisterTest register_latency_short("latency_short", latency_short);
RegisterTest register_latency_full("latency_full", latency_full);
RegisterTest register_vote("vote", vote);
RegisterTest register_sensor_faults("sensor_faults", sensor_faults);
RegisterTest register_commanded_step("commanded_step", commanded_step);

}  // namespace
}  // namespace lm
