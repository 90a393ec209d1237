// Bench of the regulator alert tests at the top level.
#include "top_alert_bench.h"

#include <cstdio>

#include "top_loops.h"

namespace lm {

std::vector<uint32_t> rail_requests(unsigned rail, uint32_t on_rail, uint32_t others) {
  std::vector<uint32_t> request(kNumCores, others);
  for (unsigned c = first_core(rail); c < first_core(rail) + kCoresPerRail; ++c) request[c] = on_rail;
  return request;
}

unsigned first_core(unsigned rail) { return rail * kCoresPerRail; }

AlertBench::AlertBench(const TestArgs& args) : env(args), h(env.h) {
  if (env.reference) env.reference->set_mismatch_limit(1 << 16);
  env.cfg.vr_timeout = 6000;
  env.cfg.clk_timeout = 2000;
  env.cfg.sust_limit = kLimitsLifted;
  env.cfg.burst_limit = kLimitsLifted;
  env.cfg.floor.assign(kNumCores, 40);
  h.set_alert_seed(args.seed);
  for (unsigned r = 0; r < kNumRails; ++r) force(r, false);
}

void AlertBench::program_alert() {
  env.write(kAlertEnableReg, alert.enable);
  env.write(kAlertResponseReg, alert.response());
  env.write(kAlertHoldReg, alert.hold);
  env.write(kAlertTimeoutReg, alert.timeout());
}

// The writes start just after a tick, so that none of them lands in the
// cycles before the apply's tick that would defer it.
uint32_t AlertBench::apply_alert(bool expect_taken) {
  h.step_to_tick();
  program_alert();
  return env.commit(expect_taken);
}

void AlertBench::enable_safe() {
  env.cfg.ctrl |= kEnSafeBit;
  env.write(LM_CTRL, env.cfg.ctrl);
  env.commit();
  const std::vector<FaultEntry> entries = drain_log();
  h.check(entries.empty(), "fault log empty once the supervisor is enabled (%zu)", entries.size());
}

bool AlertBench::start(uint32_t ctrl) {
  env.start(env.cfg.boot_vcode, lo(0));
  env.cfg.ctrl = ctrl;
  env.program(env.cfg);
  program_alert();
  env.commit();
  watch();
  const bool off = env.wait_protection_off(200000);
  h.check(off, "reset protection ended after bring-up");
  return off;
}

bool AlertBench::settle(const std::vector<uint32_t>& request) {
  env.set_requests(request);
  return h.check(env.wait_settled(400000), "settled at the requested ratios");
}

bool AlertBench::settle_all(uint32_t ratio) { return settle(std::vector<uint32_t>(kNumCores, ratio)); }

uint64_t AlertBench::wait_throttled(unsigned rail, uint64_t limit) {
  const bool seen = h.step_until(
      [&] {
        for (unsigned c = first_core(rail); c < first_core(rail) + kCoresPerRail; ++c) {
          if (h.out().lm_core_throttle[c] < alert.level) return false;
        }
        return true;
      },
      limit);
  return seen ? h.cycle() : 0;
}

TripWindow AlertBench::follow(unsigned rail, uint64_t limit) {
  TripWindow w;
  const uint64_t end = h.cycle() + limit;
  while (h.cycle() < end) {
    const AlertStatus s = status(rail);
    const uint64_t now = h.cycle();
    if (s.trip) {
      if (!w.tripped) w.first_trip = now;
      w.tripped = true;
      w.last_trip = now;
      continue;
    }
    if (w.tripped) w.cleared = true;
    if (s.hold) {
      w.last_hold = now;
      w.ceiling = s.ceiling;
      w.acked_in_hold = std::max(w.acked_in_hold, acked_max_now(rail));
    } else if (w.cleared && w.last_hold != 0) {
      w.hold_ended = true;
      break;
    }
  }
  return w;
}

void AlertBench::watch() {
  if (watching_) return;
  watching_ = true;
  h.add_callback(Stage::kChecker, [this](Harness&) { on_edge(); });
}

void AlertBench::on_edge() {
  const TopOutputs& out = h.out();
  AckedSample sample{h.cycle(), std::vector<uint32_t>(kNumRails, 0)};
  for (unsigned c = 0; c < kNumCores; ++c) {
    const unsigned r = rail_of_core(c);
    const bool req = out.lm_clk_req[c] != 0;
    // The plant keeps the old ratio until its acknowledge
    const uint32_t ratio = env.plant->core_ratio_settled(c);
    if (req && !req_was_[c] && out.lm_clk_ratio[c] > ratio) {
      rises_[r].push_back(Rise{h.cycle(), c, ratio, out.lm_clk_ratio[c]});
    }
    req_was_[c] = req;
    sample.max[r] = std::max(sample.max[r], ratio);
  }
  acked_history_.push_back(sample);
  while (acked_history_.size() > 64) acked_history_.pop_front();
}

std::vector<Rise> AlertBench::rises_between(unsigned rail, uint64_t first, uint64_t last) const {
  std::vector<Rise> found;
  for (const Rise& rise : rises_[rail]) {
    if (rise.cycle >= first && rise.cycle <= last) found.push_back(rise);
  }
  return found;
}

uint32_t AlertBench::acked_max(unsigned rail, uint64_t cycle) const {
  for (const AckedSample& sample : acked_history_) {
    if (sample.cycle == cycle) return sample.max[rail];
  }
  return 0;
}

uint32_t AlertBench::acked_max_now(unsigned rail) const {
  uint32_t top = 0;
  for (unsigned c = first_core(rail); c < first_core(rail) + kCoresPerRail; ++c) top = std::max(top, acked(c));
  return top;
}

uint32_t AlertBench::reloaded(unsigned rail, uint32_t acked_max_value) const {
  const uint32_t stepped = acked_max_value > alert.step ? acked_max_value - alert.step : 0;
  return std::max(stepped, lo(rail));
}

std::vector<uint32_t> AlertBench::reload_candidates(unsigned rail, uint64_t first, uint64_t last) const {
  std::vector<uint32_t> values;
  for (const AckedSample& sample : acked_history_) {
    if (sample.cycle >= first && sample.cycle <= last) values.push_back(reloaded(rail, sample.max[rail]));
  }
  return values;
}

void AlertBench::log_throttle() {
  if (throttle_logging_) return;
  throttle_logging_ = true;
  for (unsigned c = 0; c < kNumCores; ++c) throttle_log_[c].push_back(ThrottleChange{h.cycle(), h.out().lm_core_throttle[c]});
  h.add_callback(Stage::kChecker, [this](Harness& harness) {
    for (unsigned c = 0; c < kNumCores; ++c) {
      const uint32_t level = harness.out().lm_core_throttle[c];
      if (level != throttle_log_[c].back().level) throttle_log_[c].push_back(ThrottleChange{harness.cycle(), level});
    }
  });
}

AlertBench::Ramp AlertBench::ramp_after(unsigned core, uint32_t from_level, uint64_t until) const {
  Ramp ramp;
  const std::vector<ThrottleChange>& log = throttle_log_[core];
  size_t start = log.size();
  for (size_t k = log.size(); k-- > 0;) {
    if (log[k].cycle > until) continue;
    if (log[k].level >= from_level) {
      start = k;
      break;
    }
  }
  if (start == log.size()) {
    ramp.rose = true;
    return ramp;
  }
  uint32_t last = log[start].level;
  for (size_t k = start + 1; k < log.size() && log[k].cycle <= until; ++k) {
    if (log[k].level > last) ramp.rose = true;
    if (log[k].level < last) {
      ramp.steps.push_back(log[k].cycle);
      ramp.levels.push_back(log[k].level);
    }
    last = log[k].level;
  }
  return ramp;
}

void AlertBench::check_ramp(const Ramp& ramp, uint32_t from_level, const char* what) {
  const uint32_t dwell = std::max<uint32_t>(env.cfg.ramp_dwell, 1);
  h.check(!ramp.rose, "%s: throttle at the alert level and never rising during the release", what);
  h.check(ramp.steps.size() == from_level, "%s: %zu steps down from level %u, expected %u", what,
          ramp.steps.size(), from_level, from_level);
  for (size_t k = 0; k < ramp.levels.size(); ++k) {
    h.check(ramp.levels[k] + 1 + k == from_level, "%s: step %zu to level %u, expected %zu", what, k,
            ramp.levels[k], from_level - 1 - k);
    if (k == 0) continue;
    const uint64_t gap = ramp.steps[k] - ramp.steps[k - 1];
    h.check(gap == dwell, "%s: steps %llu cycles apart, expected ramp_dwell %u", what,
            static_cast<unsigned long long>(gap), dwell);
  }
}

std::vector<FaultEntry> AlertBench::drain_log() {
  std::vector<FaultEntry> entries;
  for (unsigned n = 0; n < 64; ++n) {
    const uint32_t word = env.read(kSafeLogEntryReg);
    if ((word >> 16 & 0x1F) == 0) break;
    FaultEntry entry;
    entry.code = word & 0xF;
    entry.index = word >> 8 & 0x3F;
    entry.stamp = env.read(kSafeLogStampReg);
    entries.push_back(entry);
    env.write(kSafeLogPopReg, 1);
  }
  for (const FaultEntry& entry : entries) {
    h.note("log entry code %u index %u stamp %u", entry.code, entry.index, entry.stamp);
  }
  return entries;
}

unsigned AlertBench::count(const std::vector<FaultEntry>& entries, uint32_t code, uint32_t index) {
  unsigned n = 0;
  for (const FaultEntry& entry : entries) n += entry.code == code && entry.index == index;
  return n;
}

int AlertBench::finish() {
  list_mismatches(env);
  return env.finish();
}

}  // namespace lm
