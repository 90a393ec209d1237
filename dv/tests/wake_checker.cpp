// Wake grants against a token budget kept from the ports alone.
#include "wake_checker.h"

#include <algorithm>

namespace lm {

WakeChecker::WakeChecker(Harness& harness)
    : harness_(harness),
      bound_(kNumRails, 0),
      grant_prev_(kNumCores, 0),
      port_prev_(kNumCores, 0),
      port_prev2_(kNumCores, 0),
      since_(2 * kNumCores, -1),
      worst_(kNumRails, 0) {
  id_ = harness_.add_pre_edge_callback([this](Harness&) { on_cycle(); });
}

WakeChecker::~WakeChecker() { harness_.remove_callback(id_); }

void WakeChecker::begin_change(const WakeBucket& next) {
  next_ = next;
  changing_ = true;
}

void WakeChecker::end_change() {
  now_ = next_;
  changing_ = false;
  for (unsigned r = 0; r < kNumRails; ++r) bound_[r] = std::min<int64_t>(bound_[r], now_.capacity);
}

uint32_t WakeChecker::worst_wait() const { return *std::max_element(worst_.begin(), worst_.end()); }

void WakeChecker::clear_worst() { std::fill(worst_.begin(), worst_.end(), 0); }

void WakeChecker::fail(const char* what, unsigned index, uint64_t value) {
  ++violations_;
  harness_.check(false, "wake checker: %s (index %u, value %llu)", what, index,
                 static_cast<unsigned long long>(value));
}

void WakeChecker::on_cycle() {
  const TopInputs& in = harness_.in();
  const TopOutputs& out = harness_.out();
  const uint64_t cycle = harness_.cycle();

  // Reset clears the bucket and every grant
  if (!in.rst_n) {
    for (unsigned c = 0; c < kNumCores; ++c) {
      if (out.lm_core_wake_gnt[c] != 0) fail("grant high in reset", c, out.lm_core_wake_gnt[c]);
    }
    std::fill(bound_.begin(), bound_.end(), 0);
    std::fill(grant_prev_.begin(), grant_prev_.end(), 0);
    std::fill(port_prev_.begin(), port_prev_.end(), 0);
    std::fill(port_prev2_.begin(), port_prev2_.end(), 0);
    std::fill(since_.begin(), since_.end(), -1);
    was_reset_ = true;
    return;
  }

  // Looser of the two configurations around an apply
  WakeBucket use = now_;
  if (changing_) {
    use.capacity = std::max(now_.capacity, next_.capacity);
    use.refill = std::max(now_.refill, next_.refill);
    for (int k = 0; k < 2; ++k) use.cost[k] = std::min(now_.cost[k], next_.cost[k]);
    use.wait_bound = std::max(now_.wait_bound, next_.wait_bound);
  }

  // Grants rising this cycle were decided in the previous one
  std::vector<int64_t> spent(kNumRails, 0);
  std::vector<unsigned> rises(kNumRails, 0);
  for (unsigned c = 0; c < kNumCores; ++c) {
    const unsigned r = rail_of_core(c);
    const uint32_t grant = out.lm_core_wake_gnt[c];
    for (unsigned k = 0; k < kNumWake; ++k) {
      const unsigned bit = 1u << k;
      const unsigned requester = 2 * c + k;
      if ((grant & bit) && !(port_prev2_[c] & bit) && !was_reset_) {
        fail("grant with no request at the port two cycles before", requester, cycle);
      }
      if ((grant & bit) && !(grant_prev_[c] & bit)) {
        ++rises[r];
        ++grants_;
        spent[r] += use.cost[k];
        if (bound_[r] < static_cast<int64_t>(use.cost[k])) {
          fail("grant above the rail's token budget", requester, static_cast<uint64_t>(bound_[r]));
        }
        if (since_[requester] >= 0) {
          const uint64_t wait = cycle - static_cast<uint64_t>(since_[requester]);
          worst_[r] = std::max<uint32_t>(worst_[r], static_cast<uint32_t>(wait));
          if (wait_check_ && wait > use.wait_bound) fail("wait above the bound", requester, wait);
        }
        since_[requester] = -1;
      }
    }
  }
  for (unsigned r = 0; r < kNumRails; ++r) {
    if (rises[r] > 1) fail("more than one grant on a rail in a cycle", r, rises[r]);
    const int64_t after = std::max<int64_t>(bound_[r] - spent[r], 0) + use.refill;
    bound_[r] = std::min<int64_t>(use.capacity, after);
  }

  // Requests seen at the port enter the order at the input flop next cycle
  for (unsigned c = 0; c < kNumCores; ++c) {
    const uint32_t port = in.core_lm_wake_req[c];
    for (unsigned k = 0; k < kNumWake; ++k) {
      const unsigned bit = 1u << k;
      const unsigned requester = 2 * c + k;
      const bool granted = (out.lm_core_wake_gnt[c] & bit) != 0;
      if ((port & bit) && !(port_prev_[c] & bit)) since_[requester] = static_cast<int64_t>(cycle) + 1;
      if (!(port & bit) && !granted) since_[requester] = -1;
    }
    port_prev2_[c] = port_prev_[c];
    port_prev_[c] = port;
    grant_prev_[c] = out.lm_core_wake_gnt[c];
  }
  was_reset_ = false;
}

}  // namespace lm
