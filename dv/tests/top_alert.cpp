// Regulator alert: the harness drive, the trip latency and the closed loop.
#include <algorithm>
#include <cstdio>
#include <map>
#include <vector>

#include "top_env.h"

namespace lm {

namespace {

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

RegisterTest register_alert_drive("alert_drive", alert_drive);
RegisterTest register_alert_plant("alert_plant", alert_plant);

}  // namespace

}  // namespace lm
