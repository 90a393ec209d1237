// Allocator model: water-filling of the package budget by bisection.
#include <algorithm>

#include "lm_model_impl.h"

namespace lm {

void alloc_model::reset(const model_size& size) {
  size_ = size;
  pub = alloc_pub();
  pub.target.assign(size.cores, 0);
  pass_ = pub;
}

alloc_pub alloc_model::fill(const model_size& size, const std::vector<uint32_t>& weight,
                            const std::vector<uint32_t>& lo, const std::vector<uint32_t>& hi,
                            uint32_t budget) {
  alloc_pub result;
  result.target.assign(size.cores, 0);
  uint64_t lo_sum = 0;
  uint64_t hi_sum = 0;
  for (int c = 0; c < size.cores; c++) {
    lo_sum += lo[c];
    hi_sum += hi[c];
  }
  auto share = [&](int c, uint32_t level) {
    const int64_t raw = int64_t((uint64_t(weight[c]) * level) >> 8);
    return uint32_t(clamp64(raw, lo[c], hi[c]));
  };

  if (lo_sum > budget) {
    result.target = lo;
    result.level = 0;
    result.infeasible = true;
  } else if (hi_sum <= budget) {
    result.target = hi;
    result.level = 65535;
  } else {
    uint32_t level = 0;
    for (int bit = 15; bit >= 0; bit--) {
      const uint32_t trial = level | (1u << bit);
      uint64_t sum = 0;
      for (int c = 0; c < size.cores; c++) sum += share(c, trial);
      if (sum <= budget) level = trial;
    }
    for (int c = 0; c < size.cores; c++) result.target[c] = share(c, level);
    result.level = level;
  }
  uint64_t sum = 0;
  for (int c = 0; c < size.cores; c++) sum += result.target[c];
  result.sum = uint32_t(sum & 0xffff);
  return result;
}

// The alert cap bounds a core like the limit's cap, so it wins over the floor
void alloc_model::start_pass(const config& cfg, const limit_pub& limit, const valert_pub& alert) {
  std::vector<uint32_t> lo(size_.cores), hi(size_.cores);
  for (int c = 0; c < size_.cores; c++) {
    hi[c] = std::min(limit.cap[c], alert.cap[c]);
    lo[c] = std::min(cfg.alloc.floor[c], hi[c]);
  }
  if (!(cfg.ctrl.en_block && cfg.ctrl.en_alloc)) {
    pass_ = alloc_pub();
    pass_.target = hi;
    uint64_t sum = 0;
    for (int c = 0; c < size_.cores; c++) sum += hi[c];
    pass_.sum = uint32_t(sum & 0xffff);
    return;
  }
  pass_ = fill(size_, cfg.alloc.weight, lo, hi, limit.budget);
}

void alloc_model::publish() { pub = pass_; }

}  // namespace lm
