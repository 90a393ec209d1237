// Regulator alert tests at the top level: handoff, faults, reset and apply.
#include <algorithm>
#include <cstdio>

#include "lm_regs.h"
#include "top_alert_bench.h"
#include "top_env.h"
#include "top_loops.h"

namespace lm {
namespace {

uint64_t interval(const AlertBench& b) { return b.env.cfg.interval_cycles; }

void step_ticks(Harness& h, unsigned ticks) {
  for (unsigned n = 0; n < ticks; ++n) h.step_to_tick();
}

unsigned pick_rail(unsigned rail) { return std::min(rail, kNumRails - 1); }

// CLOCK GENERATOR THAT NEVER ACKNOWLEDGES DURING THE HANDOFF
// The handoff timeout is the lowest that the apply takes with this clock
// timeout, so a handoff that waited for the dead core would time out.
int alert_clk_noack(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  b.alert.step = 8;
  b.alert.handoff_timeout = 7;
  if (!b.start(kAlertEnables)) return b.finish();
  if (!b.settle_all(100)) return b.finish();
  b.enable_safe();

  const unsigned dead = 1 % kCoresPerRail;
  env.plant->set_clk_agent(dead, ClkAgent::kNeverAck);
  b.pulse(0, 20);
  const uint64_t throttled = b.wait_throttled(0, 64);
  h.check(throttled != 0, "rail 0 throttled");
  const TripWindow w = b.follow(0, (b.alert.hold + 40) * interval(b));
  b.h.check(w.tripped && w.cleared && w.hold_ended, "trip handed off and its hold ended");
  h.check(w.last_trip >= throttled + env.cfg.clk_timeout, "handoff waited for the clock timeout (%llu cycles)",
          static_cast<unsigned long long>(w.last_trip - throttled));
  const uint32_t ceiling = b.reloaded(0, 100);
  h.check(w.ceiling == ceiling, "ceiling %u (%u)", ceiling, w.ceiling);
  for (unsigned c = 0; c < kCoresPerRail; ++c) {
    if (c != dead) h.check(b.acked(c) <= ceiling, "core %u at %u, at most the ceiling %u", c, b.acked(c), ceiling);
  }
  step_ticks(h, b.alert.handoff_timeout + 4);

  h.check(env.read(safe_core_reg(dead)) & kSafeClkTimeout, "CLK_TIMEOUT of core %u", dead);
  const uint32_t rail_record = env.read(safe_rail_reg(0));
  h.check((rail_record & (kSafeHandoff | kSafeAlertStuck | kSafeFailsafe)) == 0,
          "no HANDOFF or ALERT_STUCK on rail 0 and rail 0 not in fail-safe (0x%08x)", rail_record);
  const std::vector<FaultEntry> log = b.drain_log();
  h.check(log.size() == 1 && b.count(log, kCodeClkTimeout, dead) == 1, "one log entry, CLK_TIMEOUT of core %u (%zu)",
          dead, log.size());
  h.check(b.trips(0) == 1, "one trip (%u)", b.trips(0));
  return b.finish();
}

// ALERT HELD ACROSS A RESET
// Rail 0 trips, the block is reset with the alert high, and the alert falls
// during the wait after reset, once the apply has made the rail active
// again. The handoff timer must not run before the rail follows normal
// targets, so the bring-up raises no handoff fault.
int alert_across_reset(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  b.alert.step = 8;
  b.alert.handoff_timeout = 7;
  if (!b.start(kAlertEnables | kEnSafeBit)) return b.finish();
  if (!b.settle_all(100)) return b.finish();
  b.force(0, true);
  h.check(b.wait_throttled(0, 64) != 0, "rail 0 tripped before the reset");
  h.step(interval(b));

  h.set_reset(true);
  h.step(16);
  h.set_reset(false);
  h.step(4);
  const AlertStatus after = b.status(0);
  h.check(after.alert && !after.filtered && !after.trip && !after.hold && after.ceiling == 0,
          "after reset: alert synchronized, nothing else (0x%08x)", env.read(alert_rail_reg(0)));
  h.check(b.trips(0) == 0, "trip count cleared by the reset");

  env.program(env.cfg);
  b.program_alert();
  env.commit();
  h.check(h.step_until([&] { return b.status(0).trip; }, 64), "rail 0 trips once active");
  b.force(0, false);
  h.check((env.read(LM_PKG_FLAGS) & kPkgFlagsBootDone) == 0, "alert released before the bring-up finished");

  // The status is read before the flag, so a trip seen clear is clear
  // before any boot_done that the following read shows.
  unsigned early = 0;
  bool boot = false;
  const uint64_t end = h.cycle() + 400000;
  while (!boot && h.cycle() < end) {
    const bool trip = b.status(0).trip;
    boot = (env.read(LM_PKG_FLAGS) & kPkgFlagsBootDone) != 0;
    if (!trip && !boot) ++early;
  }
  h.check(boot, "bring-up finished");
  h.check(early == 0, "trip held until the bring-up finished (%u reads clear before)", early);
  // The rail's cores come up at the lowest point of their table, so the
  // handoff may complete within a few cycles of the bring-up. The trip and
  // the hold are therefore only required to be over, not seen to end.
  h.note("after the bring-up: published ceiling %u, rail 0 at %u to %u", b.status(0).ceiling, b.acked(0),
         b.acked_max_now(0));
  const bool over = h.step_until([&] {
    const AlertStatus s = b.status(0);
    return !s.trip && !s.hold;
  }, (b.alert.hold + 40) * interval(b));
  h.check(over, "trip handed off after the bring-up and its hold ended");
  step_ticks(h, b.alert.handoff_timeout + 4);

  h.check((env.read(safe_rail_reg(0)) & kSafeHandoff) == 0, "no HANDOFF fault on rail 0 (0x%08x)",
          env.read(safe_rail_reg(0)));
  const std::vector<FaultEntry> log = b.drain_log();
  h.check(b.count(log, kCodeHandoff, 0) == 0, "no HANDOFF in the log");
  h.check(b.trips(0) == 1, "one trip since the reset (%u)", b.trips(0));
  return b.finish();
}

// ALERT IN THE FIRST CYCLE AFTER RESET
// Every rail is inactive until the first apply sets en_block, so an alert
// that comes and goes before it trips nothing and only the synchronized
// level shows. Once active, the rail trips on its next alert.
int alert_first_cycle(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  b.alert.filter = 3;
  env.start(env.cfg.boot_vcode, b.lo(0));
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.set_alert_delay(r, AlertDelay::kNever);
    h.alert_pulse(r, h.cycle(), r == 0 ? 200 : 3);
  }
  h.step(8);
  const AlertStatus during = b.status(0);
  h.check(during.alert && !during.filtered && !during.trip, "rail 0: synchronized alert only (0x%08x)",
          env.read(alert_rail_reg(0)));
  h.step(400);
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.check(env.read(alert_rail_reg(r)) == 0, "rail %u status clear", r);
    h.check(b.trips(r) == 0, "rail %u no trip", r);
  }
  h.check((env.read(LM_IRQ_STATUS) & kIrqAlertTrip) == 0, "no ALERT_TRIP interrupt");

