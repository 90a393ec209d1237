// Supervision tests at the top level: watchdogs, fail-safe, fault log.
#include <algorithm>
#include <cstdio>
#include <string>

#include "lm_regs.h"
#include "top_env.h"
#include "top_loops.h"
#include "top_newunits.h"

namespace lm {
namespace {

// REGISTERS AND CODES
constexpr uint32_t kEnSafe = 1u << 10;
constexpr uint32_t kSafeCoreReg = 0x8A00;
constexpr uint32_t kSafeRailReg = 0x8B00;
constexpr uint32_t kSafePkgReg = 0x8B20;
constexpr uint32_t kSafeLogStamp = 0x8B24;
constexpr uint32_t kSafeLogEntry = 0x8B28;
constexpr uint32_t kSafeLogPop = 0x8B2C;
constexpr uint32_t kSafeLogOverflow = 0x8B30;
constexpr uint32_t kFailsafeBit = 1u << 8;

constexpr uint32_t kIrqFault = 1u << 15;
constexpr uint32_t kIrqLogNotEmpty = 1u << 16;
constexpr uint32_t kIrqLogOverflow = 1u << 17;
constexpr uint32_t kIrqFailsafe = 1u << 18;
constexpr uint32_t kIrqSafe = kIrqFault | kIrqLogNotEmpty | kIrqLogOverflow | kIrqFailsafe;

enum FaultCode : uint32_t {
  kOverrun = 1,
  kVrTimeout = 2,
  kTelStale = 3,
  kBlind = 4,
  kWakeBound = 5,
  kVrAck = 6,
  kClkTimeout = 7,
  kTherm = 8,
  kCrit = 9,
  kClkAck = 10,
};

uint32_t safe_core(unsigned core) { return kSafeCoreReg + 4 * core; }
uint32_t safe_rail(unsigned rail) { return kSafeRailReg + 4 * rail; }

struct LogEntry {
  uint32_t stamp = 0, code = 0, index = 0;
};

// BENCH
// The environment with the supervisor enabled after bring-up, and the
// stimulus that the plant does not give: withheld telemetry, thermal codes
// held or moved, acknowledges with no request.
class SafeBench {
 public:
  explicit SafeBench(const TestArgs& args) : env(args), h(env.h) {
    env.cfg.ctrl = kEnBlock | kEnDroop | kEnVfseq | kEnAlloc | kEnTherm | kEnPmeter;
    env.cfg.vr_timeout = 6000;
    env.cfg.clk_timeout = 2000;
    therm_hold.assign(kNumCores, 0);
    hold_moves.assign(kNumCores, false);
    tel_off.assign(kNumRails, false);
    vr_ack_arm.assign(kNumRails, false);
    clk_ack_arm.assign(kNumCores, false);
  }

  bool start(uint32_t extra_ctrl = 0) {
    const uint32_t ctrl = env.cfg.ctrl | extra_ctrl;
    if (!env.bring_up(ctrl)) return false;
    stimulus_id = h.add_callback(Stage::kStimulus, [this](Harness&) { drive(); });
    env.write(LM_IRQ_STATUS, 0xFFFFFFFFu);
    env.write(LM_IRQ_ENABLE, kIrqSafe | (1u << LM_IRQ_VR_TIMEOUT_SHIFT) | (1u << LM_IRQ_CLK_TIMEOUT_SHIFT));
    env.cfg.ctrl = ctrl | kEnSafe;
    env.write(LM_CTRL, env.cfg.ctrl);
    env.commit();
    const uint32_t pending = env.read(kSafeLogEntry) >> 16 & 0x1F;
    h.check(pending == 0, "fault log empty once the supervisor is enabled (%u)", pending);
    return true;
  }

  // Every core requested at one ratio, and the block settled there
  bool settle(uint32_t ratio) {
    env.set_requests(std::vector<uint32_t>(kNumCores, ratio));
    return h.check(env.wait_settled(300000), "settled at ratio %u", ratio);
  }

  // Per-cycle stimulus after the plant has set its inputs
  void drive() {
    TopInputs& in = h.in();
    const bool tick = h.tick();
    if (tick) ++interval;
    for (unsigned c = 0; c < kNumCores; ++c) {
      if (therm_hold[c] != 0) {
        in.therm_lm_code[c] = therm_hold[c] + (hold_moves[c] ? (interval & 1) : 0);
      } else if (therm_dither) {
        in.therm_lm_code[c] = std::min<uint32_t>(in.therm_lm_code[c] + (interval & 1), 1000);
      }
    }
    for (unsigned r = 0; r < kNumRails; ++r) {
      if (tel_off[r]) in.vr_lm_tel_valid[r] = 0;
    }

    // Every armed acknowledge goes out in one cycle, once no armed agent has
    // a transfer in flight or an acknowledge of its own to give
    bool any = false, quiet = true;
    for (unsigned r = 0; r < kNumRails; ++r) {
      if (!vr_ack_arm[r]) continue;
      any = true;
      if (h.out().lm_vr_req[r] || env.plant->vr_busy(r) || in.vr_lm_ack[r]) quiet = false;
    }
    for (unsigned c = 0; c < kNumCores; ++c) {
      if (!clk_ack_arm[c]) continue;
      any = true;
      if (h.out().lm_clk_req[c] || env.plant->clk_busy(c) || in.clk_lm_ack[c]) quiet = false;
    }
    if (!any || !quiet) return;
    for (unsigned r = 0; r < kNumRails; ++r) {
      if (!vr_ack_arm[r]) continue;
      in.vr_lm_ack[r] = 1;
      vr_ack_arm[r] = false;
      ++vr_injected;
    }
    for (unsigned c = 0; c < kNumCores; ++c) {
      if (!clk_ack_arm[c]) continue;
      in.clk_lm_ack[c] = 1;
      clk_ack_arm[c] = false;
      ++clk_injected;
    }
  }

  uint32_t log_count() { return env.read(kSafeLogEntry) >> 16 & 0x1F; }

  // Reads and pops the whole log, oldest first
  std::vector<LogEntry> drain(unsigned limit = 64) {
    std::vector<LogEntry> entries;
    for (unsigned n = 0; n < limit; ++n) {
      const uint32_t word = env.read(kSafeLogEntry);
      if ((word >> 16 & 0x1F) == 0) {
        h.check((word & 0x3F0F) == 0, "empty log reads a zero head (0x%08x)", word);
        break;
      }
      LogEntry entry;
      entry.code = word & 0xF;
      entry.index = word >> 8 & 0x3F;
      entry.stamp = env.read(kSafeLogStamp);
      entries.push_back(entry);
      env.write(kSafeLogPop, 1);
    }
    return entries;
  }

