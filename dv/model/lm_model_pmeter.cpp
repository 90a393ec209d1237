// Power meter model: activity MACs, voltage scaling, leakage and gain.
#include <algorithm>

#include "lm_model_impl.h"

namespace lm {

namespace {
constexpr uint32_t kGainMin = 0x2000;
constexpr uint32_t kGainMax = 0x7fff;
uint32_t clampg(int64_t gain) { return uint32_t(clamp64(gain, kGainMin, kGainMax)); }
uint32_t sat24(uint64_t value) { return value > 0xffffff ? 0xffffff : uint32_t(value); }
}  // namespace

uint32_t pmeter_model::voltage_factor(uint32_t v, uint32_t slope, uint32_t vref) {
  const int64_t vsq = (int64_t(v) * v) >> 8;
  const int64_t s = int64_t(slope & 0x7ff) - int64_t(slope & 0x800);
  const int64_t dv = int64_t(v) - int64_t(vref) * 16;
  const int64_t law = clamp64((int64_t(1) << 15) + ((s * dv) >> 5), 0, 0xffff);
  return uint32_t(std::min<int64_t>((vsq * law) >> 15, 0xffff));
}

void pmeter_model::reset(const model_size& size, const config& cfg) {
  (void)cfg;
  size_ = size;
  pub = pmeter_pub();
  pub.core_power.assign(size.cores, 0);
  pub.rail_power.assign(size.rails, 0);
  pub.rail_curr.assign(size.rails, 0);
  pub.tel_stale.assign(size.rails, false);
  pub.gain.assign(size.rails, 0);
  tel_volt_.assign(size.rails, 0);
  tel_curr_.assign(size.rails, 0);
  tel_seen_.assign(size.rails, false);
  miss_.assign(size.rails, 0);
  gain_.assign(size.rails, 0x4000);
  diff_.assign(size.rails, 0);
  taint_.assign(size.rails, false);
  window_ = 0;
  pass_ = pass_inputs();
  pass_.started = false;
}

void pmeter_model::cycle(const config& cfg, const port_in& in) {
  (void)cfg;
  for (int r = 0; r < size_.rails; r++) {
    if (in.tel_valid[r]) {
      tel_volt_[r] = in.tel_volt[r] & 0xffff;
      tel_curr_[r] = in.tel_curr[r] & 0xffff;
      tel_seen_[r] = true;
    }
  }
}

uint32_t pmeter_model::leakage(const std::vector<uint32_t>& table, uint32_t v, uint32_t temp) {
  const uint32_t u0 = (v >> 9) & 7, fv = v & 0x1ff;
  const uint32_t t0 = (temp >> 11) & 7, ft = temp & 0x7ff;
  const uint32_t u1 = std::min<uint32_t>(u0 + 1, 7), t1 = std::min<uint32_t>(t0 + 1, 7);
  auto entry = [&](uint32_t t, uint32_t u) { return int64_t(table[t * 8 + u]); };
  const int64_t a0 = entry(t0, u0) + (((entry(t0, u1) - entry(t0, u0)) * fv) >> 9);
  const int64_t a1 = entry(t1, u0) + (((entry(t1, u1) - entry(t1, u0)) * fv) >> 9);
  return uint32_t(a0 + (((a1 - a0) * ft) >> 11));
}

void pmeter_model::start_pass(const config& cfg, const port_in& in, const std::vector<uint32_t>& vmean,
                              const therm_pub& therm) {
  (void)in;
  pass_.started = true;
  pass_.enabled = cfg.ctrl.en_block && cfg.ctrl.en_pmeter;
  pass_.cal = pass_.enabled && cfg.ctrl.en_cal;
  pass_.vmean = vmean;
  pass_.temp = therm.temp;
  pass_.volt = tel_volt_;
  pass_.curr = tel_curr_;
  pass_.stale.assign(size_.rails, false);
  for (int r = 0; r < size_.rails; r++) {
    miss_[r] = tel_seen_[r] ? 0 : std::min<uint32_t>(miss_[r] + 1, 255);
    tel_seen_[r] = false;
    pass_.stale[r] = cfg.pmeter.tel_timeout != 0 && miss_[r] >= cfg.pmeter.tel_timeout;
  }
  pass_.cfg = cfg.pmeter;
}

void pmeter_model::publish(const std::vector<std::vector<uint32_t>>& snapshot) {
  if (!pass_.started) return;
  const pmeter_cfg& cfg = pass_.cfg;
  std::vector<uint32_t> applied(size_.rails);
  for (int r = 0; r < size_.rails; r++) {
    if (!pass_.cal) {
      gain_[r] = clampg(cfg.gain_init[r]);
      diff_[r] = 0;
      taint_[r] = false;
    }
    applied[r] = gain_[r];
  }
  if (!pass_.cal) window_ = 0;

  std::vector<uint32_t> core_power(size_.cores, 0), rail_power(size_.rails, 0);
  uint32_t pkg_power = 0;
  if (pass_.enabled) {
    uint64_t pkg = 0;
    std::vector<uint64_t> rail(size_.rails, 0);
    for (int c = 0; c < size_.cores; c++) {
      const int r = size_.rail_of(c);
      uint64_t activity = 0;
      for (int e = 0; e < size_.events; e++) activity += uint64_t(cfg.coef[e]) * snapshot[c][e];
      const uint64_t v = pass_.vmean[r];
      const uint64_t vscale = voltage_factor(uint32_t(v), cfg.vlaw_slope[r], cfg.vlaw_vref[r]);
      const uint32_t dyn = sat24((activity * vscale) >> cfg.dyn_shift);
      const uint32_t leak = leakage(cfg.leak, uint32_t(v), pass_.temp[c]);
      const uint32_t energy = sat24(uint64_t(dyn) + leak);
      core_power[c] = sat24((uint64_t(energy) * applied[r]) >> 14);
      rail[r] += core_power[c];
      pkg += core_power[c];
    }
    for (int r = 0; r < size_.rails; r++) rail_power[r] = sat24(rail[r]);
    pkg_power = sat24(pkg);

    if (pass_.cal) {
      for (int r = 0; r < size_.rails; r++) {
        const int64_t tel = int64_t((uint64_t(pass_.volt[r]) * pass_.curr[r]) >> 10);
        diff_[r] += tel - int64_t(rail_power[r]);
        if (pass_.stale[r]) taint_[r] = true;
      }
      if (window_ + 1 >= (1u << cfg.cal_log2)) {
        for (int r = 0; r < size_.rails; r++) {
          if (!taint_[r]) {
            gain_[r] = clampg(int64_t(gain_[r]) + (diff_[r] >> (cfg.cal_log2 + cfg.cal_step_shift)));
          }
          diff_[r] = 0;
          taint_[r] = false;
        }
        window_ = 0;
      } else {
        window_++;
      }
    }
  }
  pub.core_power = core_power;
  pub.rail_power = rail_power;
  pub.pkg_power = pkg_power;
  pub.rail_curr = pass_.curr;
  pub.tel_stale = pass_.stale;
  pub.gain = applied;
}

}  // namespace lm