  env.cfg.ctrl = kAlertEnables;
  env.program(env.cfg);
  b.program_alert();
  env.commit();
  b.watch();
  h.check(env.wait_protection_off(200000), "reset protection ended after bring-up");
  for (unsigned r = 0; r < kNumRails; ++r) h.check(b.trips(r) == 0, "rail %u no trip after bring-up", r);
  if (!b.settle_all(100)) return b.finish();

  b.pulse(0, 10);
  h.check(b.wait_throttled(0, 64) != 0, "rail 0 trips on an alert once active");
  const TripWindow w = b.follow(0, (b.alert.hold + 40) * interval(b));
  h.check(w.cleared && w.hold_ended, "handed off");
  h.check(b.trips(0) == 1, "one trip (%u)", b.trips(0));
  h.check(env.read(LM_IRQ_STATUS) & kIrqAlertTrip, "ALERT_TRIP interrupt");
  return b.finish();
}

// STUCK ALERT
int alert_stuck(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  const unsigned rail = pick_rail(1);
  b.alert.step = 8;
  b.alert.level = 2;
  b.alert.stuck_timeout = 4;
  env.cfg.failsafe_throttle = 5;
  if (!b.start(kAlertEnables)) return b.finish();
  if (!b.settle_all(100)) return b.finish();
  b.enable_safe();

  b.force(rail, true);
  h.check(b.wait_throttled(rail, 64) != 0, "rail %u tripped", rail);
  step_ticks(h, 3);
  h.check((env.read(safe_rail_reg(rail)) & kSafeAlertStuck) == 0, "no ALERT_STUCK after 3 ticks");
  step_ticks(h, 3);
  h.step(8);
  const uint32_t record = env.read(safe_rail_reg(rail));
  h.check((record & (kSafeAlertStuck | kSafeFailsafe)) == (kSafeAlertStuck | kSafeFailsafe),
          "ALERT_STUCK and fail-safe on rail %u after 6 ticks (0x%08x)", rail, record);
  std::vector<FaultEntry> log = b.drain_log();
  h.check(log.size() == 1 && b.count(log, kCodeAlertStuck, rail) == 1, "ALERT_STUCK of rail %u logged (%zu entries)",
          rail, log.size());

  h.step(3 * env.cfg.clk_timeout);
  const uint32_t failsafe_ratio = std::max(env.cfg.failsafe_ratio, b.lo(rail));
  for (unsigned c = first_core(rail); c < first_core(rail) + kCoresPerRail; ++c) {
    h.check(b.acked(c) <= failsafe_ratio, "core %u at %u, at most the fail-safe ratio", c, b.acked(c));
    h.check(h.out().lm_core_throttle[c] >= env.cfg.failsafe_throttle, "core %u at the fail-safe throttle", c);
  }

  // A clear with the alert still high raises it again
  env.write(safe_rail_reg(rail), kSafeAlertStuck);
  h.step(8);
  h.check(env.read(safe_rail_reg(rail)) & kSafeAlertStuck, "ALERT_STUCK raised again after a clear");
  log = b.drain_log();
  h.check(log.size() == 1 && b.count(log, kCodeAlertStuck, rail) == 1, "logged again");

  // Alert gone, fault still set: the trip stays
  b.force(rail, false);
  step_ticks(h, 3);
  h.check(b.status(rail).trip, "trip held while ALERT_STUCK is set");
  env.write(safe_rail_reg(rail), kSafeAlertStuck);
  const TripWindow w = b.follow(rail, (b.alert.hold + 40) * interval(b));
  h.check(w.cleared && w.hold_ended, "handed off after the clear");
  const uint32_t after = env.read(safe_rail_reg(rail));
  h.check((after & (kSafeAlertStuck | kSafeHandoff | kSafeFailsafe)) == 0, "rail %u record clear (0x%08x)", rail, after);
  h.check(b.drain_log().empty(), "nothing logged after the clear");
  h.check(b.trips(rail) == 1, "one trip (%u)", b.trips(rail));
  h.check(env.wait_settled(100 * interval(b)), "back at 100");
  return b.finish();
}