  bool find(const std::vector<LogEntry>& entries, uint32_t code, uint32_t index) const {
    for (const LogEntry& entry : entries) {
      if (entry.code == code && entry.index == index) return true;
    }
    return false;
  }

  unsigned count(const std::vector<LogEntry>& entries, uint32_t code) const {
    unsigned n = 0;
    for (const LogEntry& entry : entries) n += entry.code == code;
    return n;
  }

  // The log holds exactly one entry, of this code and index
  bool expect_one(uint32_t code, uint32_t index, const char* what) {
    const std::vector<LogEntry> entries = drain();
    show(entries);
    return h.check(entries.size() == 1 && entries[0].code == code && entries[0].index == index,
                   "one log entry, %s %u", what, index);
  }

  void show(const std::vector<LogEntry>& entries) {
    for (const LogEntry& entry : entries) {
      h.note("log entry code %u index %u stamp %u", entry.code, entry.index, entry.stamp);
    }
  }

  // Fail-safe floor of the regulator code while the rail is held
  uint32_t failsafe_floor(unsigned rail) const {
    const VfTable& table = env.cfg.tables[rail];
    const int offset = env.fuse_vf_offset[rail];
    const int need_lo = static_cast<int>(table.need(table.ratio[0], offset));
    const int guarded = std::min<int>(need_lo + static_cast<int>(env.cfg.guardband[rail]) + env.fuse_agb_max[rail],
                                      static_cast<int>(env.cfg.vmax));
    const int base = std::max(need_lo, guarded);
    return static_cast<uint32_t>(
        std::min(std::max(static_cast<int>(env.cfg.failsafe_vcode), base), static_cast<int>(env.cfg.vmax)));
  }

  uint32_t failsafe_ratio(unsigned rail) const {
    return std::max(env.cfg.failsafe_ratio, env.cfg.tables[rail].ratio[0]);
  }

  // Cores of one rail at most at the fail-safe ratio, throttled to the
  // fail-safe level at least, and in fail-safe in the records
  void check_rail_held(unsigned rail, const char* when) {
    for (unsigned c = rail * kCoresPerRail; c < (rail + 1) * kCoresPerRail; ++c) {
      h.check(env.checker->exposure(c) <= failsafe_ratio(rail), "%s: core %u at %u, at most the fail-safe %u",
              when, c, env.checker->exposure(c), failsafe_ratio(rail));
      h.check(h.out().lm_core_throttle[c] >= env.cfg.failsafe_throttle,
              "%s: core %u throttled at %u, at least the fail-safe level %u", when, c, h.out().lm_core_throttle[c],
              env.cfg.failsafe_throttle);
      h.check(env.read(safe_core(c)) & kFailsafeBit, "%s: core %u in fail-safe", when, c);
    }
  }

  int finish() {
    if (env.reference) {
      for (const mismatch& m : env.reference->mismatches()) {
        h.note("model mismatch at interval %llu: %s expected 0x%llx seen 0x%llx",
               static_cast<unsigned long long>(m.interval), m.name.c_str(),
               static_cast<unsigned long long>(m.expected), static_cast<unsigned long long>(m.seen));
      }
    }
    return env.finish();
  }

  TopEnv env;
  Harness& h;
  int stimulus_id = -1;
  uint64_t interval = 0;
  bool therm_dither = false;
  std::vector<uint32_t> therm_hold;
  std::vector<bool> hold_moves;
  std::vector<bool> tel_off, vr_ack_arm, clk_ack_arm;
  unsigned vr_injected = 0, clk_injected = 0;
};

std::vector<uint32_t> requests_for_rail(unsigned rail, uint32_t on_rail, uint32_t others) {
  std::vector<uint32_t> request(kNumCores, others);
  for (unsigned c = rail * kCoresPerRail; c < (rail + 1) * kCoresPerRail; ++c) request[c] = on_rail;
  return request;
}

// Records every increase request on a rail with its cycle and step
class IncreaseWatch {
 public:
  IncreaseWatch(TopEnv& env, unsigned rail) : env_(env), rail_(rail) {
    id_ = env.h.add_callback(Stage::kChecker, [this](Harness& h) {
      for (unsigned c = rail_ * kCoresPerRail; c < (rail_ + 1) * kCoresPerRail; ++c) {
        const bool req = h.out().lm_clk_req[c] != 0;
        // The plant keeps the old ratio until its acknowledge
        const uint32_t ratio = env_.plant->core_ratio_settled(c);
        if (req && !was_[c] && h.out().lm_clk_ratio[c] > ratio) {
          rises.push_back({h.cycle(), c, h.out().lm_clk_ratio[c] - ratio});
        }
        was_[c] = req;
      }
    });
  }
  ~IncreaseWatch() { env_.h.remove_callback(id_); }

  struct Rise {
    uint64_t cycle;
    unsigned core;
    uint32_t step;
  };
  std::vector<Rise> rises;

