// Limit loop model: sustained cascade, burst, current and thermal loops.
#include <algorithm>

#include "lm_model_impl.h"

namespace lm {

namespace {
int64_t sat16(int64_t value) { return sat_s(value, 16); }
int64_t sat24(int64_t value) { return sat_s(value, 24); }
int64_t sat34(int64_t value) { return sat_s(value, 34); }
}  // namespace

void limit_model::reset(const model_size& size, const config& cfg) {
  (void)cfg;
  size_ = size;
  pub = limit_pub();
  pub.cap.assign(size.cores, 0);
  pub.rail_ceil.assign(size.rails, 0);
  pub.therm_ceil.assign(size.cores, 0);
  clear_states();
}

void limit_model::clear_states() {
  sust_ = loop{int64_t(65535) << 16, 0, false, false};
  burst_ = loop{int64_t(65535) << 16, 0, false, false};
  curr_.assign(size_.rails, loop{int64_t(255) << 16, 0, false, false});
  curr_last_.assign(size_.rails, 0);
  curr_older_.assign(size_.rails, 0);
  therm_.assign(size_.cores, loop{int64_t(255) << 16, 0, false, false});
  trim_ = 0;
  sust_ewma_ = burst_ewma_ = 0;
  primed_ = false;
  unclamped_ = false;
}

// One velocity-form PI update; returns whether the clamps left u1 unchanged
bool limit_model::update(loop& state, int64_t measure, int64_t setpoint, uint32_t kp, uint32_t ki,
                         int64_t applied, int64_t margin, int64_t range, bool first, bool deadband,
                         bool bounded) {
  // Rise bound of 1/8 of the setpoint except on the thermal loops. The
  // current loop's dead band, 1/64 of the setpoint below it and 1/128 above,
  // does not hold a loop that left it above the setpoint, until its error is
  // within 1/256. A current loop more than 1/4 of its setpoint below it
  // approaches its band, integrating half its distance to the lower band edge,
  // until it is inside the band.
  const int64_t error = setpoint - measure;
  const int64_t rise = bounded && setpoint > 0 ? setpoint >> 3 : error;
  const int64_t band = deadband && setpoint > 0 ? setpoint >> 6 : 0;
  const int64_t band_above = deadband && setpoint > 0 ? setpoint >> 7 : 0;
  const int64_t settle = deadband && setpoint > 0 ? setpoint >> 8 : 0;
  const int64_t far = deadband && setpoint > 0 ? setpoint >> 2 : error;
  const int64_t rise_error = deadband ? (error - band) >> 1 : error;
  const bool chasing = state.chase && error < -settle;
  const bool approaching = deadband && error >= band && (state.approach || error > far);
  const bool inside = error < band && error > -band_above;
  int64_t e = 0;
  if (!inside || chasing) {
    if (error < band) {
      e = sat24(error);
    } else {
      e = sat24(std::min(approaching ? rise_error : error, rise));
    }
  }
  const int64_t dm = first ? 0 : sat24(measure - state.m_prev);
  const int64_t u1 = state.u + sat34(int64_t(ki) * e) - sat34(int64_t(kp) * dm);
  const int64_t u2 = clamp64(u1, (applied - margin) * 65536, (applied + margin) * 65536);
  const int64_t u3 = clamp64(u2, 0, range * 65536);
  state.u = u3;
  state.m_prev = measure;
  state.chase = deadband && e < 0;
  state.approach = approaching;
  return u3 == u1;
}

// Burst setpoint: close 1/32 of the window's headroom per interval
int64_t limit_model::burst_setpoint(const limit_cfg& lim) const {
  const int64_t window = burst_ewma_ >> 20;
  const int64_t headroom = int64_t(lim.burst_limit) - window;
  const int shift = std::max(int(lim.burst_shift) - 5, 0);
  return clamp64(window + headroom * (int64_t(1) << shift), 0, (int64_t(1) << 24) - 1);
}

void limit_model::start_pass(const config& cfg, bool applied, const pmeter_pub& power,
                             const therm_pub& therm, const alloc_pub& alloc, const valert_pub& alert) {
  if (!(cfg.ctrl.en_block && cfg.ctrl.en_limit)) {
    clear_states();
    return;
  }
  const limit_cfg& lim = cfg.limit;
  const bool first = !primed_;
  const int64_t pkg = power.pkg_power;

  // Windows
  if (first) {
    sust_ewma_ = pkg << 20;
    burst_ewma_ = pkg << 20;
  } else {
    sust_ewma_ += ((pkg << 20) - sust_ewma_) >> lim.sust_shift;
    burst_ewma_ += ((pkg << 20) - burst_ewma_) >> lim.burst_shift;
  }

  // Trim
  const int64_t error_trim = sat16(int64_t(lim.sust_limit) - (sust_ewma_ >> 20));
  if (unclamped_ && !applied && !first) trim_ += (int64_t(lim.trim_ki) * error_trim) >> 16;
  trim_ = clamp64(trim_, -int64_t(lim.trim_range), int64_t(lim.trim_range));

  // Thermal loops
  for (int c = 0; c < size_.cores; c++) {
    update(therm_[c], therm.temp[c], int64_t(lim.temp_limit[c]) * 16, lim.therm_kp, lim.therm_ki,
           alloc.target[c], lim.aw_margin, 255, first, false, false);
  }

  // Current loops
  const int per_rail = size_.cores_per_rail();
  for (int r = 0; r < size_.rails; r++) {
    const int64_t sample = power.rail_curr[r];
    const int64_t measure = first ? sample : std::min({sample, curr_last_[r], curr_older_[r]});
    curr_older_[r] = first ? sample : curr_last_[r];
    curr_last_[r] = sample;
    if (power.tel_stale[r]) {
      curr_[r].u = int64_t(cfg.safe.failsafe_ratio) << 16;
      curr_[r].m_prev = sample;
      curr_[r].chase = false;
      curr_[r].approach = false;
      continue;
    }

    // Alert reload: the ceiling drops to the published value and never rises
    const int64_t alert_ceiling = alert.ceiling[r];
    if (alert.reload[r]) {
      if ((curr_[r].u >> 16) > alert_ceiling) {
        curr_[r].u = alert_ceiling << 16;
        curr_[r].chase = false;
        curr_[r].approach = false;
      }
      curr_[r].m_prev = measure;
      continue;
    }

    // Through trip and hold the window is centred on the reloaded ceiling,
    // and the state may fall but not rise, because throttled telemetry
    // understates the load
    if (alert.freeze[r]) {
      const int64_t before = curr_[r].u;
      update(curr_[r], measure, lim.curr_limit[r], lim.curr_kp, lim.curr_ki, alert_ceiling, lim.aw_margin, 255,
             first, true, true);
      curr_[r].u = std::min(curr_[r].u, before);
      continue;
    }

    int64_t highest = 0;
    for (int c = r * per_rail; c < (r + 1) * per_rail; c++) highest = std::max<int64_t>(highest, alloc.target[c]);
    update(curr_[r], measure, lim.curr_limit[r], lim.curr_kp, lim.curr_ki, highest, lim.aw_margin, 255,
           first, true, true);
  }

  // Package loops
  const int64_t margin = std::min<int64_t>(int64_t(lim.aw_margin) * size_.cores, 65535);
  update(burst_, pkg, burst_setpoint(lim), lim.burst_kp, lim.burst_ki, alloc.sum, margin, lim.pkg_max,
         first, false, true);
  unclamped_ = update(sust_, pkg, int64_t(lim.sust_limit) + trim_, lim.sust_kp, lim.sust_ki, alloc.sum,
                      margin, lim.pkg_max, first, false, true);
  primed_ = true;
}

void limit_model::publish(const config& cfg) {
  const limit_cfg& lim = cfg.limit;
  pub.sust_budget = uint32_t(sust_.u >> 16);
  pub.burst_budget = uint32_t(burst_.u >> 16);
  pub.budget = std::min({pub.sust_budget, pub.burst_budget, lim.pkg_max});
  for (int r = 0; r < size_.rails; r++) pub.rail_ceil[r] = uint32_t(curr_[r].u >> 16);
  for (int c = 0; c < size_.cores; c++) {
    pub.therm_ceil[c] = uint32_t(therm_[c].u >> 16);
    pub.cap[c] = std::min({pub.therm_ceil[c], pub.rail_ceil[size_.rail_of(c)], lim.core_max[c], lim.request[c]});
  }
  pub.trim = trim_;
  pub.sust_ewma = uint32_t(sust_ewma_ >> 20);
  pub.burst_ewma = uint32_t(burst_ewma_ >> 20);
}

}  // namespace lm