// HANDOFF THAT NEVER COMPLETES
// With the current loop off the rail ceiling never takes the reload, so the
// cores stay above the reloaded ceiling and the handoff cannot complete.
int alert_handoff_timeout(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  const unsigned rail = pick_rail(2);
  b.alert.step = 8;
  b.alert.handoff_timeout = 7;
  if (!b.start(kAlertEnables & ~kEnLimit)) return b.finish();
  if (!b.settle_all(100)) return b.finish();
  b.enable_safe();

  b.pulse(rail, 20);
  h.check(b.wait_throttled(rail, 64) != 0, "rail %u tripped", rail);
  h.step(40);
  step_ticks(h, 6);
  h.check((env.read(safe_rail_reg(rail)) & kSafeHandoff) == 0, "no HANDOFF 6 ticks after the alert fell");
  h.check(b.status(rail).trip, "trip held without its handoff");
  step_ticks(h, 4);
  h.step(8);
  const uint32_t record = env.read(safe_rail_reg(rail));
  h.check((record & (kSafeHandoff | kSafeFailsafe)) == (kSafeHandoff | kSafeFailsafe),
          "HANDOFF and fail-safe on rail %u after 10 ticks (0x%08x)", rail, record);
  std::vector<FaultEntry> log = b.drain_log();
  h.check(log.size() == 1 && b.count(log, kCodeHandoff, rail) == 1, "HANDOFF of rail %u logged (%zu entries)", rail,
          log.size());

  // Held at fail-safe with the trip set until the clear
  step_ticks(h, 6);
  const uint32_t failsafe_ratio = std::max(env.cfg.failsafe_ratio, b.lo(rail));
  for (unsigned c = first_core(rail); c < first_core(rail) + kCoresPerRail; ++c) {
    h.check(b.acked(c) <= failsafe_ratio, "core %u at %u, at most the fail-safe ratio", c, b.acked(c));
  }
  h.check(b.status(rail).trip, "trip held while HANDOFF is set");
  env.write(safe_rail_reg(rail), kSafeHandoff);
  const TripWindow w = b.follow(rail, (b.alert.hold + 40) * interval(b));
  h.check(w.cleared && w.hold_ended, "handed off after the clear");
  h.check(w.last_trip <= w.first_trip + 2 * interval(b), "trip cleared within two intervals of the clear");
  h.check((env.read(safe_rail_reg(rail)) & (kSafeHandoff | kSafeFailsafe)) == 0, "rail %u record clear", rail);
  h.check(b.drain_log().empty(), "HANDOFF not raised again");
  h.check(b.trips(rail) == 1, "one trip (%u)", b.trips(rail));
  h.check(env.wait_settled(100 * interval(b)), "back at 100");
  return b.finish();
}

