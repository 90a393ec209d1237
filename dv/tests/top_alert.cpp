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

RegisterTest register_alert_drive("alert_drive", alert_drive);

}  // namespace

}  // namespace lm
