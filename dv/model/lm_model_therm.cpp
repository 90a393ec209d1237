// Thermal intake model: filter, trip points, faults and the emergency level.
#include <algorithm>

#include "lm_model_impl.h"

namespace lm {

void therm_model::reset(const model_size& size) {
  size_ = size;
  pub = therm_pub();
  pub.temp.assign(size.cores, 0);
  pub.warn.assign(size.cores, false);
  pub.high.assign(size.cores, false);
  pub.crit.assign(size.cores, false);
  pub.fault.assign(size.cores, false);
  droop_level.assign(size.cores, 0);
  force.assign(size.cores, false);
  core_.assign(size.cores, core_state());
  code_q_.assign(size.cores, 0);
  crit_.assign(size.cores, false);
  fault_.assign(size.cores, false);
  crit_tick_.assign(size.cores, false);
  fault_tick_.assign(size.cores, false);
  fault_delay_.assign(size.cores, 0);
  pass_temp_.assign(size.cores, 0);
  pass_warn_.assign(size.cores, false);
  pass_high_.assign(size.cores, false);
}

void therm_model::cycle(const config& cfg, const std::vector<uint32_t>& code,
                        const std::vector<bool>& fault_clr) {
  const bool en = cfg.ctrl.en_block && cfg.ctrl.en_therm;
  crit_tick_ = crit_;
  fault_tick_ = fault_;
  for (int c = 0; c < size_.cores; c++) {
    bool crit = crit_[c];
    bool fault = fault_[c];
    if (!en) {
      crit = false;
      fault = false;
    } else {
      if (code_q_[c] >= cfg.therm.crit_set) crit = true;
      else if (code_q_[c] < cfg.therm.crit_clr) crit = false;
      const bool set_now = fault_delay_[c] == 1;
      if (set_now) fault = true;
      else if (fault_clr[c]) fault = false;
    }
    if (fault_delay_[c] > 0) fault_delay_[c]--;
    crit_[c] = crit;
    fault_[c] = fault;
    droop_level[c] = crit ? cfg.therm.emerg_throttle : 0;
    force[c] = crit || fault;
    code_q_[c] = code[c] & 0x3ff;
  }
}

void therm_model::start_pass(const config& cfg, const std::vector<uint32_t>& code) {
  const bool en = cfg.ctrl.en_block && cfg.ctrl.en_therm;
  const uint32_t shift = cfg.therm.filt_shift;
  for (int c = 0; c < size_.cores; c++) {
    core_state& core = core_[c];
    if (!en) {
      core = core_state();
      pass_temp_[c] = 0;
      pass_warn_[c] = false;
      pass_high_[c] = false;
      continue;
    }
    const uint32_t sample = code[c] & 0x3ff;
    const int64_t x = int64_t(sample) * 16;
    if (!core.primed) {
      core.filt = x;
      core.primed = true;
      core.same_count = 0;
    } else {
      core.filt = filter_step(core.filt, x, shift);
      core.same_count = sample == core.last_code ? std::min<uint32_t>(core.same_count + 1, 65535) : 0;
    }
    core.last_code = sample;
    auto trip = [&](bool now, uint32_t set, uint32_t clr) {
      if (core.filt >= int64_t(set) * 16) return true;
      if (core.filt < int64_t(clr) * 16) return false;
      return now;
    };
    core.warn = trip(core.warn, cfg.therm.warn_set, cfg.therm.warn_clr);
    core.high = trip(core.high, cfg.therm.high_set, cfg.therm.high_clr);
    const bool outside = sample < cfg.therm.range_lo || sample > cfg.therm.range_hi;
    const bool stuck = cfg.therm.stuck_intervals != 0 && core.same_count >= cfg.therm.stuck_intervals;
    // Core c is evaluated in cycle T+4+c, counting this tick as T
    if (outside || stuck) fault_delay_[c] = 4 + c;
    pass_temp_[c] = uint32_t(core.filt);
    pass_warn_[c] = core.warn;
    pass_high_[c] = core.high;
  }
}

// The step is taken in 64 bits, so d + r never wraps
int64_t therm_model::filter_step(int64_t filt, int64_t x, uint32_t shift) {
  const int64_t d = x - filt;
  const int64_t round = shift > 0 ? (int64_t(1) << (shift - 1)) : 0;
  return filt + ((d + round) >> shift);
}

void therm_model::publish() {
  pub.temp = pass_temp_;
  pub.warn = pass_warn_;
  pub.high = pass_high_;
  pub.crit = crit_tick_;
  pub.fault = fault_tick_;
}

}  // namespace lm
