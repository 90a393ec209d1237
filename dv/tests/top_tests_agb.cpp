// Adaptive guardband, blind rule and need pass-through tests at the top level.
#include <algorithm>

#include "top_newunits.h"

namespace lm {
namespace {

constexpr uint32_t kAgbEnables = kEnBlock | kEnDroop | kEnVfseq | kEnAlloc | kEnTherm | kEnPmeter | kEnAgb;

struct RailGuard {
  int32_t offset = 0;
  uint32_t count = 0;
  uint32_t steps_up = 0;
  uint32_t steps_down = 0;
  bool frozen = false;
};

RailGuard read_guard(TopEnv& env, unsigned rail) {
  RailGuard guard;
  const uint32_t word = env.read(LM_AGB_RAIL(rail));
  guard.offset = static_cast<int8_t>(word & 0xFF);
  guard.count = word >> 16;
  const uint32_t steps = env.read(LM_AGB_RAIL_STEPS(rail));
  guard.steps_up = steps & 0xFFFF;
  guard.steps_down = steps >> 16;
  guard.frozen = (env.read(LM_RAIL_FLAGS(rail)) >> LM_RAIL_FLAGS_AGB_FROZEN_SHIFT) & 1;
  return guard;
}

// Bring-up with the guardband fuses driven before the reset is released
bool agb_bring_up(TopEnv& env, uint32_t enables, int32_t fuse_min, int32_t fuse_max) {
  env.start(env.cfg.boot_vcode, env.cfg.tables[0].ratio[0]);
  for (unsigned r = 0; r < kNumRails; ++r) {
    env.h.in().fuse_lm_agb_min[r] = fuse_min;
    env.h.in().fuse_lm_agb_max[r] = fuse_max;
  }
  env.h.reset(8);
  env.cfg.ctrl = enables;
  env.program(env.cfg);
  env.commit();
  const bool off = env.wait_protection_off(200000);
  env.h.check(off, "reset protection ended after bring-up");
  return off;
}

// Reads whose value the model left undecided, shown with the verdict
int finish_agb(TopEnv& env) {
  if (env.reference) {
    env.h.note("model left %llu register reads undecided",
               static_cast<unsigned long long>(env.reference->unchecked_reads()));
  }
  return finish_with_mismatches(env);
}

// Settled state with each rail's published offset added to its guardband
bool settle(TopEnv& env, uint64_t limit) {
  const std::vector<uint32_t> guardband = env.cfg.guardband;
  for (unsigned r = 0; r < kNumRails; ++r) {
    const int32_t offset = static_cast<int8_t>(env.read(LM_AGB_RAIL(r)) & 0xFF);
    env.cfg.guardband[r] = static_cast<uint32_t>(static_cast<int32_t>(guardband[r]) + offset);
  }
  const bool ok = env.wait_settled(limit);
  env.cfg.guardband = guardband;
  return ok;
}

// Steps to the cycle after the next tick, then a few cycles for the publish
void next_interval(TopEnv& env) {
  env.h.step_to_tick();
  env.h.step(2);
}

uint64_t droop_events_total(TopEnv& env) {
  uint64_t total = 0;
  for (unsigned level = 0; level < 2; ++level) {
    for (uint32_t count : env.droop_events(level)) total += count;
  }
  return total;
}

// QUIET RAIL STEPS DOWN TO ITS FLOOR
int agb_quiet_down(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  if (!agb_bring_up(env, kAgbEnables & ~kEnAgb, -2, 10)) return finish_agb(env);
  env.set_requests(std::vector<uint32_t>(kNumCores, 100));
  h.check(settle(env, 400000), "settled with the guardband held");
  const uint64_t events = droop_events_total(env);
  for (unsigned r = 0; r < kNumRails; ++r) {
    const RailGuard guard = read_guard(env, r);
    h.check(guard.offset == 10 && guard.frozen, "rail %u held at the fused maximum while disabled", r);
  }

  write_agb(env, 2, 2, 4, 2, 16);
  env.write(LM_CTRL, kAgbEnables);
  env.commit();
  std::vector<int32_t> last(kNumRails, 10);
  for (unsigned n = 0; n < 20; ++n) {
    next_interval(env);
    for (unsigned r = 0; r < kNumRails; ++r) {
      const RailGuard guard = read_guard(env, r);
      h.check(guard.offset <= last[r] && guard.offset >= -2, "rail %u offset %d never rises on a quiet rail",
              r, guard.offset);
      last[r] = guard.offset;
    }
  }
  for (unsigned r = 0; r < kNumRails; ++r) {
    const RailGuard guard = read_guard(env, r);
    h.check(guard.offset == -2, "rail %u reaches the fused minimum -2 (offset %d)", r, guard.offset);
    h.check(guard.steps_down == 6 && guard.steps_up == 0, "rail %u took 6 steps down (%u down, %u up)", r,
            guard.steps_down, guard.steps_up);
    h.check(!guard.frozen, "rail %u not frozen", r);
  }
  h.check(settle(env, 200000), "settled at the lowered voltage");
  h.check(droop_events_total(env) == events, "no droop event on the way down");
  return finish_agb(env);
}

// A SINGLE CORE STRETCHING OFTEN STEPS THE OFFSET UP
int agb_stretch_up(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  if (!agb_bring_up(env, kAgbEnables & ~kEnAgb, -10, 10)) return finish_agb(env);
  env.set_requests(std::vector<uint32_t>(kNumCores, 100));
  h.check(settle(env, 400000), "settled");
  write_agb(env, 2, 2, 2, 2, 16);
  env.write(LM_CTRL, kAgbEnables);
  env.commit();
  for (unsigned n = 0; n < 8; ++n) next_interval(env);
  const RailGuard low = read_guard(env, 0);
  h.note("rail 0 offset %d after eight quiet intervals", low.offset);
  h.check(low.offset < 10, "quiet rail stepped down first");

  // Core 1 alone dips below its level-2 threshold every 40 cycles, so the
  // rail vote never rises but the rail starts about 13 stretches an interval,
  // each after more than the reset quiet gap of 16 cycles. The dip goes 10
  // codes under the threshold, because a visit that samples it pulls the
  // baseline down by about a code.
  const unsigned core = 1;
  const uint32_t code = env.assert_threshold(core, 1) - 10;
  const uint32_t released = h.in().sns_lm_code[core];
  unsigned phase = 0;
  const int pulse = h.add_callback(Stage::kStimulus, [&](Harness& hh) {
    if (phase % 40 < 2) {
      env.force_code(core, code);
    } else if (phase % 40 == 2) {
      env.release_code(core);
    }
    ++phase;
    (void)hh;
  });
  for (unsigned n = 0; n < 4; ++n) next_interval(env);
  h.remove_callback(pulse);
  env.release_code(core);
  (void)released;
  const RailGuard high = read_guard(env, 0);
  h.note("rail 0 offset %d, count %u, steps up %u", high.offset, high.count, high.steps_up);
  h.check(high.offset > low.offset, "offset stepped up when the stretch rate rose (%d to %d)", low.offset,
          high.offset);
  h.check(high.steps_up >= 1, "step up counted");
  h.check(high.count > 16, "window count %u above the high target", high.count);
  const RailGuard other = read_guard(env, 1);
  h.check(other.steps_up == 0, "rail 1 without stretches took no step up");
  return finish_agb(env);
}

// EVERY HOLD CAUSE RETURNS THE FUSED MAXIMUM
int agb_hold(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.cfg.vr_timeout = 6000;
  env.cfg.clk_timeout = 2000;
  if (!agb_bring_up(env, kAgbEnables & ~kEnAgb, -2, 10)) return finish_agb(env);
  env.set_requests(std::vector<uint32_t>(kNumCores, 100));
  h.check(settle(env, 400000), "settled");
  write_agb(env, 1, 2, 0, 2, 16);
  env.write(LM_CTRL, kAgbEnables);
  env.commit();

  auto stepped_down = [&](unsigned rail) {
    for (unsigned n = 0; n < 4; ++n) next_interval(env);
    const RailGuard guard = read_guard(env, rail);
    h.check(guard.offset < 10 && !guard.frozen, "rail %u stepped down before the hold (offset %d)", rail,
            guard.offset);
  };
  auto held = [&](unsigned rail, const char* cause) {
    const RailGuard guard = read_guard(env, rail);
    h.check(guard.offset == 10 && guard.frozen, "rail %u at the fused maximum and frozen on %s (offset %d)",
            rail, cause, guard.offset);
  };

  // Disable
  stepped_down(0);
  env.write(LM_CTRL, kAgbEnables & ~kEnAgb);
  env.commit();
  next_interval(env);
  for (unsigned r = 0; r < kNumRails; ++r) held(r, "disable");
  env.write(LM_CTRL, kAgbEnables);
  env.commit();

  // Every sensor of rail 0 off
  stepped_down(0);
  env.cfg.sensor_off.assign(kNumCores, 0);
  for (unsigned c = 0; c < kCoresPerRail; ++c) env.cfg.sensor_off[c] = 1;
  env.write(LM_SNS_OFF(0), (1u << kCoresPerRail) - 1);
  env.commit();
  next_interval(env);
  h.check(env.read(LM_RAIL_FLAGS(0)) & 1, "rail 0 blind with every sensor off");
  held(0, "every sensor off");
  h.check(!(env.read(LM_RAIL_FLAGS(1)) & 1), "rail 1 not blind");
  h.check(!read_guard(env, 1).frozen, "rail 1 keeps adapting");

  // Back on with a long warm-up: blind while every sensor warms up
  env.write(LM_SNS_TIME, (env.cfg.freeze_max & 0xFFFF) | (40u << 16));
  env.write(LM_SNS_OFF(0), 0);
  env.commit();
  for (unsigned n = 0; n < 3; ++n) {
    next_interval(env);
    h.check((env.read(LM_CORE_FLAGS(0)) & 2) == 0, "sensor 0 still warming up");
    h.check(env.read(LM_RAIL_FLAGS(0)) & 1, "rail 0 blind while warming up");
    held(0, "every sensor warming up");
  }
  h.check(h.step_until([&] { return (env.read(LM_RAIL_FLAGS(0)) & 1) == 0; }, 200000),
          "rail 0 sees again once a sensor is warm");
  stepped_down(0);

  // Regulator fault on rail 0
  env.plant->set_vr_agent(0, VrAgent::kNeverAck);
  std::vector<uint32_t> request(kNumCores, 100);
  for (unsigned c = 0; c < kCoresPerRail; ++c) request[c] = 140;
  env.set_requests(request);
  h.check(h.step_until([&] { return (env.read(LM_RAIL_FLAGS(0)) >> 4) & 1; }, 100000), "vr_fault on rail 0");
  next_interval(env);
  held(0, "a regulator fault");
  env.plant->set_vr_agent(0, VrAgent::kNormal);
  h.check(h.step_until([&] { return ((env.read(LM_RAIL_FLAGS(0)) >> 4) & 1) == 0; }, 400000),
          "vr_fault clears after the late acknowledge");
  stepped_down(0);
  return finish_agb(env);
}

// A COMMANDED 50 MV DECREASE AND INCREASE WITH NO DROOP EVENT
int agb_commanded(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  if (!agb_bring_up(env, kAgbEnables & ~kEnAgb, 0, 10)) return finish_agb(env);
  env.set_requests(std::vector<uint32_t>(kNumCores, 100));
  h.check(settle(env, 400000), "settled");
  h.step(20000);
  const uint64_t events = droop_events_total(env);
  std::vector<double> before(kNumRails);
  for (unsigned r = 0; r < kNumRails; ++r) before[r] = env.plant->vdie_mv(r);
  uint64_t active = 0;
  const int watch = h.add_callback(Stage::kChecker, [&](Harness& hh) {
    for (unsigned c = 0; c < kNumCores; ++c) active += hh.out().lm_core_stretch[c] || hh.out().lm_core_throttle[c];
  });

  // One window of one interval, a step of 10 codes
  write_agb(env, 1, 10, 0, 2, 16);
  env.write(LM_CTRL, kAgbEnables);
  env.commit();
  next_interval(env);
  next_interval(env);
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.check(read_guard(env, r).offset == 0, "rail %u stepped 10 codes down", r);
  }
  h.check(settle(env, 200000), "settled 50 mV lower");
  h.step(5000);
  for (unsigned r = 0; r < kNumRails; ++r) {
    const double drop = before[r] - env.plant->vdie_mv(r);
    h.note("rail %u fell by %.1f mV", r, drop);
    h.check(drop > 40.0 && drop < 60.0, "rail %u fell by about 50 mV (%.1f)", r, drop);
  }