 private:
  TopEnv& env_;
  unsigned rail_;
  int id_ = -1;
  std::vector<bool> was_ = std::vector<bool>(kNumCores, false);
};

// REGULATOR ACKNOWLEDGE WITHHELD, LATE ACKNOWLEDGE, FIRMWARE CLEAR
// Rail 0 times out on a raise while the other rails keep moving. The rail
// goes to fail-safe, the late acknowledge is followed by the fail-safe code,
// the rail stays held until the firmware clear, and the cores then come back
// through the paced increase.
int safe_vr_timeout(const TestArgs& args) {
  SafeBench bench(args);
  TopEnv& env = bench.env;
  Harness& h = bench.h;
  if (!bench.start()) return bench.finish();
  bench.settle(100);

  env.plant->set_vr_agent(0, VrAgent::kNeverAck);
  env.set_requests(requests_for_rail(0, 140, 120));
  h.check(h.step_until([&] { return h.out().lm_vr_req[0] != 0; }, 100000), "regulator request on rail 0");
  const uint64_t rise = h.cycle();
  h.check(h.step_until([&] { return (env.read(safe_rail(0)) & 1) != 0; }, env.cfg.vr_timeout + 2000),
          "VR_TIMEOUT recorded on rail 0");
  h.note("VR_TIMEOUT recorded %llu cycles after the request", static_cast<unsigned long long>(h.cycle() - rise));
  h.check(h.cycle() - rise >= env.cfg.vr_timeout, "not recorded before the timeout");
  h.step(8);
  h.check(env.read(safe_rail(0)) & kFailsafeBit, "rail 0 in fail-safe");
  for (unsigned r = 1; r < kNumRails; ++r) {
    h.check(env.read(safe_rail(r)) == 0, "rail %u not in fail-safe and without record", r);
  }
  const uint32_t irq = env.read(LM_IRQ_STATUS);
  h.check((irq & kIrqSafe) == (kIrqFault | kIrqLogNotEmpty | kIrqFailsafe),
          "FAULT, LOG_NOT_EMPTY and FAILSAFE raised, no LOG_OVERFLOW (0x%08x)", irq);
  h.check(h.out().lm_irq, "lm_irq raised");

  // Cores of rail 0 come down, the other rails reach their targets
  h.step(3 * env.cfg.clk_timeout);
  bench.check_rail_held(0, "regulator silent");
  for (unsigned c = kCoresPerRail; c < kNumCores; ++c) {
    h.check(env.checker->exposure(c) == 120, "core %u on another rail at 120 (%u)", c, env.checker->exposure(c));
    h.check((env.read(safe_core(c)) & kFailsafeBit) == 0, "core %u on another rail not in fail-safe", c);
  }

  // Late acknowledge, then the fail-safe code
  env.plant->set_vr_agent(0, VrAgent::kNormal);
  h.check(h.step_until([&] { return !h.out().lm_vr_req[0] && !env.plant->vr_busy(0) &&
                                    (env.read(LM_RAIL_FLAGS(0)) & (1u << 4)) == 0; },
                       200000),
          "regulator fault of rail 0 cleared after the late acknowledge");
  h.step(4000);
  const uint32_t floor = bench.failsafe_floor(0);
  h.check(env.checker->acked_code(0) >= floor, "rail 0 held at code %u, at least the fail-safe floor %u",
          env.checker->acked_code(0), floor);
  bench.check_rail_held(0, "after the late acknowledge");
  bench.expect_one(kVrTimeout, 0, "VR_TIMEOUT of rail");

  // Firmware clear: exit, and the cores climb back at the paced rate
  IncreaseWatch watch(env, 0);
  env.write(LM_IRQ_STATUS, kIrqSafe);
  env.write(safe_rail(0), 1);
  h.step(8);
  h.check((env.read(safe_rail(0)) & (kFailsafeBit | 1)) == 0, "rail 0 record and fail-safe cleared");
  h.check(env.wait_settled(400000), "rail 0 back at its targets after the clear");
  h.check(!watch.rises.empty(), "increases on rail 0 after the clear");
  const uint32_t spacing = 32, step = 32;  // stagger reset values
  for (size_t k = 0; k < watch.rises.size(); ++k) {
    h.check(watch.rises[k].step <= step, "increase of core %u by %u, at most %u", watch.rises[k].core,
            watch.rises[k].step, step);
    if (k > 0) {
      const uint64_t gap = watch.rises[k].cycle - watch.rises[k - 1].cycle;
      h.check(gap >= spacing, "increases %llu cycles apart, at least %u", static_cast<unsigned long long>(gap),
              spacing);
    }
  }
  h.check((env.read(LM_IRQ_STATUS) & kIrqSafe) == 0, "no supervisor interrupt after the clear");
  h.check(bench.log_count() == 0, "no new log entry after the clear");
  return bench.finish();
}

// CLOCK ACKNOWLEDGE WITHHELD ON ONE CORE
// The stuck core goes to fail-safe alone, and the rest of its rail keeps
// sequencing down and up.
int safe_clk_timeout(const TestArgs& args) {
  SafeBench bench(args);
  TopEnv& env = bench.env;
  Harness& h = bench.h;
  if (!bench.start()) return bench.finish();
  bench.settle(100);

  const unsigned stuck = kCoresPerRail > 1 ? 1 : 0;
  env.plant->set_clk_agent(stuck, ClkAgent::kNeverAck);
  env.set_requests(requests_for_rail(0, 60, 100));
  const auto others_at = [&](uint32_t ratio) {
    for (unsigned c = 0; c < kCoresPerRail; ++c) {
      if (c != stuck && (env.checker->exposure(c) != ratio || h.out().lm_clk_req[c])) return false;
    }
    return true;
  };
  h.check(h.step_until([&] { return others_at(60); }, 200000), "the rest of rail 0 finished the decrease");
  h.check(h.step_until([&] { return (env.read(safe_core(stuck)) & 1) != 0; }, env.cfg.clk_timeout + 2000),
          "CLK_TIMEOUT recorded on core %u", stuck);
  h.step(8);
  h.check(env.read(safe_core(stuck)) & kFailsafeBit, "core %u in fail-safe", stuck);
  h.check(h.out().lm_core_throttle[stuck] >= env.cfg.failsafe_throttle, "core %u throttled at %u", stuck,
          h.out().lm_core_throttle[stuck]);
  for (unsigned c = 0; c < kNumCores; ++c) {
    if (c == stuck) continue;
    h.check((env.read(safe_core(c)) & kFailsafeBit) == 0, "core %u not in fail-safe", c);
  }
  h.check((env.read(safe_rail(0)) & kFailsafeBit) == 0, "rail 0 not in fail-safe");
  h.check(env.read(LM_IRQ_STATUS) & kIrqFailsafe, "FAILSAFE interrupt");

  // Up again, the other cores of the rail must finish
  env.set_requests(requests_for_rail(0, 140, 100));
  h.check(h.step_until([&] { return others_at(140); }, 300000), "the rest of rail 0 finished the increase");
  h.check(env.checker->acked_code(0) >= env.cfg.tables[0].need(140, 0), "rail 0 raised for 140");
  bench.expect_one(kClkTimeout, stuck, "CLK_TIMEOUT of core");
  return bench.finish();
}

// TELEMETRY WITHHELD ON ONE RAIL
// TEL_STALE is recorded and logged only, so nothing is forced.
int safe_tel_stale(const TestArgs& args) {
  SafeBench bench(args);
  TopEnv& env = bench.env;
  Harness& h = bench.h;
  if (!bench.start()) return bench.finish();
  bench.settle(100);

  const unsigned rail = kNumRails > 2 ? 2 : 0;
  bench.tel_off[rail] = true;
  h.check(h.step_until([&] { return (env.read(safe_rail(rail)) & 2) != 0; },
                       (env.cfg.tel_timeout + 4) * env.cfg.interval_cycles),
          "TEL_STALE recorded on rail %u", rail);
  h.step(2000);
  h.check((env.read(safe_rail(rail)) & kFailsafeBit) == 0, "rail %u not in fail-safe", rail);
  for (unsigned c = 0; c < kNumCores; ++c) {
    h.check((env.read(safe_core(c)) & kFailsafeBit) == 0, "core %u not in fail-safe", c);
  }
  const uint32_t irq = env.read(LM_IRQ_STATUS);
  h.check((irq & kIrqSafe) == (kIrqFault | kIrqLogNotEmpty), "FAULT and LOG_NOT_EMPTY only (0x%08x)", irq);
  bench.expect_one(kTelStale, rail, "TEL_STALE of rail");

  // Telemetry back, the record stays until the firmware clears it
  bench.tel_off[rail] = false;
  h.step(4 * env.cfg.interval_cycles);
  h.check(env.read(safe_rail(rail)) & 2, "record held after the cause went away");
  env.write(safe_rail(rail), 2);
  h.step(4);
  h.check((env.read(safe_rail(rail)) & 2) == 0, "record cleared");
  h.check(bench.log_count() == 0, "no new entry");
  return bench.finish();
}

// THERMAL SENSOR OUT OF RANGE, STUCK AND CRITICAL
// A range fault and a stuck fault put their own core in fail-safe. A
// critical code is recorded only (lm_therm throttles it itself). The other
// codes move by one step every interval so that no other core looks stuck.
int safe_therm(const TestArgs& args) {
  SafeBench bench(args);
  TopEnv& env = bench.env;
  Harness& h = bench.h;
  const uint32_t stuck_intervals = 6;
  env.cfg.therm_ctrl = (env.cfg.therm_ctrl & 0xFFFF) | (stuck_intervals << 16);
  bench.therm_dither = true;
  if (!bench.start()) return bench.finish();
  bench.settle(100);
  h.step(4 * env.cfg.interval_cycles);
  h.check(bench.log_count() == 0, "no fault with the codes moving");

  const unsigned range_core = 5 % kNumCores, stuck_core = 9 % kNumCores, crit_core = 12 % kNumCores;
  env.write(LM_IRQ_ENABLE, kIrqFailsafe);
  bench.therm_hold[range_core] = 4;  // below range_lo of 8, far from the critical point
  h.check(h.step_until([&] { return (env.read(safe_core(range_core)) & 2) != 0; }, 4 * env.cfg.interval_cycles),
          "THERM recorded on core %u (out of range)", range_core);
  h.step(8);
  h.check(env.read(safe_core(range_core)) & kFailsafeBit, "core %u in fail-safe", range_core);
  h.check(h.out().lm_core_throttle[range_core] >= env.cfg.failsafe_throttle, "core %u throttled", range_core);

  bench.therm_hold[stuck_core] = h.in().therm_lm_code[stuck_core] | 1;
  h.check(h.step_until([&] { return (env.read(safe_core(stuck_core)) & 2) != 0; },
                       (stuck_intervals + 4) * env.cfg.interval_cycles),
          "THERM recorded on core %u (stuck)", stuck_core);

  bench.therm_hold[crit_core] = 900;  // above crit_set, inside the range
  bench.hold_moves[crit_core] = true;
  h.check(h.step_until([&] { return (env.read(safe_core(crit_core)) & 4) != 0; }, 4 * env.cfg.interval_cycles),
          "CRIT recorded on core %u", crit_core);
  h.step(8);
  h.check((env.read(safe_core(crit_core)) & (kFailsafeBit | 2)) == 0,
          "core %u not in fail-safe from its critical record", crit_core);

  h.step(3 * env.cfg.clk_timeout);
  for (unsigned core : {range_core, stuck_core}) {
    h.check(env.checker->exposure(core) <= bench.failsafe_ratio(rail_of_core(core)), "core %u forced down to %u",
            core, env.checker->exposure(core));
  }
  const std::vector<LogEntry> entries = bench.drain();
  bench.show(entries);
  h.check(entries.size() == 3, "three log entries (%zu)", entries.size());
  if (entries.size() == 3) {
    h.check(entries[0].code == kTherm && entries[0].index == range_core, "first THERM of core %u", range_core);
    h.check(entries[1].code == kTherm && entries[1].index == stuck_core, "then THERM of core %u", stuck_core);
    h.check(entries[2].code == kCrit && entries[2].index == crit_core, "then CRIT of core %u", crit_core);
    h.check(entries[0].stamp <= entries[1].stamp && entries[1].stamp <= entries[2].stamp, "stamps in order");
  }
  return bench.finish();
}

// EVERY SENSOR OF A RAIL BAD
int safe_blind(const TestArgs& args) {
  SafeBench bench(args);
  TopEnv& env = bench.env;
  Harness& h = bench.h;
  if (!bench.start()) return bench.finish();
  bench.settle(100);

  const unsigned rail = kNumRails > 1 ? 1 : 0;
  const unsigned first = rail * kCoresPerRail;
  // All but one sensor bad: not blind yet
  for (unsigned c = first; c + 1 < first + kCoresPerRail; ++c) {
    env.plant->set_sensor_fault(c, SensorFault::kRangeHigh);
  }
  h.step(env.cfg.interval_cycles);
  h.check((env.read(safe_rail(rail)) & 4) == 0, "no BLIND record with one good sensor left");
  env.plant->set_sensor_fault(first + kCoresPerRail - 1, SensorFault::kRangeHigh);
  h.check(h.step_until([&] { return (env.read(safe_rail(rail)) & 4) != 0; }, 4 * env.cfg.interval_cycles),
          "BLIND recorded on rail %u", rail);
  h.step(8);
  h.check((env.read(safe_rail(rail)) & kFailsafeBit) == 0, "rail %u not in fail-safe from BLIND", rail);
  for (unsigned c = first; c < first + kCoresPerRail; ++c) {
    h.check((env.read(safe_core(c)) & kFailsafeBit) == 0, "core %u not in fail-safe", c);
  }
  bench.expect_one(kBlind, rail, "BLIND of rail");
  return bench.finish();
}

// UNEXPECTED ACKNOWLEDGES
// A regulator and two clock acknowledges with nothing in flight, all raised
// in the same cycle, are logged rail first and then by core index.
int safe_unexpected_ack(const TestArgs& args) {
  SafeBench bench(args);
  TopEnv& env = bench.env;
  Harness& h = bench.h;
  if (!bench.start()) return bench.finish();
  bench.settle(100);

  const unsigned rail = kNumRails - 1;
  const unsigned low = kNumCores > 20 ? 20 : 1, high = kNumCores > 21 ? 21 : 2;
  bench.clk_ack_arm[high] = true;
  bench.clk_ack_arm[low] = true;
  h.step_until([&] { return bench.clk_injected == 2; }, 10000);
  h.check(bench.clk_injected == 2, "two clock acknowledges injected");
  bench.vr_ack_arm[rail] = true;
  h.step_until([&] { return bench.vr_injected == 1; }, 10000);
  h.check(bench.vr_injected == 1, "regulator acknowledge injected");
  h.step(64);
  h.check(env.read(safe_rail(rail)) == (1u << 4), "VR_ACK recorded on rail %u, no fail-safe", rail);
  h.check(env.read(safe_core(low)) == (1u << 3), "CLK_ACK recorded on core %u, no fail-safe", low);
  h.check(env.read(safe_core(high)) == (1u << 3), "CLK_ACK recorded on core %u, no fail-safe", high);
  h.check(env.read(LM_IRQ_STATUS) & (1u << LM_IRQ_UNEXPECTED_ACK_SHIFT), "UNEXPECTED_ACK interrupt");
  h.check((env.read(LM_IRQ_STATUS) & kIrqFailsafe) == 0, "no FAILSAFE interrupt");

  // Both clock acknowledges again in one cycle with the regulator one, after a clear
  env.write(safe_core(low), 8);
  env.write(safe_core(high), 8);
  env.write(safe_rail(rail), 1u << 4);
  bench.drain();
  // LOG_NOT_EMPTY alone drives lm_irq, so the model checks the cycle of the
  // first log write through the port
  env.write(LM_IRQ_ENABLE, kIrqLogNotEmpty);
  env.write(LM_IRQ_STATUS, 0xFFFFFFFFu);
  bench.clk_ack_arm[high] = true;
  bench.clk_ack_arm[low] = true;
  bench.vr_ack_arm[rail] = true;
  h.step_until([&] { return bench.clk_injected == 4 && bench.vr_injected == 2; }, 10000);
  h.step(64);
  const std::vector<LogEntry> entries = bench.drain();
  bench.show(entries);
  h.check(entries.size() == 3, "three log entries (%zu)", entries.size());
  h.check(env.read(LM_IRQ_STATUS) & kIrqLogNotEmpty, "LOG_NOT_EMPTY interrupt");
  if (entries.size() == 3) {
    h.check(entries[0].code == kVrAck && entries[0].index == rail, "VR_ACK of rail %u logged first", rail);
    h.check(entries[1].code == kClkAck && entries[1].index == low && entries[2].code == kClkAck &&
                entries[2].index == high,
            "CLK_ACK of core %u logged before core %u", low, high);
  }
  return bench.finish();
}

// RAISE AGAIN, FAIL-SAFE ENTRY AND EXIT
// A clear while the thermal fault is still present is raised again and
// logged again. Once the cause is gone the clear takes the core out of
// fail-safe and it climbs back to its target.
int safe_raise_again(const TestArgs& args) {
  SafeBench bench(args);
  TopEnv& env = bench.env;
  Harness& h = bench.h;
  if (!bench.start()) return bench.finish();
  bench.settle(100);

  const unsigned core = 3 % kNumCores;
  env.write(LM_IRQ_ENABLE, kIrqFault);
  bench.therm_hold[core] = 4;  // below range_lo of 8
  h.check(h.step_until([&] { return (env.read(safe_core(core)) & 2) != 0; }, 4 * env.cfg.interval_cycles),
          "THERM recorded on core %u", core);
  h.step(3 * env.cfg.clk_timeout);
  h.check(env.read(safe_core(core)) & kFailsafeBit, "core %u in fail-safe", core);
  h.check(env.checker->exposure(core) <= bench.failsafe_ratio(rail_of_core(core)), "core %u forced to %u", core,
          env.checker->exposure(core));

  // Clear while lm_therm still holds its fault. The new raise pulses FAULT
  // again, which lm_irq shows once the status is cleared.
  env.write(LM_IRQ_STATUS, kIrqSafe);
  env.write(safe_core(core), 2);
  h.step(4);
  h.check(env.read(safe_core(core)) & 2, "raised again after a clear with the cause present");
  h.check(env.read(safe_core(core)) & kFailsafeBit, "core %u still in fail-safe", core);
  std::vector<LogEntry> entries = bench.drain();
  bench.show(entries);
  h.check(entries.size() == 2 && bench.count(entries, kTherm) == 2, "THERM logged twice");

  // Remove the cause, then clear: the core leaves fail-safe and climbs back
  bench.therm_hold[core] = 0;
  h.step(2 * env.cfg.interval_cycles);
  env.write(LM_THERM_FAULT_CLR(core / 32), 1u << (core % 32));
  h.step(4 * env.cfg.interval_cycles);
  h.check((env.read(LM_CORE_FLAGS(core)) & (1u << 5)) == 0, "thermal fault of core %u cleared", core);
  env.write(safe_core(core), 2);
  h.step(8);
  h.check((env.read(safe_core(core)) & (2 | kFailsafeBit)) == 0, "core %u out of fail-safe", core);
  h.check(env.wait_settled(300000), "core %u back at its target", core);
  h.check(bench.log_count() == 0, "no entry after the exit");
  return bench.finish();
}

// LOG OVERFLOW AND POP COLLISIONS
// Every core's clock acknowledges with nothing in flight in one cycle gives
// more raises than the log holds. Pops are then issued around the writes of
// a second burst, so that pops meet writes, a full log and an empty one.
// Every entry is either read back or counted in the overflow.
int safe_log_overflow(const TestArgs& args) {
  SafeBench bench(args);
  TopEnv& env = bench.env;
  Harness& h = bench.h;
  if (!bench.start()) return bench.finish();
  bench.settle(100);

  env.write(LM_IRQ_ENABLE, kIrqLogOverflow);
  for (unsigned c = 0; c < kNumCores; ++c) bench.clk_ack_arm[c] = true;
  h.step_until([&] { return bench.clk_injected == kNumCores; }, 10000);
  h.step(kNumCores + 64);
  const uint32_t held = bench.log_count();
  const uint32_t overflow = env.read(kSafeLogOverflow) & 0xFFFF;
  h.check(held == std::min(16u, kNumCores), "log full at %u entries (%u)", std::min(16u, kNumCores), held);
  h.check(held + overflow == kNumCores, "every raise held or counted: %u + %u of %u", held, overflow, kNumCores);
  if (kNumCores > 16) h.check(env.read(LM_IRQ_STATUS) & kIrqLogOverflow, "LOG_OVERFLOW interrupt");
  const std::vector<LogEntry> first = bench.drain();
  for (size_t k = 0; k < first.size(); ++k) {
    h.check(first[k].code == kClkAck && first[k].index == k, "entry %zu is CLK_ACK of core %zu", k, k);
  }
  env.write(kSafeLogOverflow, 0);
  h.check((env.read(kSafeLogOverflow) & 0xFFFF) == 0, "overflow cleared by a write");

  // Pop of an empty log does nothing
  env.write(kSafeLogPop, 1);
  h.check(bench.log_count() == 0, "pop of an empty log");

  // Second burst with a pop posted in every other cycle around the writes.
  // The posted pops are back to back, three cycles each, so they fall on a
  // write cycle at some offset whatever the picker latency.
  for (unsigned c = 0; c < kNumCores; ++c) env.write(safe_core(c), 8);
  h.step(4);
  for (unsigned c = 0; c < kNumCores; ++c) bench.clk_ack_arm[c] = true;
  h.step(4);
  std::vector<std::shared_ptr<ApbTransfer>> pops;
  for (unsigned k = 0; k < 24; ++k) {
    ApbTransfer pop;
    pop.write = true;
    pop.addr = kSafeLogPop;
    pop.wdata = 1;
    pops.push_back(h.apb_post(pop));
  }
  h.step_until([&] { return h.apb_idle(); }, 2000);
  h.step(kNumCores + 64);
  const uint32_t left = bench.log_count();
  const uint32_t dropped = env.read(kSafeLogOverflow) & 0xFFFF;
  const std::vector<LogEntry> rest = bench.drain();
  h.note("second burst: %u left, %u dropped, %u pops posted", left, dropped, unsigned(pops.size()));
  h.check(rest.size() == left, "count matches the entries read");
  h.check(left + dropped <= kNumCores, "no entry made up: %u + %u of %u", left, dropped, kNumCores);
  h.check(left + dropped + 24 >= kNumCores, "entries lost only to pops: %u + %u + 24 of %u", left, dropped,
          kNumCores);
  for (size_t k = 1; k < rest.size(); ++k) {
    h.check(rest[k].index > rest[k - 1].index, "entries in core order");
  }
  return bench.finish();
}

// SHORT CAPPING AND METERING WITH ONE RAIL SILENT
// Rail 0's regulator never acknowledges. The package limit must still hold
// with the rest of the die, and the other rails' meter must stay within 3%
// of the plant's rail energy.
int safe_capping_silent_rail(const TestArgs& args) {
  SafeBench bench(args);
  TopEnv& env = bench.env;
  Harness& h = bench.h;
  TopConfig& cfg = env.cfg;
  cfg.ctrl = kEnBlock | kEnDroop | kEnTherm | kEnPmeter | kEnCal | kEnLimit | kEnAlloc | kEnVfseq;
  // Timeouts of the capping run, so that only the silent rail times out on
  // the long voltage moves of a climb to full demand
  cfg.vr_timeout = 0x4000;
  cfg.clk_timeout = 0x1000;
  const double limit = 150000.0;
  cfg.sust_limit = static_cast<uint32_t>(limit);
  cfg.burst_limit = static_cast<uint32_t>(1.2 * limit);
  cfg.trim_range = static_cast<uint32_t>(0.02 * limit);
  cfg.request.assign(kNumCores, 164);
  cfg.floor.assign(kNumCores, 40);
  cfg.temp_limit.assign(kNumCores, 960);
  if (!bench.start()) return bench.finish();
  Workload heavy;
  if (!env.load_workload("vector", heavy)) return bench.finish();
  for (unsigned c = 0; c < kNumCores; ++c) {
    env.plant->set_core_workload(c, &heavy);
    h.step(32);
  }
  env.plant->set_workload(&heavy);

  // Rail 0 falls silent on its next request
  env.plant->set_vr_agent(0, VrAgent::kNeverAck);
  h.check(h.step_until([&] { return (env.read(safe_rail(0)) & 1) != 0; }, 400000), "rail 0 timed out");
  const unsigned settle_intervals = 100, measure = 100;
  for (unsigned n = 0; n < settle_intervals; ++n) next_interval(h);

  std::vector<double> power;
  double worst_meter = 0;
  for (unsigned n = 0; n < measure; ++n) {
    next_interval(h);
    power.push_back(env.plant->intervals().back().pkg_nj);
    const auto& records = env.plant->intervals();
    if (records.size() < 2) continue;
    for (unsigned r = 1; r < kNumRails; ++r) {
      const double estimate = env.read(LM_PM_RAIL_POWER(r)) & 0xFFFFFF;
      const double truth = records[records.size() - 2].rail_nj[r];
      worst_meter = std::max(worst_meter, std::fabs(estimate - truth) / truth);
    }
  }
  const Settling result = settle(power, limit, 0.02 * limit, 0.02 * limit);
  char line[160];
  std::snprintf(line, sizeof line, "silent rail 0: mean package power %.0f nJ (limit %.0f), worst rail meter error %.2f%%",
                result.mean, limit, 100.0 * worst_meter);
  env.report(line);
  h.check(std::fabs(result.mean - limit) <= 0.02 * limit, "package power within 2%% of the limit (%.0f)",
          result.mean);
  h.check(worst_meter <= 0.03, "rails 1 to %u metered within 3%% (%.2f%%)", kNumRails - 1, 100.0 * worst_meter);
  bench.check_rail_held(0, "rail 0 silent");
  return bench.finish();
}

// DR-7: TABLE COMMIT DURING A VOLTAGE DECREASE, REGULATOR SILENT AND LATE
// Rail 1 never acknowledges and rail 2 acknowledges after the timeout, while
// every rail lowers its voltage. A table needing 6 more codes at every point
// is committed during the decrease. A strict invariant runs on every cycle
// with the table in use, taken to change when table_pending falls.
int safe_dr7(const TestArgs& args) {
  SafeBench bench(args);
  TopEnv& env = bench.env;
  Harness& h = bench.h;
  // The climb to 140 and the decrease to 60 move the rails by 50 codes or
  // more, longer than the short timeouts of the other tests
  env.cfg.vr_timeout = 0x4000;
  env.cfg.clk_timeout = 0x1000;
  if (!bench.start()) return bench.finish();
  env.set_requests(std::vector<uint32_t>(kNumCores, 140));
  h.check(env.wait_settled(300000), "settled at ratio 140");

  std::vector<VfTable> in_use = env.cfg.tables;
  uint64_t strict_violations = 0;
  const int strict = h.add_callback(Stage::kChecker, [&](Harness& hh) {
    for (unsigned c = 0; c < kNumCores; ++c) {
      const unsigned r = rail_of_core(c);
      const uint32_t fmax = in_use[r].fmax(env.checker->safe_code(r), hh.in().fuse_lm_vf_offset[r]);
      if (env.checker->exposure(c) > fmax) {
        if (strict_violations++ < 4) {
          hh.check(false, "core %u exposure %u above fmax %u of the table in use on rail %u", c,
                   env.checker->exposure(c), fmax, r);
        }
      }
    }
  });

  const unsigned never = kNumRails > 1 ? 1 : 0, late = kNumRails > 2 ? 2 : 0;
  env.plant->set_vr_agent(never, VrAgent::kNeverAck);
  env.plant->set_vr_agent(late, VrAgent::kLateAck, env.cfg.vr_timeout + 1500);
  env.set_requests(std::vector<uint32_t>(kNumCores, 60));
  const bool decreasing = h.step_until(
      [&] { return h.out().lm_vr_req[0] && h.out().lm_vr_code[0] < env.checker->acked_code(0); }, 200000);
  h.check(decreasing, "voltage decrease open on rail 0");

  TopConfig raised = env.cfg;
  for (unsigned r = 0; r < kNumRails; ++r) {
    for (unsigned p = 0; p < 32; ++p) raised.tables[r].vcode[p] = std::min<uint32_t>(raised.tables[r].vcode[p] + 6, 255);
    for (unsigned p = 0; p < 32; ++p) {
      env.write(LM_VF_TABLE(r, p), raised.tables[r].ratio[p] | (raised.tables[r].vcode[p] << 8));
    }
  }
  env.commit();
  h.check(h.out().lm_vr_req[0] != 0, "rail 0 decrease still open at the apply");

  // Follow the adoption of every rail
  std::vector<bool> adopted(kNumRails, false);
  const uint64_t stop = h.cycle() + 3 * env.cfg.vr_timeout;
  while (h.cycle() < stop) {
    for (unsigned r = 0; r < kNumRails; ++r) {
      if (adopted[r]) continue;
      if ((env.read(LM_RAIL_FLAGS(r)) & (1u << 5)) == 0) {
        adopted[r] = true;
        in_use[r] = raised.tables[r];
        h.note("rail %u adopted the new table, code %u", r, env.checker->acked_code(r));
      }
    }
    h.step(16);
  }
  for (unsigned r = 0; r < kNumRails; ++r) {
    if (r == never && never != 0) continue;
    h.check(adopted[r], "rail %u adopted the new table", r);
  }
  h.check(env.read(safe_rail(never)) & 1, "VR_TIMEOUT recorded on rail %u", never);
  if (late != never) h.check(env.read(safe_rail(late)) & 1, "VR_TIMEOUT recorded on rail %u", late);
  h.remove_callback(strict);
  h.check(strict_violations == 0, "strict invariant held (%llu)", static_cast<unsigned long long>(strict_violations));
  return bench.finish();
}

// RESET IN MID-TRAFFIC WITH FAULTS ACTIVE
// A regulator fault and a thermal fault are active and logged when the block
// is reset. Every record, the log and the overflow count must be clear after
// it, and an access in the first cycle after reset must complete.
int safe_reset(const TestArgs& args) {
  SafeBench bench(args);
  TopEnv& env = bench.env;
  Harness& h = bench.h;
  if (!bench.start()) return bench.finish();
  bench.settle(100);
  env.plant->set_vr_agent(0, VrAgent::kNeverAck);
  bench.therm_hold[3 % kNumCores] = 1020;
  env.set_requests(requests_for_rail(0, 140, 120));
  h.check(h.step_until([&] { return (env.read(safe_rail(0)) & 1) != 0; }, env.cfg.vr_timeout + 4000),
          "VR_TIMEOUT recorded before the reset");
  h.check(bench.log_count() >= 1, "log not empty before the reset");

  env.plant->set_vr_agent(0, VrAgent::kLateAck, 100);
  bench.therm_hold[3 % kNumCores] = 0;
  h.set_reset(true);
  h.step(16);
  h.set_reset(false);
  ApbTransfer first;
  first.addr = safe_rail(0);
  auto record = h.apb_post(first);
  const uint64_t release = h.cycle();
  h.step_until([&] { return record->done; }, 200);
  h.check(record->done && !record->aborted && !record->error && record->rdata == 0,
          "SAFE_RAIL(0) read in the first cycle after reset returns 0 (0x%08x)", record->rdata);
  h.check(record->setup_cycle == release, "setup in the first cycle after reset");
  h.check(bench.log_count() == 0, "log empty after reset");
  h.check((env.read(kSafeLogOverflow) & 0xFFFF) == 0, "overflow clear after reset");
  h.check(env.read(kSafePkgReg) == 0, "package record clear after reset");
  for (unsigned c = 0; c < kNumCores; ++c) h.check(env.read(safe_core(c)) == 0, "core %u record clear", c);

  // Bring the block back with the supervisor on
  env.cfg.ctrl &= ~kEnSafe;
  env.program(env.cfg);
  env.commit();
  h.check(env.wait_protection_off(300000), "bring-up finished after the reset");
  env.cfg.ctrl |= kEnSafe;
  env.write(LM_CTRL, env.cfg.ctrl);
  env.commit();
  h.check(env.wait_settled(400000), "targets reached after the reset");
  h.check(bench.log_count() == 0, "no fault after the reset");
  return bench.finish();
}


// WAKE WAIT BOUND VIOLATED
// An apply that lowers the wait bound under waiting requests violates it on
// every rail. Every rail goes to fail-safe. A record cleared before the
// violation is cleared in lm_didt is raised again, and after DIDT_CLR the
// clear takes the rails out of fail-safe.
int safe_wake_bound(const TestArgs& args) {
  SafeBench bench(args);
  TopEnv& env = bench.env;
  Harness& h = bench.h;
  WakeChecker checker(h);
  WakeTraffic traffic(h, args.seed);
  env.cfg.ctrl = kEnBlock | kEnDroop | kEnVfseq | kEnAlloc | kEnDidt;
  if (!bench.start()) return bench.finish();

  WakeBucket slow;
  slow.cost[0] = slow.cost[1] = 48;
  slow.refill = 1;
  slow.capacity = 48;
  slow.wait_bound = legal_bound(slow);
  apply_bucket(env, checker, slow);
  traffic.raise_all();
  h.step(50);
  for (unsigned r = 0; r < kNumRails; ++r) h.check(env.read(safe_rail(r)) == 0, "rail %u without record", r);

  WakeBucket fast;
  fast.cost[0] = fast.cost[1] = 48;
  fast.refill = 16;
  fast.capacity = 63;
  fast.wait_bound = legal_bound(fast);
  checker.set_wait_check(false);
  apply_bucket(env, checker, fast);
  h.step(8);
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.check((env.read(safe_rail(r)) & (kFailsafeBit | 8)) == (kFailsafeBit | 8),
            "WAKE_BOUND recorded on rail %u, rail in fail-safe", r);
  }
  h.check(env.read(LM_IRQ_STATUS) & kIrqFailsafe, "FAILSAFE interrupt");
  h.check(h.step_until([&] { return traffic.all_granted(); }, 4000), "every request granted");
  h.step(3 * env.cfg.clk_timeout);
  for (unsigned r = 0; r < kNumRails; ++r) bench.check_rail_held(r, "wait bound violated");
  std::vector<LogEntry> entries = bench.drain();
  bench.show(entries);
  h.check(entries.size() == kNumRails, "one entry per rail (%zu)", entries.size());
  for (size_t k = 0; k < entries.size() && k < kNumRails; ++k) {
    h.check(entries[k].code == kWakeBound && entries[k].index == k, "entry %zu is WAKE_BOUND of rail %zu", k, k);
  }

