// Regulator alert tests at the top level: trip, current loop and allocation.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>

#include "lm_regs.h"
#include "top_alert_bench.h"
#include "top_env.h"
#include "top_loops.h"

namespace lm {
namespace {

uint64_t interval(const AlertBench& b) { return b.env.cfg.interval_cycles; }

// Highest ratio of an increase request open on the rail, or 0.
uint32_t increase_in_flight(AlertBench& b, unsigned rail) {
  uint32_t to = 0;
  for (unsigned c = first_core(rail); c < first_core(rail) + kCoresPerRail; ++c) {
    if (b.h.out().lm_clk_req[c] && b.h.out().lm_clk_ratio[c] > b.acked(c)) to = std::max(to, b.h.out().lm_clk_ratio[c]);
  }
  return to;
}

bool one_of(uint32_t value, const std::vector<uint32_t>& values) {
  return std::find(values.begin(), values.end(), value) != values.end();
}

// Status reads trail the flops by a few cycles, so the window starts two
// cycles after the first read that shows the trip and ends four before the
// last read that shows the hold.
void check_no_rises(AlertBench& b, unsigned rail, const TripWindow& w, const char* what) {
  const std::vector<Rise> rises = b.rises_between(rail, w.first_trip + 2, w.last_hold - 4);
  for (size_t k = 0; k < std::min<size_t>(rises.size(), 4); ++k) {
    b.h.note("%s: increase of core %u from %u to %u at cycle %llu", what, rises[k].core, rises[k].from, rises[k].to,
             static_cast<unsigned long long>(rises[k].cycle));
  }
  b.h.check(rises.empty(), "%s: no increase on rail %u from cycle %llu to %llu (%zu seen)", what, rail,
            static_cast<unsigned long long>(w.first_trip), static_cast<unsigned long long>(w.last_hold),
            rises.size());
}

bool check_window(AlertBench& b, const TripWindow& w, const char* what) {
  b.h.check(w.tripped, "%s: trip seen in the status", what);
  b.h.check(w.cleared, "%s: trip cleared", what);
  return b.h.check(w.hold_ended, "%s: hold ended", what);
}

// Published records of the rail read just after a tick
struct Published {
  uint32_t limit_ceiling = 0;
  AlertStatus alert;
};

Published read_after_tick(AlertBench& b, unsigned rail, uint64_t tick) {
  b.h.step_until([&] { return b.h.cycle() >= tick + 3; }, 4 * interval(b));
  Published p;
  p.limit_ceiling = b.rail_ceiling(rail);
  p.alert = b.status(rail);
  return p;
}

// TRIP WHILE THE CURRENT LOOP RAISES THE TARGETS
// Rail 0's current loop is held at the bottom by a limit it cannot meet and
// then released. Its ceiling climbs one margin above the applied ratio in
// each pass and the sequencer raises the cores behind it, so the targets run
// ahead of the acknowledged ratios when the alert comes.
int alert_rising_targets(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  b.alert.filter = 2;
  b.alert.step = 8;
  env.cfg.request = rail_requests(0, 160, 80);
  env.cfg.curr_limit[0] = 32;
  if (!b.start(kAlertEnables)) return b.finish();

  const bool bottom = h.step_until(
      [&] {
        if (b.rail_ceiling(0) > b.lo(0)) return false;
        for (unsigned c = 0; c < kCoresPerRail; ++c) {
          if (b.acked(c) != b.lo(0) || h.out().lm_clk_req[c]) return false;
        }
        return true;
      },
      100 * interval(b));
  if (!h.check(bottom, "rail 0 held at its lowest ratio by the current limit")) return b.finish();

  env.cfg.curr_limit[0] = 0xFFFF;
  env.write(LM_LIM_CURR_LIMIT(0), 0xFFFF);
  env.commit();
  // The rail's voltage rises for the new targets first. The alert comes at
  // the first request of the second step, which no core has taken yet.
  uint32_t in_flight = 0;
  const bool climbing = h.step_until(
      [&] {
        in_flight = increase_in_flight(b, 0);
        return in_flight > b.acked_max_now(0) && b.acked_max_now(0) > b.lo(0);
      },
      80 * interval(b));
  if (!h.check(climbing, "rail 0 climbing behind its released ceiling")) return b.finish();

  env.write(LM_IRQ_STATUS, 0xFFFFFFFFu);
  b.pulse(0, 24);
  const uint64_t throttled = b.wait_throttled(0, 64);
  h.check(throttled != 0, "every core of rail 0 at the alert level");
  const uint32_t acked_at_trip = b.acked_max(0, throttled - 2);
  const std::vector<uint32_t> candidates = b.reload_candidates(0, throttled - 10, throttled - 1);
  h.note("alert with an increase to %u in flight, rail 0 acknowledged at most %u", in_flight, acked_at_trip);

  const TripWindow w = b.follow(0, (b.alert.hold + 40) * interval(b));
  if (!check_window(b, w, "trip during the climb")) return b.finish();
  const uint32_t ceiling = w.ceiling;
  h.note("published ceiling %u", ceiling);
  h.check(one_of(ceiling, candidates),
          "published ceiling %u is the highest ratio acknowledged at the trip less the step", ceiling);
  h.check(acked_at_trip < in_flight, "the increase to %u not yet acknowledged at the trip (%u)", in_flight,
          acked_at_trip);
  h.check(ceiling + b.alert.step < in_flight, "ceiling %u not taken from the target %u in flight", ceiling, in_flight);
  check_no_rises(b, 0, w, "trip during the climb");
  h.check(w.acked_in_hold <= ceiling, "rail 0 at most at the ceiling %u in the hold (%u)", ceiling, w.acked_in_hold);

  // The loop takes the rail up again after the hold, and nothing trips
  const bool back = h.step_until(
      [&] {
        for (unsigned c = 0; c < kCoresPerRail; ++c) {
          if (b.acked(c) != 160) return false;
        }
        return true;
      },
      60 * interval(b));
  h.check(back, "rail 0 back at its request after the hold");
  h.check(b.trips(0) == 1, "one trip on rail 0 (%u)", b.trips(0));
  for (unsigned r = 1; r < kNumRails; ++r) h.check(b.trips(r) == 0, "no trip on rail %u", r);
  h.check(env.read(LM_IRQ_STATUS) & kIrqAlertTrip, "ALERT_TRIP interrupt");
  return b.finish();
}

// BINDING PACKAGE BUDGET WITH ONE DOMINANT CORE
// The budget binds with rail 0's first core at twice the weight of the
// others, and the other rails pinned by their floors. A load step on rail 0
// drives the rail's current over the alert threshold, which the bench
// derives from the plant's current with a release hysteresis. The current
// limit sits between the old current and the threshold.
int alert_dominant_core(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  b.alert.filter = 2;
  b.alert.step = 32;
  const uint32_t pinned = std::max(60u, b.lo(1));
  const uint32_t share = 64;
  for (unsigned c = 0; c < kNumCores; ++c) {
    const bool rail0 = rail_of_core(c) == 0;
    env.cfg.request[c] = rail0 ? 255 : pinned;
    env.cfg.floor[c] = rail0 ? b.lo(0) : pinned;
    env.cfg.weight[c] = c == 0 ? 32 : 16;
  }
  env.cfg.pkg_max = (kNumCores - kCoresPerRail) * pinned + (kCoresPerRail + 1) * share;
  if (!b.start(kAlertEnables)) return b.finish();

  // Steady compute load, brought in core by core
  Workload compute;
  if (!env.load_workload("compute", compute)) return b.finish();
  for (unsigned c = 0; c < kNumCores; ++c) {
    env.plant->set_core_workload(c, &compute);
    h.step(32);
  }

  // Settled on the budget: targets steady and taken
  std::vector<uint32_t> targets(kCoresPerRail, 0);
  unsigned steady = 0;
  for (unsigned n = 0; n < 120 && steady < 3; ++n) {
    next_interval(h);
    bool same = true;
    for (unsigned c = 0; c < kCoresPerRail; ++c) {
      const uint32_t t = b.target(c);
      same = same && t == targets[c] && b.acked(c) == t && !h.out().lm_clk_req[c];
      targets[c] = t;
    }
    steady = same ? steady + 1 : 0;
  }
  if (!h.check(steady >= 3, "rail 0 settled on the package budget")) return b.finish();
  h.note("rail 0 targets on the budget: core 0 at %u, core 1 at %u", targets[0], targets[1]);
  h.check(targets[0] > targets[1] && targets[0] > b.lo(0) + b.alert.step,
          "core 0 dominant at %u over %u", targets[0], targets[1]);

  // Current of the steady rail, from the plant and its telemetry
  IntervalProbe probe(h, *env.plant);
  double amps = 0, tel = 0;
  for (unsigned n = 0; n < 4; ++n) {
    next_interval(h);
    amps += probe.rail_amps(0) / 4;
    tel += h.in().vr_lm_tel_curr[0] / 4.0;
  }
  const double threshold = 1.05 * amps;
  const double release = threshold - 0.01 * amps;
  const double step_amps = 0.10 * amps;
  env.cfg.curr_limit[0] = static_cast<uint32_t>(std::lround(1.02 * tel));
  env.write(LM_LIM_CURR_LIMIT(0), env.cfg.curr_limit[0]);
  env.commit();
  for (unsigned n = 0; n < 6; ++n) next_interval(h);
  h.note("rail 0 at %.2f A, alert above %.2f A and below %.2f A, current limit %u", amps, threshold, release,
         env.cfg.curr_limit[0]);

  // Comparator on the mean of the last 128 cycles
  double extra = 0;
  std::deque<double> recent;
  double sum = 0;
  bool high = false;
  const int comparator = h.add_callback(Stage::kStimulus, [&](Harness&) {
    double now = extra;
    for (unsigned c = 0; c < kCoresPerRail; ++c) now += env.plant->core_amps(c);
    recent.push_back(now);
    sum += now;
    if (recent.size() > 128) {
      sum -= recent.front();
      recent.pop_front();
    }
    const double mean = sum / recent.size();
    high = high ? mean > release : mean > threshold;
    b.force(0, high);
  });

  std::vector<uint32_t> at_trip(kCoresPerRail);
  extra = step_amps;
  env.plant->set_rail_extra_current(0, step_amps);
  const uint64_t step_cycle = h.cycle();
  const uint64_t throttled = b.wait_throttled(0, 4 * interval(b));
  if (!h.check(throttled != 0, "the load step trips rail 0")) return b.finish();
  for (unsigned c = 0; c < kCoresPerRail; ++c) at_trip[c] = b.acked(c);
  h.note("rail 0 throttled %llu cycles after the load step", static_cast<unsigned long long>(throttled - step_cycle));

  const TripWindow w = b.follow(0, (b.alert.hold + 40) * interval(b));
  if (!check_window(b, w, "trip on the budget")) return b.finish();
  check_no_rises(b, 0, w, "trip on the budget");
  const uint32_t ceiling = b.reloaded(0, *std::max_element(at_trip.begin(), at_trip.end()));
  h.check(w.ceiling == ceiling, "published ceiling %u, expected %u", w.ceiling, ceiling);
  uint32_t sum_trip = 0, sum_hold = 0;
  for (unsigned c = 0; c < kCoresPerRail; ++c) {
    sum_trip += at_trip[c];
    sum_hold += b.acked(c);
    h.check(b.acked(c) <= std::min(at_trip[c], ceiling), "core %u at %u after the hold, at most min(%u, %u)", c,
            b.acked(c), at_trip[c], ceiling);
  }
  h.note("rail 0 sum %u at the trip and %u at the end of the hold, ceiling %u", sum_trip, sum_hold, w.ceiling);
  h.check(sum_hold + b.alert.step <= sum_trip, "rail 0 sum down by at least the step: %u from %u", sum_hold,
          sum_trip);

  // The step stays, and the rail does not trip again
  for (unsigned n = 0; n < 40; ++n) next_interval(h);
  h.note("rail 0 at %.2f A at the end, %u trips", probe.rail_amps(0) + extra, b.trips(0));
  h.check(b.trips(0) == 1, "one trip on rail 0 with the load step held (%u)", b.trips(0));
  h.check(!high, "rail 0 below the alert release at the end");
  h.remove_callback(comparator);
  b.force(0, false);
  return b.finish();
}

// RELOAD, BAND AND FREEZE AT THE STEP EXTREMES
// Rail 0's current loop is out of control far below its limit, so it waits
// one margin above the applied ratio. The trip reloads it, the freeze holds
// it there through trip and hold, and afterwards it climbs at its rise
// bound. The proportional gain is 0 so that the bound is exact.
int alert_loop_status(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  b.alert.hold = 6;
  env.cfg.curr_kp = 0;
  env.cfg.request = rail_requests(0, 120, 80);
  if (!b.start(kAlertEnables)) return b.finish();
  if (!b.settle(env.cfg.request)) return b.finish();

  double tel = 0;
  for (unsigned n = 0; n < 4; ++n) {
    next_interval(h);
    tel += h.in().vr_lm_tel_curr[0] / 4.0;
  }
  const uint32_t limit = std::max<uint32_t>(64, static_cast<uint32_t>(std::lround(4 * tel)));
  const double bound = static_cast<double>(env.cfg.curr_ki) * (limit / 8) / 65536.0;
  h.note("rail 0 telemetry %.0f, current limit %u, rise bound %.2f codes per pass", tel, limit, bound);

  struct Case {
    uint32_t step;
    uint32_t margin;
  };
  const Case cases[] = {{0, 16}, {255, 16}, {8, 0}};
  for (const Case& k : cases) {
    char what[64];
    std::snprintf(what, sizeof(what), "step %u margin %u", k.step, k.margin);
    // Back at 120 with the loop quick, then the case's margin and limit
    env.write(LM_LIM_PKG, 16 | (env.cfg.pkg_max << 16));
    env.write(LM_LIM_CURR_LIMIT(0), 0xFFFF);
    b.alert.step = k.step;
    b.apply_alert();
    h.check(env.wait_settled(100 * interval(b)), "%s: rail 0 at 120", what);
    env.cfg.aw_margin = k.margin;
    env.write(LM_LIM_PKG, (k.margin & 0xFFFF) | (env.cfg.pkg_max << 16));
    env.write(LM_LIM_CURR_LIMIT(0), limit);
    env.commit();
    for (unsigned n = 0; n < 4; ++n) next_interval(h);
    const uint32_t before = b.rail_ceiling(0);
    h.check(before == std::min(120 + k.margin, 255u), "%s: ceiling %u one margin above the applied 120", what,
            before);

    b.pulse(0, 12);
    const uint64_t throttled = b.wait_throttled(0, 64);
    h.check(throttled != 0, "%s: rail 0 throttled", what);
    const uint32_t reload = b.reloaded(0, 120);

    // Every published ceiling from the first after the reload to the end of
    // the freeze, one tick at a time
    std::vector<Published> seen;
    const uint64_t end = h.cycle() + (b.alert.hold + 30) * interval(b);
    bool frozen = true, was_frozen = true;
    while (h.cycle() < end && (frozen || was_frozen)) {
      h.step_to_tick();
      seen.push_back(read_after_tick(b, 0, h.last_tick_cycle()));
      was_frozen = frozen;
      frozen = seen.back().alert.trip || seen.back().alert.hold;
    }
    std::string trace;
    for (const Published& p : seen) trace += " " + std::to_string(p.limit_ceiling);
    h.note("%s: ceiling %u before the trip, then%s", what, before, trace.c_str());
    h.check(seen.size() >= b.alert.hold + 2, "%s: %zu intervals of trip and hold", what, seen.size());
    if (seen.size() < 3) continue;
    const uint32_t reloaded = std::min(reload, before);
    h.check(seen[1].limit_ceiling == reloaded, "%s: ceiling reloaded to %u (%u)", what, reloaded,
            seen[1].limit_ceiling);
    h.check(seen[1].alert.ceiling == reload, "%s: ALERT_RAIL ceiling %u (%u)", what, reload, seen[1].alert.ceiling);
    for (size_t k2 = 2; k2 + 1 < seen.size(); ++k2) {
      h.check(seen[k2].limit_ceiling == reloaded, "%s: ceiling %u held in interval %zu of the freeze (%u)", what,
              reloaded, k2, seen[k2].limit_ceiling);
    }

    // After the freeze, at most the rise bound per pass
    uint32_t last = seen.back().limit_ceiling;
    bool rose = false;
    for (unsigned n = 0; n < 10; ++n) {
      h.step_to_tick();
      const uint32_t now = read_after_tick(b, 0, h.last_tick_cycle()).limit_ceiling;
      h.check(now <= last + static_cast<uint32_t>(bound) + 1, "%s: ceiling from %u to %u, at most the rise bound",
              what, last, now);
      rose = rose || now > last;
      last = now;
    }
    h.note("%s: ceiling %u ten intervals after the freeze", what, last);
    if (k.margin > 0 && reloaded < before) h.check(rose, "%s: ceiling climbs after the hold", what);
    h.check(b.trips(0) == 1, "%s: one trip (%u)", what, b.trips(0));
    env.write(alert_trips_reg(0), 0);
  }
  return b.finish();
}

// ALERT IN THE TICK CYCLE
// The filtered alert rises once in the cycle before a tick and once in the
// tick cycle itself, with no extra synchronizer cycle. The first trip
// belongs to the interval that the tick ends, the second to the next one, so
// its reload reaches the current loop one tick later.
int alert_tick_cycle(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  b.alert.filter = 2;
  b.alert.step = 8;
  b.alert.hold = 4;
  env.cfg.request = rail_requests(0, 120, 80);
  if (!b.start(kAlertEnables)) return b.finish();
  if (!b.settle(env.cfg.request)) return b.finish();
  h.set_alert_delay(0, AlertDelay::kNever);
  for (unsigned n = 0; n < 4; ++n) next_interval(h);
  const uint32_t before = b.rail_ceiling(0);
  const uint32_t reload = b.reloaded(0, 120);
  h.check(reload < before, "reload %u below the ceiling %u", reload, before);

  // The synchronized level is high from two cycles after the port, and the
  // filter passes it after N cycles of it.
  const uint64_t lag = b.alert.filter + 1;
  for (unsigned offset = 1; offset <= 2; ++offset) {
    const bool in_tick = offset == 2;
    const char* what = in_tick ? "filtered alert rising in the tick cycle" : "filtered alert rising before the tick";
    h.step_to_tick();
    const uint64_t tick = h.last_tick_cycle() + interval(b);
    h.step_until([&] { return h.cycle() + lag + 8 >= tick; }, interval(b));
    h.alert_pulse(0, tick - lag - (in_tick ? 0 : 1), 12);

    const Published at_tick = read_after_tick(b, 0, tick);
    const Published next = read_after_tick(b, 0, tick + interval(b));
    const Published later = read_after_tick(b, 0, tick + 2 * interval(b));
    h.note("%s: ceilings %u, %u, %u after the ticks", what, at_tick.limit_ceiling, next.limit_ceiling,
           later.limit_ceiling);
    h.check(at_tick.limit_ceiling == before, "%s: ceiling %u at the tick (%u)", what, before, at_tick.limit_ceiling);
    if (in_tick) {
      h.check(next.limit_ceiling == before, "%s: ceiling %u one tick later (%u)", what, before, next.limit_ceiling);
      h.check(later.limit_ceiling == reload, "%s: reloaded to %u two ticks later (%u)", what, reload,
              later.limit_ceiling);
    } else {
      h.check(next.limit_ceiling == reload, "%s: reloaded to %u one tick later (%u)", what, reload,
              next.limit_ceiling);
    }
    const TripWindow w = b.follow(0, (b.alert.hold + 30) * interval(b));
    check_window(b, w, what);
    h.check(b.trips(0) == offset, "%s: %u trips (%u)", what, offset, b.trips(0));
    h.check(h.step_until([&] { return b.rail_ceiling(0) == before; }, 40 * interval(b)),
            "%s: ceiling back at %u", what, before);
    h.check(env.wait_settled(100 * interval(b)), "%s: rail 0 back at 120", what);
  }
  return b.finish();
}

// GLITCHES SHORTER THAN THE FILTER
// At three filter settings: pulses of N - 1 cycles with no extra
// synchronizer cycle and of N - 2 with the random one trip nothing, and a
// pulse of exactly N trips the rail.
int alert_glitch(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  b.alert.hold = 4;
  if (!b.start(kAlertEnables)) return b.finish();
  if (!b.settle_all(100)) return b.finish();

  for (uint32_t filter : {2u, 5u, 8u}) {
    b.alert.filter = filter;
    b.apply_alert();
    for (unsigned r = 0; r < kNumRails; ++r) {
      h.set_alert_delay(r, AlertDelay::kNever);
      b.pulse(r, filter - 1);
    }
    for (unsigned r = 0; r < kNumRails; ++r) {
      h.check(b.wait_throttled(r, 40) == 0, "filter %u: pulse of %u cycles does not throttle rail %u", filter,
              filter - 1, r);
    }
    if (filter > 2) {
      for (unsigned n = 0; n < 8; ++n) {
        for (unsigned r = 0; r < kNumRails; ++r) {
          h.set_alert_delay(r, AlertDelay::kRandom);
          b.pulse(r, filter - 2);
        }
        h.step(filter + 16);
      }
    }
    for (unsigned r = 0; r < kNumRails; ++r) {
      const AlertStatus s = b.status(r);
      h.check(!s.trip && !s.filtered, "filter %u: rail %u not tripped by the glitches", filter, r);
      h.check(b.trips(r) == 0, "filter %u: no trip counted on rail %u (%u)", filter, r, b.trips(r));
    }

    h.set_alert_delay(0, AlertDelay::kNever);
    const uint64_t start = h.cycle();
    b.pulse(0, filter);
    const uint64_t throttled = b.wait_throttled(0, 40);
    h.check(throttled != 0 && throttled - start <= filter + 3,
            "filter %u: pulse of %u cycles throttles rail 0 within %u cycles (%llu)", filter, filter, filter + 3,
            static_cast<unsigned long long>(throttled - start));
    const TripWindow w = b.follow(0, (b.alert.hold + 30) * interval(b));
    check_window(b, w, "pulse of the filter length");
    h.check(b.trips(0) == 1, "filter %u: one trip of rail 0 (%u)", filter, b.trips(0));
    env.write(alert_trips_reg(0), 0);
    h.check(env.wait_settled(100 * interval(b)), "filter %u: back at 100", filter);
  }
  return b.finish();
}

// EVERY RAIL AT ONCE
int alert_every_rail(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  b.alert.step = 8;
  b.alert.level = 5;
  if (!b.start(kAlertEnables)) return b.finish();
  if (!b.settle_all(120)) return b.finish();
  env.write(LM_IRQ_STATUS, 0xFFFFFFFFu);
  b.log_throttle();

  for (unsigned r = 0; r < kNumRails; ++r) b.pulse(r, 30);
  std::vector<bool> throttled(kNumRails, false), cleared(kNumRails, false), hold_seen(kNumRails, false);
  std::vector<uint64_t> cleared_at(kNumRails, 0);
  std::vector<uint32_t> ceiling(kNumRails, 0);
  h.step_until(
      [&] {
        bool all = true;
        for (unsigned r = 0; r < kNumRails; ++r) {
          bool every = true;
          for (unsigned c = first_core(r); c < first_core(r) + kCoresPerRail; ++c) {
            every = every && h.out().lm_core_throttle[c] >= b.alert.level;
          }
          throttled[r] = throttled[r] || every;
          all = all && throttled[r];
        }
        return all;
      },
      64);
  for (unsigned r = 0; r < kNumRails; ++r) h.check(throttled[r], "every core of rail %u at the alert level", r);

  const uint64_t end = h.cycle() + (b.alert.hold + 40) * interval(b);
  bool done = false;
  while (!done && h.cycle() < end) {
    done = true;
    for (unsigned r = 0; r < kNumRails; ++r) {
      const AlertStatus s = b.status(r);
      if (!s.trip && !cleared[r]) {
        cleared[r] = true;
        cleared_at[r] = h.cycle();
      }
      if (s.hold) {
        hold_seen[r] = true;
        ceiling[r] = s.ceiling;
      }
      done = done && cleared[r] && hold_seen[r] && !s.hold;
    }
  }
  h.step(5 * env.cfg.ramp_dwell);
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.check(cleared[r] && hold_seen[r], "rail %u handed off and held", r);
    h.check(ceiling[r] == b.reloaded(r, 120), "rail %u ceiling %u (%u)", r, b.reloaded(r, 120), ceiling[r]);
    h.check(b.trips(r) == 1, "one trip on rail %u (%u)", r, b.trips(r));
    char what[48];
    std::snprintf(what, sizeof(what), "release of core %u", first_core(r));
    b.check_ramp(b.ramp_after(first_core(r), b.alert.level, h.cycle()), b.alert.level, what);
  }
  h.check(env.read(LM_IRQ_STATUS) & kIrqAlertTrip, "ALERT_TRIP interrupt");
  h.check(env.wait_settled(100 * interval(b)), "every rail back at 120");
  return b.finish();
}

// ALERT DURING A DROOP
// An alert alone counts no droop event. Then a current pulse drops rail 0
// and the alert comes inside the droop.
int alert_during_droop(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  if (!b.start(kAlertEnables)) return b.finish();
  if (!b.settle_all(100)) return b.finish();
  h.step(20000);

  const std::vector<uint32_t> l1 = env.droop_events(0), l2 = env.droop_events(1);
  b.pulse(1, 20);
  const TripWindow alone = b.follow(1, (b.alert.hold + 30) * interval(b));
  check_window(b, alone, "alert alone");
  h.check(env.droop_events(0) == l1 && env.droop_events(1) == l2, "the alert counts no droop event");

  const uint32_t events = env.droop_events(0)[0] + env.droop_events(1)[0];
  env.plant->set_rail_extra_current(0, 110.0, 5.0);
  h.step(10);
  b.pulse(0, 20);
  h.step(30);
  env.plant->set_rail_extra_current(0, 0.0, 50.0);
  const TripWindow w = b.follow(0, (b.alert.hold + 30) * interval(b));
  check_window(b, w, "alert during a droop");
  const uint32_t after = env.droop_events(0)[0] + env.droop_events(1)[0];
  h.note("droop events of rail 0: %u before the pulse, %u after", events, after);
  h.check(after > events, "the current pulse drooped rail 0");
  h.step(10 * interval(b));
  h.check(b.trips(0) == 1 && b.trips(1) == 1, "one trip on each of rails 0 and 1 (%u, %u)", b.trips(0), b.trips(1));
  h.check(env.wait_settled(100 * interval(b)), "back at 100");
  return b.finish();
}

// ALERT DURING A FREQUENCY INCREASE
int alert_during_increase(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  b.alert.step = 8;
  if (!b.start(kAlertEnables)) return b.finish();
  if (!b.settle_all(60)) return b.finish();

  env.set_requests(std::vector<uint32_t>(kNumCores, 140));
  uint32_t in_flight = 0;
  const bool seen = h.step_until(
      [&] {
        in_flight = increase_in_flight(b, 0);
        return in_flight != 0;
      },
      20 * interval(b));
  if (!h.check(seen, "an increase in flight on rail 0")) return b.finish();
  h.note("alert with an increase to %u in flight, rail 0 at most at %u", in_flight, b.acked_max_now(0));
  b.pulse(0, 20);
  const uint64_t throttled = b.wait_throttled(0, 64);
  h.check(throttled != 0, "rail 0 throttled");
  const std::vector<uint32_t> candidates = b.reload_candidates(0, throttled - 10, throttled - 1);
  const TripWindow w = b.follow(0, (b.alert.hold + 40) * interval(b));
  if (!check_window(b, w, "alert during an increase")) return b.finish();
  h.check(one_of(w.ceiling, candidates), "ceiling %u from the ratios acknowledged at the trip", w.ceiling);
  check_no_rises(b, 0, w, "alert during an increase");
  for (unsigned c = kCoresPerRail; c < kNumCores; ++c) {
    h.check(b.acked(c) == 140, "core %u on another rail at 140 by the end of the hold (%u)", c, b.acked(c));
  }
  h.check(env.wait_settled(100 * interval(b)), "every core at 140 after the hold");
  h.check(b.trips(0) == 1, "one trip (%u)", b.trips(0));
  return b.finish();
}

// RE-TRIPS
// A second alert while the rail is still tripped is a new trip. A third in
// the hold reloads from the ratios acknowledged then, and the hold starts
// again when that trip clears.
int alert_retrip(const TestArgs& args) {
  AlertBench b(args);
  TopEnv& env = b.env;
  Harness& h = b.h;
  b.alert.step = 8;
  b.alert.hold = 6;
  env.cfg.request = rail_requests(0, 120, 80);
  if (!b.start(kAlertEnables)) return b.finish();
  if (!b.settle(env.cfg.request)) return b.finish();

  b.pulse(0, 10);
  h.check(b.wait_throttled(0, 64) != 0, "first trip");
  h.step(40);
  h.check(b.status(0).trip, "still tripped after the alert fell");
  b.pulse(0, 10);
  h.step(20);
  h.check(b.trips(0) == 2, "alert again while tripped: a second trip (%u)", b.trips(0));
  const uint32_t first = b.reloaded(0, 120);
  const bool in_hold = h.step_until([&] { return b.status(0).hold; }, 20 * interval(b));
  if (!h.check(in_hold, "handed off into the hold")) return b.finish();
  h.check(b.status(0).ceiling == first, "ceiling %u after the re-trip", first);
  h.check(b.acked_max_now(0) == first, "rail 0 at %u (%u)", first, b.acked_max_now(0));

  h.step_to_tick();
  h.step_to_tick();
  h.check(b.status(0).hold, "two ticks into the hold");
  b.pulse(0, 10);
  h.check(b.wait_throttled(0, 64) != 0, "third trip in the hold");
  const uint32_t second = b.reloaded(0, first);
  const TripWindow w = b.follow(0, (b.alert.hold + 30) * interval(b));
  if (!check_window(b, w, "trip in the hold")) return b.finish();
  h.check(b.trips(0) == 3, "three trips (%u)", b.trips(0));
  h.check(w.ceiling == second, "ceiling %u from the ratios of the hold (%u)", second, w.ceiling);
  h.check(w.acked_in_hold <= second, "rail 0 at most at %u in the new hold (%u)", second, w.acked_in_hold);
  const uint64_t held = w.last_hold - w.last_trip;
  h.check(held + 16 >= (b.alert.hold - 1) * interval(b) && held <= b.alert.hold * interval(b) + 16,
          "hold of %u intervals again after the last trip (%llu cycles)", b.alert.hold,
          static_cast<unsigned long long>(held));
  h.check(env.wait_settled(100 * interval(b)), "rail 0 back at 120");
  return b.finish();
}

RegisterTest register_rising_targets("alert_rising_targets", alert_rising_targets);
RegisterTest register_dominant_core("alert_dominant_core", alert_dominant_core);
RegisterTest register_loop_status("alert_loop_status", alert_loop_status);
RegisterTest register_tick_cycle("alert_tick_cycle", alert_tick_cycle);
RegisterTest register_glitch("alert_glitch", alert_glitch);
RegisterTest register_every_rail("alert_every_rail", alert_every_rail);
RegisterTest register_during_droop("alert_during_droop", alert_during_droop);
RegisterTest register_during_increase("alert_during_increase", alert_during_increase);
RegisterTest register_retrip("alert_retrip", alert_retrip);

}  // namespace
}  // namespace lm
