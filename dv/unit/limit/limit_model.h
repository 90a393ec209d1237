#pragma once

#include <algorithm>
#include <cstdint>
#include <vector>

namespace loops {

struct LimitCfg {
  bool en_block = true, en_limit = true, en_alloc = true;
  uint32_t sust_limit = 0, burst_limit = 0;
  uint32_t sust_shift = 0, burst_shift = 0;
  uint32_t sust_kp = 0, sust_ki = 0, trim_ki = 0, trim_range = 0;
  uint32_t burst_kp = 0, burst_ki = 0;
  std::vector<uint32_t> curr_limit;
  uint32_t curr_kp = 0, curr_ki = 0;
  std::vector<uint32_t> temp_limit;
  uint32_t therm_kp = 0, therm_ki = 0;
  uint32_t aw_margin = 0, pkg_max = 0;
  std::vector<uint32_t> core_max, request;
  uint32_t failsafe_ratio = 0;
  std::vector<uint32_t> weight, floor;
};

struct LimitIn {
  uint32_t pkg_power = 0;
  std::vector<uint32_t> rail_curr;
  std::vector<bool> tel_stale;
  std::vector<uint32_t> temp;
  bool applied = false;
  // Alert record published at the tick that starts the pass
  std::vector<bool> reload, freeze;
  std::vector<uint32_t> ceiling;
};

struct LimitPub {
  uint32_t budget = 0, sust_budget = 0, burst_budget = 0;
  int64_t trim = 0;
  uint32_t sust_ewma = 0, burst_ewma = 0;
  std::vector<uint32_t> cap, rail_ceil, therm_ceil;
};

inline int64_t sat16(int64_t x) { return std::clamp<int64_t>(x, -32768, 32767); }
inline int64_t sat24(int64_t x) { return std::clamp<int64_t>(x, -(int64_t(1) << 23), (int64_t(1) << 23) - 1); }
inline int64_t sat_term(int64_t x) {
  return std::clamp<int64_t>(x, -(int64_t(1) << 33), (int64_t(1) << 33) - 1);
}
inline int64_t floor_shift(int64_t x, int s) {
  // Division rounding toward minus infinity, written without relying on >> of negatives.
  const int64_t d = int64_t(1) << s;
  int64_t q = x / d;
  if ((x % d) != 0 && x < 0) --q;
  return q;
}

// Write-back delay of a PI update, and the pass length given to a whole pass
constexpr int kPiDepth = 8;
constexpr int kWholePass = 1 << 30;

class LimitModel {
 public:
  LimitModel(int cores, int rails) : cores_(cores), rails_(rails) { reset(); }

  void reset() {
    therm_u_.assign(cores_, int64_t(255) << 16);
    rail_u_.assign(rails_, int64_t(255) << 16);
    burst_u_ = sust_u_ = int64_t(65535) << 16;
    therm_prev_.assign(cores_, 0);
    rail_prev_.assign(rails_, 0);
    rail_last_.assign(rails_, 0);
    rail_older_.assign(rails_, 0);
    rail_chase_.assign(rails_, false);
    rail_approach_.assign(rails_, false);
    burst_prev_ = sust_prev_ = 0;
    sust_s_ = burst_s_ = 0;
    trim_ = 0;
    primed_ = false;
    unclamped_ = false;
  }

