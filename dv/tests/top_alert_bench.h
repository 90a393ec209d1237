// Bench of the regulator alert tests at the top level.
#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <vector>

#include "lm_regs.h"
#include "top_env.h"

namespace lm {

// REGISTERS AND CODES
// Addresses and fields as the Regulator alert document gives them, so the
// tests do not depend on the header for them.
constexpr uint32_t kAlertEnableReg = 0x0C80;
constexpr uint32_t kAlertResponseReg = 0x0C84;
constexpr uint32_t kAlertHoldReg = 0x0C88;
constexpr uint32_t kAlertTimeoutReg = 0x0C8C;
constexpr uint32_t kAlertResponseMask = 0x00FF070F;
inline uint32_t alert_rail_reg(unsigned rail) { return 0x8D00 + 4 * rail; }
inline uint32_t alert_trips_reg(unsigned rail) { return 0x8D20 + 4 * rail; }

constexpr uint32_t kIrqAlertTrip = 1u << 19;
constexpr uint32_t kEnSafeBit = 1u << 10;
constexpr uint32_t kAlertEnables =
    kEnBlock | kEnDroop | kEnTherm | kEnPmeter | kEnLimit | kEnAlloc | kEnVfseq;

constexpr uint32_t kSafeCoreBase = 0x8A00;
constexpr uint32_t kSafeRailBase = 0x8B00;
constexpr uint32_t kSafeLogStampReg = 0x8B24;
constexpr uint32_t kSafeLogEntryReg = 0x8B28;
constexpr uint32_t kSafeLogPopReg = 0x8B2C;
constexpr uint32_t kSafeClkTimeout = 1u << 0;
constexpr uint32_t kSafeAlertStuck = 1u << 5;
constexpr uint32_t kSafeHandoff = 1u << 6;
constexpr uint32_t kSafeFailsafe = 1u << 8;
inline uint32_t safe_core_reg(unsigned core) { return kSafeCoreBase + 4 * core; }
inline uint32_t safe_rail_reg(unsigned rail) { return kSafeRailBase + 4 * rail; }

enum AlertFaultCode : uint32_t { kCodeClkTimeout = 7, kCodeAlertStuck = 11, kCodeHandoff = 12 };
enum AlertCheck : uint32_t {
  kCheckAlertFilter = 30,
  kCheckAlertHold = 31,
  kCheckAlertStuck = 32,
  kCheckAlertHandoff = 33,
};

constexpr uint32_t kPkgFlagsBootDone = 1u << 1;
constexpr uint32_t kLimitsLifted = 0xFFFFFF;

// ALERT SETTINGS
struct AlertSettings {
  uint32_t enable = (1u << kNumRails) - 1;
  uint32_t filter = 1;
  uint32_t level = 4;
  uint32_t step = 4;
  uint32_t hold = 8;
  uint32_t stuck_timeout = 1000;
  uint32_t handoff_timeout = 16;

  uint32_t response() const { return (filter & 0xF) | ((level & 7) << 8) | ((step & 0xFF) << 16); }
  uint32_t timeout() const { return (stuck_timeout & 0xFFFF) | ((handoff_timeout & 0xFFFF) << 16); }
};

struct AlertStatus {
  bool alert = false;
  bool filtered = false;
  bool trip = false;
  bool hold = false;
  uint32_t ceiling = 0;
};

inline AlertStatus decode_alert(uint32_t word) {
  AlertStatus s;
  s.alert = (word & 1) != 0;
  s.filtered = (word & 2) != 0;
  s.trip = (word & 4) != 0;
  s.hold = (word & 8) != 0;
  s.ceiling = (word >> 8) & 0xFF;
  return s;
}

struct FaultEntry {
  uint32_t code = 0, index = 0, stamp = 0;
};

// Status of one rail followed by reads until a trip has cleared and its hold
// ended. The cycles are those of the completed reads.
struct TripWindow {
  bool tripped = false;
  bool cleared = false;
  bool hold_ended = false;
  uint64_t first_trip = 0;
  uint64_t last_trip = 0;
  uint64_t last_hold = 0;
  uint32_t ceiling = 0;  // published ceiling read in the hold
  uint32_t acked_in_hold = 0;  // highest acknowledged ratio of the rail in the hold
};

// An increase request seen at the clock ports
struct Rise {
  uint64_t cycle = 0;
  unsigned core = 0;
  uint32_t from = 0;
  uint32_t to = 0;
};

// BENCH
class AlertBench {
 public:
  explicit AlertBench(const TestArgs& args);
  AlertBench(const AlertBench&) = delete;
  AlertBench& operator=(const AlertBench&) = delete;