// APPLY THAT DISABLES A TRIPPED RAIL
// The trip clears at the apply and the throttle leaves through the ramp
// while the alert stays high. Enabling the rail again trips it again. Then
// the same release with the droop response disabled.
int alert_disable_tripped(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  const unsigned rail = kNumRails - 1;
  if (!b.start(kAlertEnables)) return b.finish();
  if (!b.settle_all(100)) return b.finish();
  b.log_throttle();

  b.force(rail, true);
  h.check(b.wait_throttled(rail, 64) != 0, "rail %u tripped", rail);
  h.step(2 * interval(b));
  b.alert.enable &= ~(1u << rail);
  b.apply_alert();
  const AlertStatus off = b.status(rail);
  h.check(off.alert && !off.filtered && !off.trip && !off.hold, "rail %u inactive: alert shown, trip and hold clear",
          rail);
  h.step(6 * env.cfg.ramp_dwell);
  b.check_ramp(b.ramp_after(first_core(rail), b.alert.level, h.cycle()), b.alert.level, "release at the apply");
  step_ticks(h, 4);
  h.check(b.trips(rail) == 1, "no trip while disabled (%u)", b.trips(rail));
  for (unsigned c = first_core(rail); c < first_core(rail) + kCoresPerRail; ++c) {
    h.check(h.out().lm_core_throttle[c] < b.alert.level, "core %u not at the alert level", c);
  }

  b.alert.enable |= 1u << rail;
  b.apply_alert();
  h.check(h.step_until([&] { return b.status(rail).trip; }, 64), "enabled again with the alert high: trip");
  h.check(b.trips(rail) == 2, "second trip counted (%u)", b.trips(rail));
  b.force(rail, false);
  const TripWindow w = b.follow(rail, (b.alert.hold + 40) * interval(b));
  h.check(w.cleared && w.hold_ended, "handed off");

  // Droop response off: the ramp follows the alert level alone
  env.cfg.ctrl &= ~kEnDroop;
  env.write(LM_CTRL, env.cfg.ctrl);
  env.commit();
  b.pulse(0, 20);
  h.check(b.wait_throttled(0, 64) != 0, "rail 0 tripped with the droop response off");
  const TripWindow quiet = b.follow(0, (b.alert.hold + 40) * interval(b));
  h.check(quiet.cleared && quiet.hold_ended, "handed off with the droop response off");
  b.check_ramp(b.ramp_after(0, b.alert.level, h.cycle()), b.alert.level, "release with the droop response off");
  return b.finish();
}