  // One pass. A pass cut short by a tick in its cycle `cut` keeps only the
  // writes made up to and including that cycle: the windows in cycle 4, the
  // trim in cycle 8, and each loop kPiDepth cycles after its issue cycle.
  void pass(const LimitCfg& cfg, const LimitIn& in, const std::vector<uint32_t>& target,
            uint32_t alloc_sum, int cut = kWholePass) {
    if (!(cfg.en_block && cfg.en_limit)) {
      reset();
      return;
    }
    const int cpr = cores_ / rails_;
    const int64_t p = in.pkg_power;
    const int updates = cores_ + rails_ + 2;
    const int burst_issue = std::max(updates - 1, 8);
    const int sust_issue = std::max(updates, 10);
    auto kept = [&](int issue) { return issue + kPiDepth <= cut; };

    // Windows
    const int64_t sample = p << 20;
    int64_t sust_s = sust_s_, burst_s = burst_s_;
    if (!primed_) {
      sust_s = burst_s = sample;
    } else {
      sust_s += floor_shift(sample - sust_s, int(cfg.sust_shift));
      burst_s += floor_shift(sample - burst_s, int(cfg.burst_shift));
    }
    const int64_t sust_ewma = sust_s >> 20;
    const int64_t burst_ewma = burst_s >> 20;
    if (cut >= 4) {
      sust_s_ = sust_s;
      burst_s_ = burst_s;
    }

    // Trim
    const int64_t e_t = sat16(int64_t(cfg.sust_limit) - sust_ewma);
    int64_t inc = 0;
    if (unclamped_ && !in.applied) inc = floor_shift(int64_t(cfg.trim_ki) * e_t, 16);
    const int64_t trim =
        std::clamp<int64_t>(trim_ + inc, -int64_t(cfg.trim_range), cfg.trim_range);
    if (cut >= 8) trim_ = trim;

    const int64_t m_pkg = std::min<int64_t>(int64_t(cfg.aw_margin) * cores_, 65535);

    for (int c = 0; c < cores_; ++c) {
      int64_t u = therm_u_[c], prev = therm_prev_[c];
      update(u, prev, in.temp[c], int64_t(cfg.temp_limit[c]) * 16, cfg.therm_kp, cfg.therm_ki,
             target[c], cfg.aw_margin, 255, false, false);
      if (kept(c + 1)) {
        therm_u_[c] = u;
        therm_prev_[c] = prev;
      }
    }
    for (int r = 0; r < rails_; ++r) {
      // The lowest of this sample and the two before it
      const int64_t sample = in.rail_curr[r];
      const int64_t measure = primed_ ? std::min({sample, rail_last_[r], rail_older_[r]}) : sample;
      int64_t u = int64_t(cfg.failsafe_ratio) << 16, prev = sample;
      bool chase = false;
      bool approach = false;
      const bool reload = !in.reload.empty() && in.reload[r];
      const bool freeze = !in.freeze.empty() && in.freeze[r];
      const int64_t ceiling = in.ceiling.empty() ? 0 : in.ceiling[r];
      if (!in.tel_stale[r]) {
        u = rail_u_[r];
        prev = rail_prev_[r];
        chase = rail_chase_[r];
        approach = rail_approach_[r];
        if (reload) {
          // Loaded to the alert ceiling unless already at or below it, no PI update
          if ((u >> 16) > ceiling) {
            u = ceiling << 16;
            chase = false;
            approach = false;
          }
          prev = measure;
        } else {
          uint32_t high = 0;
          for (int c = r * cpr; c < (r + 1) * cpr; ++c) high = std::max(high, target[c]);
          // Frozen: window centred on the alert ceiling, and the state never rises
          const int64_t applied = freeze ? ceiling : int64_t(high);
          const int64_t old = u;
          update(u, prev, measure, cfg.curr_limit[r], cfg.curr_kp, cfg.curr_ki, applied, cfg.aw_margin,
                 255, true, true, &chase, &approach);
          if (freeze) u = std::min(u, old);
        }
      }
      if (kept(cores_ + 1 + r)) {
        rail_u_[r] = u;
        rail_prev_[r] = prev;
        rail_chase_[r] = chase;
        rail_approach_[r] = approach;
        rail_older_[r] = primed_ ? rail_last_[r] : sample;
        rail_last_[r] = sample;
      }
    }
    // Burst setpoint
    const int64_t lead = std::max<int64_t>(int64_t(cfg.burst_shift) - 5, 0);
    const int64_t headroom = int64_t(cfg.burst_limit) - burst_ewma;
    const int64_t burst_setpoint =
        std::clamp<int64_t>(burst_ewma + headroom * (int64_t(1) << lead), 0, (int64_t(1) << 24) - 1);
    int64_t bu = burst_u_, bprev = burst_prev_;
    update(bu, bprev, p, burst_setpoint, cfg.burst_kp, cfg.burst_ki, alloc_sum, m_pkg, cfg.pkg_max,
           false, true);
    if (kept(burst_issue)) {
      burst_u_ = bu;
      burst_prev_ = bprev;
    }
    int64_t su = sust_u_, sprev = sust_prev_;
    const bool unclamped = update(su, sprev, p, int64_t(cfg.sust_limit) + trim, cfg.sust_kp,
                                  cfg.sust_ki, alloc_sum, m_pkg, cfg.pkg_max, false, true);
    if (kept(sust_issue)) {
      sust_u_ = su;
      sust_prev_ = sprev;
      unclamped_ = unclamped;
      primed_ = true;
    } else if (in.applied) {
      // An apply clears the flag in the first cycle of the pass.
      unclamped_ = false;
    }
  }

