// Regulator alert: the harness drive, the trip latency and the closed loop.
#include <algorithm>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "lm_regs.h"
#include "top_alert.h"
#include "top_env.h"
#include "top_loops.h"

namespace lm {

namespace {

constexpr uint32_t kLoopEnables =
    kEnBlock | kEnDroop | kEnTherm | kEnPmeter | kEnCal | kEnLimit | kEnAlloc | kEnVfseq;

// HARNESS DRIVE
// Pulses of every length from 1 to 12 cycles on every rail in each delay
// mode. The port is compared each cycle with the level before the delay,
// taken one cycle late at exactly the recorded delayed edges.
int alert_drive(const TestArgs& args) {
  Harness h(args.argc, args.argv);
  h.set_alert_seed(args.seed);
  h.reset();

  std::vector<std::vector<bool>> level(kNumRails), port(kNumRails);
  uint64_t first = 0;
  h.add_pre_edge_callback([&](Harness& harness) {
    for (unsigned r = 0; r < kNumRails; ++r) {
      level[r].push_back(harness.alert_level(r));
      port[r].push_back(harness.alert_port(r));
    }
  });
  first = h.cycle();

  const AlertDelay modes[] = {AlertDelay::kNever, AlertDelay::kAlways, AlertDelay::kRandom};
  std::vector<unsigned> delayed(3, 0), edges(3, 0);
  for (unsigned m = 0; m < 3; ++m) {
    h.set_alert_delay_all(modes[m]);
    h.clear_alert_edges();
    const uint64_t start = h.cycle();
    for (unsigned length = 1; length <= 12; ++length) {
      for (unsigned r = 0; r < kNumRails; ++r) h.alert_pulse(r, h.cycle() + r, length);
      h.step(length + kNumRails + 4);
    }
    // Forced high across a reset, then forced low
    for (unsigned r = 0; r < kNumRails; ++r) h.set_alert_source(r, AlertSource::kHigh);
    h.step(3);
    h.reset();
    h.step(3);
    for (unsigned r = 0; r < kNumRails; ++r) h.set_alert_source(r, AlertSource::kLow);
    h.step(4);
    for (unsigned r = 0; r < kNumRails; ++r) h.set_alert_source(r, AlertSource::kPlant);

    for (unsigned r = 0; r < kNumRails; ++r) {
      const std::vector<AlertEdge>& list = h.alert_edges(r);
      h.check(list.size() == 2 * 12 + 2, "mode %u rail %u: %zu edges, expected 26", m, r,
              list.size());
      std::map<uint64_t, AlertEdge> by_cycle;
      for (const AlertEdge& edge : list) {
        by_cycle[edge.cycle] = edge;
        ++edges[m];
        delayed[m] += edge.delayed;
        if (modes[m] == AlertDelay::kNever) h.check(!edge.delayed, "mode never: delayed edge");
        if (modes[m] == AlertDelay::kAlways) h.check(edge.delayed, "mode always: edge not delayed");
      }
      for (uint64_t n = start + 1; n < h.cycle(); ++n) {
        const size_t i = n - first;
        auto found = by_cycle.find(n);
        const bool edge = level[r][i] != level[r][i - 1];
        h.check(edge == (found != by_cycle.end()), "rail %u cycle %llu: edge record", r,
                static_cast<unsigned long long>(n));
        if (edge && found != by_cycle.end()) {
          h.check(found->second.level == level[r][i], "rail %u: edge level", r);
        }
        const bool expected = (edge && found != by_cycle.end() && found->second.delayed)
                                  ? level[r][i - 1]
                                  : level[r][i];
        h.check(port[r][i] == expected, "rail %u cycle %llu: port %d, expected %d", r,
                static_cast<unsigned long long>(n), static_cast<int>(port[r][i]),
                static_cast<int>(expected));
      }
    }
  }
  std::printf("alert drive: random mode delayed %u of %u edges\n", delayed[2], edges[2]);
  // A fair draw over this many edges lands far inside these bounds.
  h.check(delayed[2] > edges[2] / 4 && delayed[2] < edges[2] * 3 / 4,
          "random mode delayed %u of %u edges", delayed[2], edges[2]);
  return h.finish("alert_drive");
}

// PLANT COMPARATOR
// Each rail in turn takes a load ramp over its threshold, a fall into the
// hysteresis band and a fall below it, with the block held in reset. The
// comparator is recomputed from the recorded peak currents and compared
// cycle by cycle with the plant's alert and with the port.
int alert_plant(const TestArgs& args) {
  Harness h(args.argc, args.argv);
  PlantParams params;
  params.scale_sensors_to_width(kSensorW);
  Plant plant(h, params, args.seed);
  plant.init(std::vector<uint32_t>(kNumRails, 170), std::vector<uint32_t>(kNumCores, 40), 60.0);
  plant.attach();
  h.set_reset(true);
  h.set_alert_delay_all(AlertDelay::kNever);
  h.step(2000);

  // Off by default, also far above any load of the tests
  for (unsigned r = 0; r < kNumRails; ++r) plant.set_rail_extra_current(r, 400.0, 100.0);
  h.step(3000);
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.check(plant.alert_rises(r) == 0 && !h.alert_port(r), "rail %u alert without a threshold", r);
    plant.set_rail_extra_current(r, 0.0, 100.0);
  }
  h.step(3000);