  TopEnv env;
  Harness& h;
  AlertSettings alert;

  // Reset, program the block and the alert, apply, and wait for the end of
  // the reset protection.
  bool start(uint32_t ctrl);
  void program_alert();
  // Applies the alert settings at the next tick.
  uint32_t apply_alert(bool expect_taken = true);
  // Supervisor on, after the bring-up, and its log emptied
  void enable_safe();

  AlertStatus status(unsigned rail) { return decode_alert(env.read(alert_rail_reg(rail))); }
  uint32_t trips(unsigned rail) { return env.read(alert_trips_reg(rail)) & 0xFFFF; }
  uint32_t rail_ceiling(unsigned rail) { return env.read(LM_LIM_RAIL_CEIL(rail)) & 0xFF; }
  uint32_t target(unsigned core) {
    return (env.read(LM_CORE_RATIO(core)) & LM_CORE_RATIO_ALLOC_TARGET_MASK) >> LM_CORE_RATIO_ALLOC_TARGET_SHIFT;
  }

  // Alert of a rail held high or low from this cycle on, over the plant's
  // comparator. A pulse is high over either.
  void force(unsigned rail, bool high) {
    h.set_alert_source(rail, high ? AlertSource::kHigh : AlertSource::kLow);
  }
  void pulse(unsigned rail, unsigned cycles) { h.alert_pulse(rail, h.cycle(), cycles); }

  // Every core on one ratio, and the block settled there
  bool settle_all(uint32_t ratio);
  bool settle(const std::vector<uint32_t>& request);

  // Steps until every core of the rail shows at least the alert level at its
  // throttle output. Returns the cycle, or 0 on a time-out.
  uint64_t wait_throttled(unsigned rail, uint64_t limit);
  // Reads the rail's status until its trip has cleared and the hold has
  // ended, or the limit in cycles passes.
  TripWindow follow(unsigned rail, uint64_t limit);

  // Port watch of every rail, from the first call on
  void watch();
  // Rises on the rail whose request rose in [first, last]
  std::vector<Rise> rises_between(unsigned rail, uint64_t first, uint64_t last) const;
  // Highest acknowledged ratio on the rail in a cycle of the last 64, as the
  // plant holds it.
  uint32_t acked_max(unsigned rail, uint64_t cycle) const;
  uint32_t acked_max_now(unsigned rail) const;
  uint32_t acked(unsigned core) const { return env.plant->core_ratio_settled(core); }

  // Reloaded ceilings from the ratios acknowledged in each cycle of
  // [first, last] of the last 64, as the Regulator alert document forms them
  std::vector<uint32_t> reload_candidates(unsigned rail, uint64_t first, uint64_t last) const;
  uint32_t reloaded(unsigned rail, uint32_t acked_max_value) const;

  // Throttle ramp of one core: the cycles at which the output stepped down,
  // and whether it rose on the way.
  struct Ramp {
    std::vector<uint64_t> steps;
    std::vector<uint32_t> levels;
    bool rose = false;
  };
  // Throttle output changes of every core, from the first call on
  void log_throttle();
  // The ramp of a core after the last cycle at or above the level, up to the
  // cycle given
  Ramp ramp_after(unsigned core, uint32_t from_level, uint64_t until) const;
  // The ramp leaves the level one step at a time, ramp_dwell cycles apart.
  void check_ramp(const Ramp& ramp, uint32_t from_level, const char* what);

  // Supervisor log, oldest first, popped
  std::vector<FaultEntry> drain_log();
  static unsigned count(const std::vector<FaultEntry>& entries, uint32_t code, uint32_t index);

  uint32_t lo(unsigned rail) const { return env.cfg.tables[rail].ratio[0]; }

  int finish();

 private:
  void on_edge();

  bool watching_ = false;
  std::vector<std::vector<Rise>> rises_ = std::vector<std::vector<Rise>>(kNumRails);
  std::vector<bool> req_was_ = std::vector<bool>(kNumCores, false);
  struct AckedSample {
    uint64_t cycle;
    std::vector<uint32_t> max;
  };
  std::deque<AckedSample> acked_history_;
  bool throttle_logging_ = false;
  struct ThrottleChange {
    uint64_t cycle;
    uint32_t level;
  };
  std::vector<std::vector<ThrottleChange>> throttle_log_ =
      std::vector<std::vector<ThrottleChange>>(kNumCores);
};

std::vector<uint32_t> rail_requests(unsigned rail, uint32_t on_rail, uint32_t others);
unsigned first_core(unsigned rail);

}  // namespace lm