  LimitPub publish(const LimitCfg& cfg) const {
    LimitPub pub;
    const int cpr = cores_ / rails_;
    pub.sust_budget = uint32_t(sust_u_ >> 16);
    pub.burst_budget = uint32_t(burst_u_ >> 16);
    pub.budget = std::min({pub.sust_budget, pub.burst_budget, cfg.pkg_max});
    pub.trim = trim_;
    pub.sust_ewma = uint32_t(sust_s_ >> 20);
    pub.burst_ewma = uint32_t(burst_s_ >> 20);
    pub.rail_ceil.resize(rails_);
    pub.therm_ceil.resize(cores_);
    pub.cap.resize(cores_);
    for (int r = 0; r < rails_; ++r) pub.rail_ceil[r] = uint32_t(rail_u_[r] >> 16);
    for (int c = 0; c < cores_; ++c) {
      pub.therm_ceil[c] = uint32_t(therm_u_[c] >> 16);
      pub.cap[c] = std::min({pub.therm_ceil[c], pub.rail_ceil[c / cpr], cfg.core_max[c], cfg.request[c]});
    }
    return pub;
  }

  bool primed() const { return primed_; }

 private:
  // Velocity-form PI, proportional on the measurement; returns true when no clamp acted.
  // A current loop passes its chase flag, set when its last integrated error
  // was negative. The flag keeps it lowering its output inside its dead band
  // (1/64 of the setpoint below it, 1/128 above) until the error is within
  // 1/256. Its approach flag, set once its error passed 1/4 of the setpoint, makes
  // it integrate half its distance to the lower band edge until it is inside
  // the band.
  bool update(int64_t& u, int64_t& prev, int64_t m, int64_t s, uint32_t kp, uint32_t ki, int64_t applied,
              int64_t margin, int64_t range, bool deadband, bool bounded, bool* chase = nullptr,
              bool* approach = nullptr) const {
    const int64_t m_prev = primed_ ? prev : m;
    const int64_t d = s - m;
    const int64_t rise = bounded && s > 0 ? floor_shift(s, 3) : d;
    const int64_t band = deadband && s > 0 ? floor_shift(s, 6) : 0;
    const int64_t band_above = deadband && s > 0 ? floor_shift(s, 7) : 0;
    const int64_t near = deadband && s > 0 ? floor_shift(s, 8) : 0;
    const int64_t q = deadband ? floor_shift(d - band, 1) : d;
    const bool chasing = chase && *chase && d < -near;
    const int64_t far = deadband && s > 0 ? floor_shift(s, 2) : d;
    const bool approaching = approach && d >= band && (*approach || d > far);
    int64_t e = 0;
    if (!(d < band && d > -band_above) || chasing) {
      e = d < band ? sat24(d) : sat24(std::min(approaching ? q : d, rise));
    }
    if (chase) *chase = e < 0;
    if (approach) *approach = approaching;
    const int64_t dm = sat24(m - m_prev);
    const int64_t u1 = u + sat_term(int64_t(ki) * e) - sat_term(int64_t(kp) * dm);
    int64_t u2 = std::clamp<int64_t>(u1, (applied - margin) * 65536, (applied + margin) * 65536);
    int64_t u3 = std::clamp<int64_t>(u2, 0, range * 65536);
    u = u3;
    prev = m;
    return u3 == u1;
  }

  int cores_, rails_;
  std::vector<int64_t> therm_u_, rail_u_, therm_prev_, rail_prev_, rail_last_, rail_older_;
  std::vector<bool> rail_chase_, rail_approach_;
  int64_t burst_u_ = 0, sust_u_ = 0, burst_prev_ = 0, sust_prev_ = 0;
  int64_t sust_s_ = 0, burst_s_ = 0, trim_ = 0;
  bool primed_ = false, unclamped_ = false;
};

}  // namespace loops