// ILLEGAL CONFIGURATIONS
// Each check alone against its legal boundary, and the handoff check against
// a clock timeout applied with it. A rejected apply leaves every active copy
// as it was, the marker in DROOP_CTRL included.
int alert_apply_checks(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  env.cfg.clk_timeout = 8 * env.cfg.interval_cycles;
  env.start(env.cfg.boot_vcode, b.lo(0));

  const uint32_t enable_reset = (1u << kNumRails) - 1;
  h.check(env.read(kAlertEnableReg) == enable_reset, "ALERT_ENABLE reset 0x%08x", env.read(kAlertEnableReg));
  h.check(env.read(kAlertResponseReg) == 0x00040401, "ALERT_RESPONSE reset 0x%08x", env.read(kAlertResponseReg));
  h.check(env.read(kAlertHoldReg) == 8, "ALERT_HOLD reset 0x%08x", env.read(kAlertHoldReg));
  h.check(env.read(kAlertTimeoutReg) == 0x001003E8, "ALERT_TIMEOUT reset 0x%08x", env.read(kAlertTimeoutReg));
  h.check(env.read(LM_ACTIVE(kAlertResponseReg)) == 0x00040401, "active ALERT_RESPONSE reset");
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.check(env.read(alert_rail_reg(r)) == 0 && env.read(alert_trips_reg(r)) == 0, "rail %u alert status reset", r);
  }
  env.program(env.cfg);
  env.commit();

  struct Case {
    uint32_t filter, hold, stuck, handoff, clk_timeout, check;
  };
  const uint32_t clk = env.cfg.clk_timeout;
  const std::vector<Case> cases = {
      {1, 8, 1000, 16, clk, 0},
      {0, 8, 1000, 16, clk, kCheckAlertFilter},
      {9, 8, 1000, 16, clk, kCheckAlertFilter},
      {15, 8, 1000, 16, clk, kCheckAlertFilter},
      {8, 8, 1000, 16, clk, 0},
      {2, 3, 1000, 16, clk, kCheckAlertHold},
      {2, 0, 1000, 16, clk, kCheckAlertHold},
      {2, 4, 1000, 16, clk, 0},
      {2, 255, 1000, 16, clk, 0},
      {2, 8, 0, 16, clk, kCheckAlertStuck},
      {2, 8, 1, 16, clk, 0},
      {2, 8, 0xFFFF, 16, clk, 0},
      {2, 8, 1000, 10, clk, kCheckAlertHandoff},
      {2, 8, 1000, 2, clk, kCheckAlertHandoff},
      {2, 8, 1000, 0, clk, kCheckAlertHandoff},
      {2, 8, 1000, 11, clk, 0},
      {2, 8, 1000, 11, clk + 1, kCheckAlertHandoff},
      {2, 8, 1000, 0xFFFF, clk + 1, 0},
  };
  for (size_t i = 0; i < cases.size(); ++i) {
    const Case& k = cases[i];
    h.step_to_tick();
    AlertSettings s = b.alert;
    s.filter = k.filter;
    s.hold = k.hold;
    s.stuck_timeout = k.stuck;
    s.handoff_timeout = k.handoff;
    s.level = 1 + i % 7;
    s.step = 3 * i;
    const uint32_t before[] = {env.read(LM_ACTIVE(kAlertEnableReg)), env.read(LM_ACTIVE(kAlertResponseReg)),
                               env.read(LM_ACTIVE(kAlertHoldReg)), env.read(LM_ACTIVE(kAlertTimeoutReg)),
                               env.read(LM_ACTIVE(LM_DROOP_CTRL)), env.read(LM_ACTIVE(LM_VF_TIMEOUT))};
    const uint32_t marker = ((100 + static_cast<uint32_t>(i)) << 16) | (env.read(LM_DROOP_CTRL) & 0xFFFF);
    const uint32_t vf_timeout = env.cfg.vr_timeout | (k.clk_timeout << 16);
    env.write(kAlertEnableReg, enable_reset & ~(1u << (i % kNumRails)));
    env.write(kAlertResponseReg, s.response());
    env.write(kAlertHoldReg, s.hold);
    env.write(kAlertTimeoutReg, s.timeout());
    env.write(LM_DROOP_CTRL, marker);
    env.write(LM_VF_TIMEOUT, vf_timeout);
    const uint32_t status = env.commit(k.check == 0);
    const uint32_t check = status & LM_APPLY_STATUS_CHECK_MASK;
    const uint32_t after[] = {env.read(LM_ACTIVE(kAlertEnableReg)), env.read(LM_ACTIVE(kAlertResponseReg)),
                              env.read(LM_ACTIVE(kAlertHoldReg)), env.read(LM_ACTIVE(kAlertTimeoutReg)),
                              env.read(LM_ACTIVE(LM_DROOP_CTRL)), env.read(LM_ACTIVE(LM_VF_TIMEOUT))};
    const uint32_t written[] = {enable_reset & ~(1u << (i % kNumRails)), s.response() & kAlertResponseMask, s.hold,
                                s.timeout(), marker, vf_timeout};
    bool same = true, taken = true;
    for (unsigned w = 0; w < 6; ++w) {
      same = same && after[w] == before[w];
      taken = taken && after[w] == written[w];
    }
    if (k.check == 0) {
      h.check(check == 0 && taken,
              "case %zu: filter %u hold %u stuck %u handoff %u clk_timeout %u accepted (status 0x%08x)", i, k.filter,
              k.hold, k.stuck, k.handoff, k.clk_timeout, status);
    } else {
      h.check(check == k.check && same,
              "case %zu: filter %u hold %u stuck %u handoff %u clk_timeout %u rejected whole by check %u "
              "(status 0x%08x, active copies %s)",
              i, k.filter, k.hold, k.stuck, k.handoff, k.clk_timeout, k.check, status, same ? "kept" : "changed");
    }
  }
  return b.finish();
}

RegisterTest register_clk_noack("alert_clk_noack", alert_clk_noack);
RegisterTest register_across_reset("alert_across_reset", alert_across_reset);
RegisterTest register_first_cycle("alert_first_cycle", alert_first_cycle);
RegisterTest register_stuck("alert_stuck", alert_stuck);
RegisterTest register_handoff_timeout("alert_handoff_timeout", alert_handoff_timeout);
RegisterTest register_disable_tripped("alert_disable_tripped", alert_disable_tripped);
RegisterTest register_apply_checks("alert_apply_checks", alert_apply_checks);

}  // namespace
}  // namespace lm