  // Clear before DIDT_CLR: raised again
  env.write(safe_rail(0), 8);
  h.step(4);
  h.check(env.read(safe_rail(0)) & 8, "raised again while lm_didt holds its flag");
  h.check(env.read(safe_rail(0)) & kFailsafeBit, "rail 0 still in fail-safe");
  entries = bench.drain();
  h.check(entries.size() == 1 && bench.find(entries, kWakeBound, 0), "logged again");

  // DIDT_CLR, then the clears end the fail-safe
  traffic.drop_all();
  h.step(20);
  env.write(LM_DIDT_CLR, 0xFFFF);
  h.step(4);
  for (unsigned r = 0; r < kNumRails; ++r) env.write(safe_rail(r), 8);
  h.step(8);
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.check(env.read(safe_rail(r)) == 0, "rail %u cleared and out of fail-safe", r);
  }
  for (unsigned c = 0; c < kNumCores; ++c) {
    h.check((env.read(safe_core(c)) & kFailsafeBit) == 0, "core %u out of fail-safe", c);
  }
  h.check(bench.log_count() == 0, "no entry after the clears");
  return bench.finish();
}


// SUPERVISION REGISTERS
// Reset values, access rules and LOCK, with the supervisor disabled.
int safe_regs(const TestArgs& args) {
  SafeBench bench(args);
  TopEnv& env = bench.env;
  Harness& h = bench.h;
  env.start(env.cfg.boot_vcode, 40);
  bool error = false;
  auto read_ok = [&](uint32_t addr, uint32_t expected, const char* name) {
    const uint32_t value = h.apb_read(addr, &error);
    h.check(!error && value == expected, "%s reads 0x%08x without error (0x%08x, error %d)", name, expected, value,
            error);
  };
  read_ok(safe_core(0), 0, "SAFE_CORE(0)");
  read_ok(safe_core(kNumCores - 1), 0, "SAFE_CORE(last)");
  read_ok(safe_rail(kNumRails - 1), 0, "SAFE_RAIL(last)");
  read_ok(kSafePkgReg, 0, "SAFE_PKG");
  read_ok(kSafeLogStamp, 0, "SAFE_LOG_STAMP");
  read_ok(kSafeLogEntry, 0, "SAFE_LOG_ENTRY");
  read_ok(kSafeLogPop, 0, "SAFE_LOG_POP");
  read_ok(kSafeLogOverflow, 0, "SAFE_LOG_OVERFLOW");

  // Elements beyond the size and the read-only log words
  if (kNumCores < 64) {
    h.apb_read(safe_core(kNumCores), &error);
    h.check(error, "SAFE_CORE(NUM_CORES) is not a register");
  }
  if (kNumRails < 8) {
    h.apb_read(safe_rail(kNumRails), &error);
    h.check(error, "SAFE_RAIL(NUM_RAILS) is not a register");
  }
  h.check(h.apb_write(kSafeLogStamp, 1), "write to SAFE_LOG_STAMP refused");
  h.check(h.apb_write(kSafeLogEntry, 1), "write to SAFE_LOG_ENTRY refused");
  h.check(h.apb_write(safe_core(0), 0xF, 0x3), "partial strobe refused");

  // W1C with the read-only bit, pop and overflow clear need no error
  h.check(!h.apb_write(safe_core(0), 0xFFFFFFFFu), "SAFE_CORE(0) write of ones accepted");
  h.check(!h.apb_write(safe_rail(0), 0xFFFFFFFFu), "SAFE_RAIL(0) write of ones accepted");
  h.check(!h.apb_write(kSafePkgReg, 0xFFFFFFFFu), "SAFE_PKG write of ones accepted");
  h.check(!h.apb_write(kSafeLogPop, 1), "pop of an empty log accepted");
  h.check(!h.apb_write(kSafeLogOverflow, 0x1234), "SAFE_LOG_OVERFLOW write accepted");
  read_ok(safe_core(0), 0, "SAFE_CORE(0) after the write");
  read_ok(kSafeLogEntry, 0, "SAFE_LOG_ENTRY after the pop");

  // Interrupt enables are 20 bits wide, the alert trip being source 19
  env.write(LM_IRQ_ENABLE, 0xFFFFFFFFu);
  read_ok(LM_IRQ_ENABLE, 0xFFFFF, "IRQ_ENABLE");
  env.write(LM_IRQ_ENABLE, 0);

  // LOCK covers SAFE and not the supervision registers
  env.write(LM_LOCK, 1);
  h.check(h.apb_write(LM_SAFE, env.cfg.failsafe_ratio), "SAFE write refused under LOCK");
  h.check(!h.apb_write(safe_core(1), 0xF), "SAFE_CORE write accepted under LOCK");
  h.check(!h.apb_write(kSafeLogPop, 1), "pop accepted under LOCK");
  h.check(!h.apb_write(kSafeLogOverflow, 0), "overflow clear accepted under LOCK");
  return bench.finish();
}

RegisterTest register_vr_timeout("safe_vr_timeout", safe_vr_timeout);
RegisterTest register_clk_timeout("safe_clk_timeout", safe_clk_timeout);
RegisterTest register_tel_stale("safe_tel_stale", safe_tel_stale);
RegisterTest register_therm("safe_therm", safe_therm);
RegisterTest register_blind("safe_blind", safe_blind);
RegisterTest register_unexpected_ack("safe_unexpected_ack", safe_unexpected_ack);
RegisterTest register_raise_again("safe_raise_again", safe_raise_again);
RegisterTest register_log_overflow("safe_log_overflow", safe_log_overflow);
RegisterTest register_capping_silent_rail("safe_capping_silent_rail", safe_capping_silent_rail);
RegisterTest register_dr7("safe_dr7", safe_dr7);
RegisterTest register_reset("safe_reset", safe_reset);
RegisterTest register_wake_bound("safe_wake_bound", safe_wake_bound);
RegisterTest register_regs("safe_regs", safe_regs);

}  // namespace
}  // namespace lm