  env.write(LM_CTRL, kAgbEnables & ~kEnAgb);
  env.commit();
  next_interval(env);
  h.check(settle(env, 200000), "settled 50 mV higher");
  h.step(5000);
  for (unsigned r = 0; r < kNumRails; ++r) {
    const double change = env.plant->vdie_mv(r) - before[r];
    h.check(change > -10.0 && change < 10.0, "rail %u back at its voltage (%.1f mV off)", r, change);
  }
  h.remove_callback(watch);
  h.check(active == 0, "no stretch or throttle during the moves (%llu core cycles)",
          static_cast<unsigned long long>(active));
  h.check(droop_events_total(env) == events, "no droop event");
  return finish_agb(env);
}

// THE STRETCH RATE RISES AS THE OFFSET STEPS DOWN
// Rail 0 sees the same current pulse every 120 cycles. The guardband is made
// to step down every window whatever it counts, and the count of each window
// is kept against the offset it ran at.
int agb_stretch_rate(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  if (!agb_bring_up(env, kAgbEnables & ~kEnAgb, -2, 10)) return finish_agb(env);
  env.set_requests(std::vector<uint32_t>(kNumCores, 100));
  h.check(settle(env, 400000), "settled");
  env.checker->set_timing_check(true);

  uint64_t phase = 0;
  const int pulse = h.add_callback(Stage::kStimulus, [&](Harness&) {
    const uint64_t at = phase++ % 120;
    if (at == 0) env.plant->set_rail_extra_current(0, 80.0, 5.0);
    if (at == 30) env.plant->set_rail_extra_current(0, 0.0, 50.0);
  });
  write_agb(env, 2, 2, 0, 0xFFFF, 0xFFFF);
  env.write(LM_CTRL, kAgbEnables);
  env.commit();

  std::vector<std::pair<int32_t, uint32_t>> windows;
  int32_t running = 10;
  for (unsigned n = 0; n < 30; ++n) {
    next_interval(env);
    const RailGuard guard = read_guard(env, 0);
    if (n % 2 == 1) {
      windows.push_back({running, guard.count});
      h.note("window at offset %d counted %u stretch starts", running, guard.count);
    }
    running = guard.offset;
  }
  h.remove_callback(pulse);
  env.plant->set_rail_extra_current(0, 0.0, 50.0);

  uint32_t at_top = 0, at_bottom = 0;
  for (const auto& window : windows) {
    if (window.first == 10) at_top = std::max(at_top, window.second);
    if (window.first == -2) at_bottom = std::max(at_bottom, window.second);
  }
  h.check(running == -2, "offset reached the fused minimum");
  h.check(at_bottom > at_top + 4, "stretch starts per window rise from %u at offset 10 to %u at offset -2",
          at_top, at_bottom);
  return finish_agb(env);
}

// AN INCREASE ON A RAIL WITH EVERY SENSOR OFF COMPLETES
int sensors_off_increase(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.cfg.ctrl = kEnBlock | kEnDroop | kEnVfseq | kEnAlloc;
  if (!env.bring_up(env.cfg.ctrl)) return env.finish();
  env.set_requests(std::vector<uint32_t>(kNumCores, 60));
  h.check(env.wait_settled(300000), "settled at ratio 60");

  env.write(LM_IRQ_STATUS, LM_IRQ_ALL_MASK);
  env.write(LM_SNS_OFF(0), (1u << kCoresPerRail) - 1);
  env.commit();
  h.step(20);
  h.check(env.read(LM_RAIL_FLAGS(0)) & 1, "rail 0 blind");
  h.check(env.read(LM_IRQ_STATUS) & (1u << LM_IRQ_SNS_BLIND_SHIFT), "SNS_BLIND raised");

  std::vector<uint32_t> request(kNumCores, 60);
  for (unsigned c = 0; c < kCoresPerRail; ++c) request[c] = 140;
  env.set_requests(request);
  h.check(env.wait_settled(300000), "rail 0 with every sensor off reaches ratio 140");
  for (unsigned c = 0; c < kCoresPerRail; ++c) {
    h.check(env.checker->exposure(c) == env.expected_target(c), "core %u at %u", c, env.checker->exposure(c));
  }
  return env.finish();
}

// STAGGERED INCREASES SEEN AT THE PORTS
// Every core climbs from 40 to 140 with a spacing of 64 cycles and steps of
// at most 16, so each rail serves its cores in rounds, lowest index first.
int stagger(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.cfg.ctrl = kEnBlock | kEnDroop | kEnVfseq | kEnAlloc;
  if (!env.bring_up(env.cfg.ctrl)) return env.finish();
  env.set_requests(std::vector<uint32_t>(kNumCores, 40));
  h.check(env.wait_settled(300000), "settled at ratio 40");
  const uint32_t spacing = 64, step = 16;
  env.write(LM_VF_STAGGER, spacing | (step << 16));
  env.commit();

  std::vector<uint32_t> acked(kNumCores, 40), requested(kNumCores, 0);
  std::vector<bool> open(kNumCores, false);
  std::vector<int64_t> last(kNumRails, -1000000);
  std::vector<int> previous(kNumRails, -1);
  uint64_t increases = 0, spacing_errors = 0, step_errors = 0, order_errors = 0;
  const int watch = h.add_callback(Stage::kChecker, [&](Harness& hh) {
    const int64_t now = static_cast<int64_t>(hh.cycle());
    for (unsigned c = 0; c < kNumCores; ++c) {
      const unsigned r = rail_of_core(c);
      if (hh.out().lm_clk_req[c] && !open[c]) {
        open[c] = true;
        requested[c] = hh.out().lm_clk_ratio[c];
        if (requested[c] > acked[c]) {
          ++increases;
          if (now - last[r] < static_cast<int64_t>(spacing)) ++spacing_errors;
          if (requested[c] - acked[c] > step) ++step_errors;
          const int index = static_cast<int>(c % kCoresPerRail);
          if (previous[r] >= 0 && index != previous[r] + 1 && index != 0) ++order_errors;
          previous[r] = index;
          last[r] = now;
        }
      }
      if (hh.in().clk_lm_ack[c] && open[c]) {
        open[c] = false;
        acked[c] = requested[c];
      }
    }
  });
  env.set_requests(std::vector<uint32_t>(kNumCores, 140));
  h.check(env.wait_settled(400000), "settled at ratio 140");
  h.remove_callback(watch);
  h.note("%llu increase requests", static_cast<unsigned long long>(increases));
  h.check(increases == kNumCores * 7, "every core climbed in 7 requests (%llu in all)",
          static_cast<unsigned long long>(increases));
  h.check(spacing_errors == 0, "increases of a rail at least %u cycles apart (%llu closer)", spacing,
          static_cast<unsigned long long>(spacing_errors));
  h.check(step_errors == 0, "no increase above %u ratio codes (%llu larger)", step,
          static_cast<unsigned long long>(step_errors));
  h.check(order_errors == 0, "cores served lowest index first (%llu out of order)",
          static_cast<unsigned long long>(order_errors));
  return env.finish();
}

RegisterTest register_stagger("stagger", stagger);
RegisterTest register_agb_quiet_down("agb_quiet_down", agb_quiet_down);
RegisterTest register_agb_stretch_up("agb_stretch_up", agb_stretch_up);
RegisterTest register_agb_hold("agb_hold", agb_hold);
RegisterTest register_agb_commanded("agb_commanded", agb_commanded);
RegisterTest register_agb_stretch_rate("agb_stretch_rate", agb_stretch_rate);
RegisterTest register_sensors_off_increase("sensors_off_increase", sensors_off_increase);

}  // namespace
}  // namespace lm
