// Wake scheduler model: input flops, age order, token buckets and grants.
#include <algorithm>

#include "lm_model_impl.h"

namespace lm {

namespace {
constexpr uint32_t kWaitMax = 1023;
}  // namespace

void didt_model::reset(const model_size& size) {
  size_ = size;
  stat = didt_stat();
  stat.tokens.assign(size.rails, 0);
  stat.worst_wait.assign(size.rails, 0);
  stat.grants.assign(size.rails, 0);
  stat.violation.assign(size.rails, false);
  violation_q.assign(size.rails, false);
  grant_q.assign(size.cores, 0);

  req_.assign(2 * size.cores, requester());
  tokens_.assign(size.rails, 0);
  worst_.assign(size.rails, 0);
  enabled_ = false;
  enable_start_ = 0;
  cycles_ = 0;
  next_order_ = 0;
}

void didt_model::cycle(const config& cfg, const port_in& in, const std::vector<bool>& violation_clr,
                       const std::vector<bool>& worst_clr) {
  // The status below is computed for the next cycle, and the interrupt edge
  // of this cycle is taken from the flags as they stand now.
  violation_q = stat.violation;
  const int per_rail = 2 * size_.cores_per_rail();
  const bool enabled = cfg.ctrl.en_block && cfg.ctrl.en_didt;
  if (enabled && !enabled_) enable_start_ = cycles_;
  enabled_ = enabled;
  const uint32_t capacity = cfg.didt.capacity;

  std::vector<uint32_t> grant_next(grant_q);
  for (int r = 0; r < size_.rails; r++) {
    const int first = r * per_rail;
    auto granted = [&](int i) { return (grant_q[i / 2] >> (i % 2)) & 1; };

    // Oldest request of the order that is still waiting this cycle
    int oldest = -1;
    for (int i = first; i < first + per_rail; i++) {
      const requester& q = req_[i];
      if (!q.queued || !q.req_q || granted(i)) continue;
      if (oldest < 0 || q.order < req_[oldest].order) oldest = i;
    }

    // Violation from the wait counters, which read 1 in the first waiting
    // cycle and restart at an enable
    bool over = false;
    if (enabled) {
      for (int i = first; i < first + per_rail; i++) {
        const requester& q = req_[i];
        if (!q.req_q || granted(i)) continue;
        const uint64_t enter = q.queued ? q.enter : cycles_;
        const uint64_t counter = cycles_ - std::max(enter, enable_start_) + 1;
        if (counter > cfg.didt.wait_bound) over = true;
      }
    }

    // Bucket and the grant decision, on the tokens of this cycle
    const int64_t tokens = std::min<int64_t>(tokens_[r], capacity);
    // A lowered capacity clamps the register in its first active cycle
    int64_t spent = 0;
    bool grant_now = false;
    uint64_t wait = 0;
    if (enabled && oldest >= 0 && tokens >= int64_t(cfg.didt.cost[oldest % 2])) {
      spent = cfg.didt.cost[oldest % 2];
      grant_now = true;
      grant_next[oldest / 2] |= 1u << (oldest % 2);
      const requester& q = req_[oldest];
      wait = cycles_ + 1 - std::max(q.enter, enable_start_);
      req_[oldest].queued = false;
      stat.grants[r]++;
    }

    tokens_[r] = std::min<int64_t>(capacity, tokens - spent + cfg.didt.refill);
    stat.tokens[r] = uint32_t(tokens_[r]);

    // Status flops
    // A clear in the cycle of a grant leaves that grant's wait
    // The wait counts from the enable for a request that waited while disabled
    if (worst_clr[r]) {
      worst_[r] = grant_now ? std::min<uint64_t>(wait, kWaitMax) : 0;
    } else if (grant_now) {
      worst_[r] = std::max<uint64_t>(worst_[r], std::min<uint64_t>(wait, kWaitMax));
    }
    stat.worst_wait[r] = uint32_t(worst_[r]);

    // A clear loses to a flag that sets in the same cycle, and a set flag
    // that is cleared while its cause stays sets again a cycle later.
    if (violation_clr[r] && stat.violation[r]) stat.violation[r] = false;
    else if (over) stat.violation[r] = true;

    // Releases, withdrawals and new entries in requester order
    const int just_granted = grant_now ? oldest : -1;
    for (int i = first; i < first + per_rail; i++) {
      requester& q = req_[i];
      if (granted(i) && !q.req_q) grant_next[i / 2] &= ~(1u << (i % 2));
      if (i == just_granted) continue;
      if (q.queued && !q.req_q) {
        q.queued = false;
      } else if (!q.queued && q.req_q && !granted(i)) {
        q.queued = true;
        q.enter = cycles_;
        q.order = next_order_++;
      }
    }
  }

  // Input flops
  grant_q = grant_next;
  for (int c = 0; c < size_.cores; c++) {
    for (int k = 0; k < 2; k++) req_[2 * c + k].req_q = (in.wake_req[c] >> k) & 1;
  }
  cycles_++;
}

}  // namespace lm
