// Regulator alert registers and a trip watch for the top-level tests.
#pragma once

#include <cstdint>
#include <vector>

#include "harness.h"
#include "lm_regs.h"

namespace lm {

// ALERT REGISTERS
// Addresses of the Regulator alert document, checked against the header
// once it carries them.
constexpr uint32_t kAlertEnable = 0x0C80u;
constexpr uint32_t kAlertResponse = 0x0C84u;
constexpr uint32_t kAlertHold = 0x0C88u;
constexpr uint32_t kAlertTimeout = 0x0C8Cu;
constexpr uint32_t alert_rail_addr(unsigned rail) { return 0x8D00u + 4u * rail; }
constexpr uint32_t alert_trips_addr(unsigned rail) { return 0x8D20u + 4u * rail; }
#ifdef LM_ALERT_RESPONSE
static_assert(LM_ALERT_ENABLE == kAlertEnable && LM_ALERT_RESPONSE == kAlertResponse &&
                  LM_ALERT_HOLD == kAlertHold && LM_ALERT_TIMEOUT == kAlertTimeout,
              "alert configuration addresses");
static_assert(LM_ALERT_RAIL(1) == alert_rail_addr(1) && LM_ALERT_TRIPS(1) == alert_trips_addr(1),
              "alert status addresses");
#endif
constexpr uint32_t kAlertRailTrip = 1u << 2;
constexpr uint32_t kSafeRailAlertStuck = 1u << 5;
constexpr uint32_t kSafeRailHandoff = 1u << 6;

inline uint32_t alert_response(uint32_t filter, uint32_t level, uint32_t step) {
  return (filter & 0xF) | ((level & 7) << 8) | ((step & 0xFF) << 16);
}

// TRIP WATCH
// Follows every undelayed rise of each rail's alert and checks that every
// core of the rail shows at least the alert level at its throttle output
// within filter + 4 cycles. A core already at or above the level, from a
// droop or an earlier trip, counts as showing it.
class AlertTripWatch {
 public:
  AlertTripWatch(Harness& harness, unsigned filter, unsigned level)
      : harness_(harness), filter_(filter), level_(level), rails_(kNumRails) {
    for (unsigned r = 0; r < kNumRails; ++r) rails_[r].seen = harness_.alert_edges(r).size();
    id_ = harness_.add_callback(Stage::kChecker, [this](Harness&) { on_edge(); });
  }
  ~AlertTripWatch() { harness_.remove_callback(id_); }
  AlertTripWatch(const AlertTripWatch&) = delete;
  AlertTripWatch& operator=(const AlertTripWatch&) = delete;

  // Rises whose deadline has passed, and those that met it
  unsigned rises(unsigned rail) const { return rails_[rail].rises; }
  unsigned shown(unsigned rail) const { return rails_[rail].shown; }

 private:
  struct Watch {
    uint64_t deadline = 0;
    std::vector<bool> pending;
  };
  struct Rail {
    size_t seen = 0;
    unsigned rises = 0;
    unsigned shown = 0;
    std::vector<Watch> open;
  };

  void on_edge() {
    const uint64_t now = harness_.cycle();
    for (unsigned r = 0; r < kNumRails; ++r) {
      Rail& rail = rails_[r];
      const std::vector<AlertEdge>& edges = harness_.alert_edges(r);
      if (edges.size() < rail.seen) rail.seen = 0;
      for (; rail.seen < edges.size(); ++rail.seen) {
        if (!edges[rail.seen].level) continue;
        rail.open.push_back(Watch{edges[rail.seen].cycle + filter_ + 4, std::vector<bool>(kCoresPerRail, true)});
      }
      for (Watch& watch : rail.open) {
        for (unsigned k = 0; k < kCoresPerRail; ++k) {
          if (harness_.out().lm_core_throttle[r * kCoresPerRail + k] >= level_) watch.pending[k] = false;
        }
      }
      for (auto it = rail.open.begin(); it != rail.open.end();) {
        if (now < it->deadline) {
          ++it;
          continue;
        }
        unsigned late = 0;
        for (bool pending : it->pending) late += pending;
        ++rail.rises;
        rail.shown += late == 0;
        harness_.check(late == 0, "rail %u: %u cores without the alert level %u cycles after the rise", r, late,
                       filter_ + 4);
        it = rail.open.erase(it);
      }
    }
  }

  Harness& harness_;
  unsigned filter_;
  unsigned level_;
  std::vector<Rail> rails_;
  int id_ = 0;
};

}  // namespace lm