  std::vector<double> peak;
  std::vector<bool> alert, port, level;
  unsigned rail = 0;
  h.add_callback(Stage::kChecker, [&](Harness&) {
    peak.push_back(plant.rail_peak_amps(rail));
    alert.push_back(plant.alert(rail));
  });
  h.add_pre_edge_callback([&](Harness& harness) {
    port.push_back(harness.alert_port(rail));
    level.push_back(harness.alert_level(rail));
  });

  const double hysteresis = 5.0;
  for (rail = 0; rail < kNumRails; ++rail) {
    const unsigned delay = 2 + 3 * rail;
    const double base = plant.rail_amps(rail);
    const double threshold = base + 20.0;
    plant.set_alert(rail, threshold, hysteresis, delay);
    peak.clear();
    alert.clear();
    port.clear();
    level.clear();

    plant.set_rail_extra_current(rail, 30.0, 200.0);
    h.step(1500);
    plant.set_rail_extra_current(rail, 17.5, 200.0);
    h.step(1500);
    const bool held = plant.alert(rail);
    plant.set_rail_extra_current(rail, 0.0, 200.0);
    h.step(1500);
    plant.set_alert_off(rail);
    h.step(delay + 2);

    // Reference comparator on the recorded peaks
    bool compare = false;
    std::vector<bool> expected(peak.size(), false);
    unsigned mismatches = 0, rises = 0;
    for (size_t n = 0; n + 2 + delay < peak.size(); ++n) {
      if (!compare && peak[n] > threshold) compare = true;
      if (compare && peak[n] < threshold - hysteresis) compare = false;
      if (n + delay < expected.size()) expected[n + delay] = compare;
    }
    for (size_t n = 0; n + 2 < peak.size(); ++n) {
      mismatches += expected[n] != alert[n];
      rises += n > 0 && alert[n] && !alert[n - 1];
    }
    // The edge callback of edge n sees cycle n, whose port value the
    // pre-edge callback of the next step records.
    unsigned port_mismatches = 0;
    for (size_t n = 0; n + 1 < port.size() && n < alert.size(); ++n) {
      port_mismatches += port[n + 1] != alert[n] || level[n + 1] != alert[n];
    }
    h.check(mismatches == 0, "rail %u: %u cycles where the alert differs from the comparator", rail,
            mismatches);
    h.check(rises == 1, "rail %u: %u alert rises, expected 1", rail, rises);
    h.check(held, "rail %u: alert fell inside the hysteresis band", rail);
    h.check(!plant.alert(rail), "rail %u: alert still high below the band", rail);
    h.check(port_mismatches == 0, "rail %u: %u cycles where the port differs from the plant", rail,
            port_mismatches);
    std::printf("rail %u: threshold %.1f A, delay %u, %zu cycles, %u rise\n", rail, threshold, delay,
                peak.size(), rises);
  }
  return h.finish("alert_plant");
}

// TRIP LATENCY
// Every rail runs its own sequence of trips: a quiet gap of random length,
// so the alert lands in every phase of the interval, an alert pulse of
// random length, then a wait until every core of the rail is back at
// throttle 0 after the handoff and the release ramp. The latency of a core
// runs from the undelayed rise to the first cycle its throttle output shows
// at least the alert level. The Regulator alert document counts the cycles
// as the first synchronizer flop (t + 1, t + 2 for a delayed edge), the
// second one, N cycles of filter, the trip flop and the throttle output
// flop, so the latency is N + 3 or N + 4 for a delayed edge, and the bound
// is N + 4.
struct LatencyFigures {
  unsigned trips = 0;
  unsigned worst = 0;
  unsigned worst_core = 0;
  unsigned off_count = 0;  // latencies not equal to N + 3 + delay
  unsigned delayed = 0;
  std::map<unsigned, unsigned> histogram;  // rail latency, trips
};

int alert_latency(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  h.set_alert_seed(args.seed);
  h.set_alert_delay_all(AlertDelay::kRandom);
  if (env.reference) env.reference->set_mismatch_limit(1 << 12);
  // A light load keeps the droop levels quiet, so the throttle shows the
  // alert level alone.
  if (!env.bring_up(kLoopEnables)) return env.finish();
  Workload idle;
  if (!env.load_workload("idle", idle)) return env.finish();
  env.plant->set_workload(&idle);
  h.step(8 * env.cfg.interval_cycles);

  const unsigned trips_per_filter = args.full ? 64 : (kNumRails == 1 ? 12 : 24);
  const uint64_t clear_limit = 40ull * env.cfg.interval_cycles;
  std::mt19937_64 random(args.seed * 7919 + 3);
  std::vector<LatencyFigures> figures(9);
  std::vector<uint32_t> trips_seen(kNumRails, 0);
  bool every_rail_ran = true;

  env.report("Regulator alert trip latency, from the undelayed edge at vr_lm_alert");
  char line[200];
  std::snprintf(line, sizeof(line), "%u cores, %u rails, %u trips per rail and filter, random extra cycle on",
                kNumCores, kNumRails, trips_per_filter);
  env.report(line);

  for (unsigned filter = 1; filter <= 8; ++filter) {
    const uint32_t level = 1 + (filter + 2) % 7;
    env.write(kAlertResponse, alert_response(filter, level, 4));
    env.commit();

    enum class Phase { kQuiet, kTrip, kClear, kDone };
    struct RailRun {
      Phase phase = Phase::kQuiet;
      unsigned quiet = 0;
      unsigned gap = 0;
      unsigned done = 0;
      uint64_t rise = 0;
      bool delayed = false;
      uint64_t since = 0;
      std::vector<uint64_t> first;
    };
    std::vector<RailRun> rails(kNumRails);
    for (RailRun& rail : rails) {
      rail.gap = 32 + random() % env.cfg.interval_cycles;
      rail.first.assign(kCoresPerRail, 0);
    }
    h.clear_alert_edges();
    LatencyFigures& fig = figures[filter];

    auto rail_quiet = [&](unsigned r) {
      for (unsigned k = 0; k < kCoresPerRail; ++k) {
        if (h.out().lm_core_throttle[r * kCoresPerRail + k] != 0) return false;
      }
      return true;
    };

    bool running = true;
    while (running) {
      h.step();
      const uint64_t now = h.cycle();
      running = false;
      for (unsigned r = 0; r < kNumRails; ++r) {
        RailRun& rail = rails[r];
        switch (rail.phase) {
          case Phase::kQuiet:
            rail.quiet = rail_quiet(r) ? rail.quiet + 1 : 0;
            if (rail.quiet >= rail.gap) {
              const unsigned length = filter + 4 + random() % 60;
              h.alert_pulse(r, now, length);
              std::fill(rail.first.begin(), rail.first.end(), 0);
              rail.phase = Phase::kTrip;
              rail.since = now;
            }
            break;
          case Phase::kTrip: {
            if (rail.since == now) break;
            const std::vector<AlertEdge>& edges = h.alert_edges(r);
            const AlertEdge& rise = edges[edges.size() - (edges.back().level ? 1 : 2)];
            rail.rise = rise.cycle;
            rail.delayed = rise.delayed;
            bool all = true;
            for (unsigned k = 0; k < kCoresPerRail; ++k) {
              if (rail.first[k] == 0 && h.out().lm_core_throttle[r * kCoresPerRail + k] >= level) {
                rail.first[k] = now;
              }
              all &= rail.first[k] != 0;
            }
            if (all) {
              const unsigned expected = filter + 3 + (rail.delayed ? 1 : 0);
              unsigned rail_latency = 0;
              for (unsigned k = 0; k < kCoresPerRail; ++k) {
                const unsigned latency = static_cast<unsigned>(rail.first[k] - rail.rise);
                rail_latency = std::max(rail_latency, latency);
                if (latency > fig.worst) {
                  fig.worst = latency;
                  fig.worst_core = r * kCoresPerRail + k;
                }
                fig.off_count += latency != expected;
              }
              ++fig.histogram[rail_latency];
              ++fig.trips;
              fig.delayed += rail.delayed;
              ++trips_seen[r];
              h.check(rail_latency <= filter + 4, "filter %u rail %u: latency %u above N + 4", filter, r,
                      rail_latency);
              h.check(rail_latency == expected,
                      "filter %u rail %u: latency %u, the document's count gives %u (edge %s)", filter, r,
                      rail_latency, expected, rail.delayed ? "delayed" : "not delayed");
              rail.phase = Phase::kClear;
              rail.since = now;
            } else if (now - rail.rise > filter + 40) {
              h.check(false, "filter %u rail %u: no trip within %u cycles of the alert", filter, r,
                      filter + 40);
              every_rail_ran = false;
              rail.phase = Phase::kDone;
            }
            break;
          }
          case Phase::kClear:
            if (rail_quiet(r)) {
              rail.phase = ++rail.done >= trips_per_filter ? Phase::kDone : Phase::kQuiet;
              rail.quiet = 0;
              rail.gap = 32 + random() % env.cfg.interval_cycles;
            } else if (now - rail.since > clear_limit) {
              h.check(false, "filter %u rail %u: throttle still on %llu cycles after the trip", filter, r,
                      static_cast<unsigned long long>(clear_limit));
              every_rail_ran = false;
              rail.phase = Phase::kDone;
            }
            break;
          case Phase::kDone:
            break;
        }
        running |= rail.phase != Phase::kDone;
      }
    }

    // The trip counters count every trip of the phase.
    for (unsigned r = 0; r < kNumRails; ++r) {
      const uint32_t counted = env.read(alert_trips_addr(r)) & 0xFFFF;
      h.check(counted == trips_seen[r], "filter %u rail %u: ALERT_TRIPS %u, trips seen %u", filter, r,
              counted, trips_seen[r]);
    }

    std::string histogram;
    for (const auto& entry : fig.histogram) {
      char item[32];
      std::snprintf(item, sizeof(item), " %u:%u", entry.first, entry.second);
      histogram += item;
    }
    std::snprintf(line, sizeof(line),
                  "filter %u level %u: %u trips, %u delayed edges, worst %u cycles (bound %u, core %u), "
                  "latency:trips%s, %u core latencies off the count",
                  filter, level, fig.trips, fig.delayed, fig.worst, filter + 4, fig.worst_core,
                  histogram.c_str(), fig.off_count);
    env.report(line);
  }

  unsigned worst_margin = 0;
  bool within = every_rail_ran;
  for (unsigned filter = 1; filter <= 8; ++filter) {
    within &= figures[filter].trips > 0 && figures[filter].worst <= filter + 4;
    worst_margin = std::max(worst_margin, figures[filter].worst - std::min(figures[filter].worst, filter));
  }
  std::snprintf(line, sizeof(line), "latency %s: worst latency less the filter setting %u cycles (bound 4)",
                within ? "within N + 4 at every filter" : "bound missed", worst_margin);
  env.report(line);
  return env.finish();
}

// CLOSED LOOP
// Rail 0 runs the vector workload at ratio 164 with its current limit a
// little above its demand. A load step on the rail, outside the cores,
// takes the regulator's peak current over its alert threshold. The block
// must trip once, hand off to the current loop, and not trip again while
// the loop holds the limit. The load then drops, and the current loop has
// released once the rail ceiling is back at or above the cores' request
// and every core of the rail has its request as its allocation target, at
// every interval from then to the end of the run.
constexpr uint32_t kRequest = 164;
constexpr double kTelPerAmp = 32.0;

struct ClosedLoopShape {
  double limit_over_demand = 8.0;  // A, current limit above the demand
  double threshold_over_peak = 12.0;  // A, alert threshold above the peak current
  double load_step = 16.0;  // A
  double hysteresis = 2.0;  // A
  unsigned comparator_delay = 32;  // cycles, about 60 ns
  uint32_t step = 8;  // alert step, ratio codes
};

int alert_closed_loop(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  h.set_alert_seed(args.seed);
  if (env.reference) env.reference->set_mismatch_limit(1 << 12);
  TopConfig& cfg = env.cfg;
  cfg.sust_limit = 0xFFFFFF;
  cfg.burst_limit = 0xFFFFFF;
  cfg.trim_range = 5000;
  cfg.request.assign(kNumCores, kRequest);
  cfg.temp_limit.assign(kNumCores, 1023);
  cfg.guardband.assign(kNumRails, kHeavyLoadGuardband);
  if (!env.bring_up(kLoopEnables)) return env.finish();
  Workload heavy;
  if (!env.load_workload("vector", heavy)) return env.finish();
  // Spread the workload over the cores, as the limit runs do.
  for (unsigned c = 0; c < kNumCores; ++c) {
    env.plant->set_core_workload(c, &heavy);
    h.step(32);
  }
  const ClosedLoopShape shape;
  const unsigned rail = 0;
  env.write(kAlertResponse, alert_response(1, 4, shape.step));
  env.commit();

  // Peak regulator current per interval, and the throttled core cycles
  double peak = 0;
  uint64_t throttled = 0;
  h.add_callback(Stage::kChecker, [&](Harness& harness) {
    peak = std::max(peak, env.plant->rail_peak_amps(rail));
    for (unsigned k = 0; k < kCoresPerRail; ++k) throttled += harness.out().lm_core_throttle[rail * kCoresPerRail + k] != 0;
  });
  IntervalProbe probe(h, *env.plant);

  // Demand and peak current with every limit lifted
  for (unsigned n = 0; n < 100; ++n) next_interval(h);
  double demand = 0, demand_peak = 0;
  for (unsigned n = 0; n < 50; ++n) {
    peak = 0;
    next_interval(h);
    demand += probe.rail_amps(rail) / 50;
    demand_peak = std::max(demand_peak, peak);
  }
  const double limit = std::round((demand + shape.limit_over_demand) * kTelPerAmp) / kTelPerAmp;
  const double threshold = demand_peak + shape.threshold_over_peak;
  char line[220];
  env.report("Regulator alert closed loop, rail 0 on the vector workload at ratio 164");
  std::snprintf(line, sizeof(line),
                "demand %.1f A, peak %.1f A, current limit %.2f A, alert threshold %.1f A, hysteresis %.1f A, "
                "comparator delay %u cycles, load step %.1f A, alert step %u",
                demand, demand_peak, limit, threshold, shape.hysteresis, shape.comparator_delay, shape.load_step,
                shape.step);
  env.report(line);
  env.write(LM_LIM_CURR_LIMIT(rail), static_cast<uint32_t>(std::lround(limit * kTelPerAmp)));
  env.commit();
  env.plant->set_alert(rail, threshold, shape.hysteresis, shape.comparator_delay);
  for (unsigned n = 0; n < 20; ++n) next_interval(h);
  h.check((env.read(alert_trips_addr(rail)) & 0xFFFF) == 0, "no trip before the load step");

  // Load step and the steady workload after it
  const unsigned steady = args.full ? 400 : 200;
  env.plant->set_rail_extra_current(rail, shape.load_step, 100.0);
  int trip_interval = -1, clear_interval = -1;
  unsigned trips = 0;
  std::vector<double> amps;
  throttled = 0;
  for (unsigned n = 0; n < steady; ++n) {
    next_interval(h);
    amps.push_back(probe.rail_amps(rail) + shape.load_step);
    const uint32_t status = env.read(alert_rail_addr(rail));
    trips = env.read(alert_trips_addr(rail)) & 0xFFFF;
    if (trip_interval < 0 && trips > 0) trip_interval = static_cast<int>(n);
    if (trip_interval >= 0 && clear_interval < 0 && (status & kAlertRailTrip) == 0) clear_interval = static_cast<int>(n);
  }
  const Settling held = settle(amps, limit, 0.02 * limit, 0.02 * limit);
  const uint32_t faults = env.read(LM_SAFE_RAIL(rail));
  std::snprintf(line, sizeof(line),
                "load step: %u trips, first seen at interval %d, trip clear at interval %d, %llu throttled core "
                "cycles, %llu comparator rises, current %s at %.0f us, mean %.2f A",
                trips, trip_interval, clear_interval, static_cast<unsigned long long>(throttled),
                static_cast<unsigned long long>(env.plant->alert_rises(rail)),
                held.settled ? "within 2% of the limit" : "not within 2% of the limit", held.settle_us,
                held.mean);
  env.report(line);
  h.check(trips == 1, "load step: %u trips, expected exactly one", trips);
  h.check(clear_interval >= 0, "load step: the trip handed off and cleared");
  h.check((faults & (kSafeRailAlertStuck | kSafeRailHandoff)) == 0, "load step: no ALERT_STUCK or HANDOFF fault (SAFE_RAIL 0x%x)",
          faults);

  // Load drop and release
  const unsigned release_run = 256;
  const uint64_t drop_cycle = h.cycle();
  env.plant->set_rail_extra_current(rail, 0.0, 100.0);
  std::vector<bool> released;
  std::vector<uint64_t> ends;
  for (unsigned n = 0; n < release_run; ++n) {
    next_interval(h);
    ends.push_back(h.cycle());
    bool at_request = (env.read(LM_LIM_RAIL_CEIL(rail)) & LM_LIM_RAIL_CEIL_CEIL_MASK) >= kRequest;
    for (unsigned k = 0; k < kCoresPerRail; ++k) {
      const uint32_t ratio = env.read(LM_CORE_RATIO(rail * kCoresPerRail + k));
      at_request &= ((ratio & LM_CORE_RATIO_ALLOC_TARGET_MASK) >> LM_CORE_RATIO_ALLOC_TARGET_SHIFT) == kRequest;
    }
    released.push_back(at_request);
  }
  int first_released = -1;
  for (int n = static_cast<int>(released.size()) - 1; n >= 0 && released[n]; --n) first_released = n;
  const double release_us =
      first_released < 0 ? -1.0 : (ends[first_released] - drop_cycle) * env.params.cycle_ns * 1e-3;
  const uint32_t trips_end = env.read(alert_trips_addr(rail)) & 0xFFFF;
  std::snprintf(line, sizeof(line), "load drop: current loop %s %.1f us after the drop (bound 200 us), %u trips in all",
                first_released < 0 ? "not released in" : "released", first_released < 0 ? release_run * 1.0 : release_us,
                trips_end);
  env.report(line);
  h.check(first_released >= 0 && release_us <= 200.0, "load drop: current loop released within 200 us (%.1f us)",
          release_us);
  h.check(trips_end == 1, "load drop: no further trip (%u in all)", trips_end);
  for (unsigned r = 1; r < kNumRails; ++r) {
    h.check((env.read(alert_trips_addr(r)) & 0xFFFF) == 0, "rail %u did not trip", r);
  }
  list_mismatches(env);
  return env.finish();
}

RegisterTest register_alert_drive("alert_drive", alert_drive);
RegisterTest register_alert_latency("alert_latency", alert_latency);
RegisterTest register_alert_closed_loop("alert_closed_loop", alert_closed_loop);
RegisterTest register_alert_plant("alert_plant", alert_plant);

}  // namespace

}  // namespace lm
