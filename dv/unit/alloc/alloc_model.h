#pragma once

#include <algorithm>
#include <cstdint>
#include <vector>

namespace loops {

struct AllocResult {
  std::vector<uint32_t> target;
  uint32_t level = 0;
  uint32_t sum = 0;
  bool infeasible = false;
  bool bisected = false;  // the last row of the case table applied
};

class AllocModel {
 public:
  explicit AllocModel(int cores) : cores_(cores) {}

  // alert_cap empty means no core is capped by an alert (all ones).
  AllocResult pass(bool enabled, uint32_t budget, const std::vector<uint32_t>& cap,
                   const std::vector<uint32_t>& weight, const std::vector<uint32_t>& floor,
                   const std::vector<uint32_t>& alert_cap = {}) const {
    AllocResult r;
    r.target.assign(cores_, 0);
    std::vector<uint32_t> lo(cores_), hi(cores_);
    for (int c = 0; c < cores_; ++c) {
      hi[c] = alert_cap.empty() ? cap[c] : std::min(cap[c], alert_cap[c]);
      lo[c] = std::min(floor[c], hi[c]);
    }
    if (!enabled) {
      r.target = hi;
      r.sum = total(r.target);
      return r;
    }
    const uint32_t sum_lo = total(lo);
    const uint32_t sum_hi = total(hi);
    if (sum_lo > budget) {
      r.target = lo;
      r.infeasible = true;
    } else if (sum_hi <= budget) {
      r.target = hi;
      r.level = 0xffff;
    } else {
      uint32_t level = 0;
      for (int bit = 15; bit >= 0; --bit) {
        const uint32_t trial = level | (1u << bit);
        if (total(shares(trial, weight, lo, hi)) <= budget) level = trial;
      }
      r.target = shares(level, weight, lo, hi);
      r.level = level;
      r.bisected = true;
    }
    r.sum = total(r.target);
    return r;
  }

  std::vector<uint32_t> shares(uint32_t level, const std::vector<uint32_t>& weight,
                               const std::vector<uint32_t>& lo,
                               const std::vector<uint32_t>& hi) const {
    std::vector<uint32_t> t(cores_);
    for (int c = 0; c < cores_; ++c) {
      const uint32_t share = (weight[c] * level) >> 8;
      t[c] = std::min(std::max(share, lo[c]), hi[c]);
    }
    return t;
  }

  static uint32_t total(const std::vector<uint32_t>& v) {
    uint32_t s = 0;
    for (uint32_t x : v) s += x;
    return s;
  }

 private:
  int cores_;
};

}  // namespace loops
