// Wake grants against a token budget kept from the ports alone.
#pragma once

#include <cstdint>
#include <vector>

#include "harness.h"

namespace lm {

struct WakeBucket {
  uint32_t capacity = 32;
  uint32_t refill = 4;
  uint32_t cost[2] = {8, 16};
  uint32_t wait_bound = 80;
};

// Keeps an upper bound of each rail's tokens: it starts at zero when reset
// is released, refills every cycle and pays for every grant seen rising.
// A grant that rises when the bound is below its cost, two grant rises on
// one rail in one cycle, a grant with no request two cycles earlier, or a
// wait above the bound fails the test.
class WakeChecker {
 public:
  explicit WakeChecker(Harness& harness);
  ~WakeChecker();
  WakeChecker(const WakeChecker&) = delete;
  WakeChecker& operator=(const WakeChecker&) = delete;

  // Around an apply the bound takes the looser of the two configurations
  // until end_change is called after the tick.
  void begin_change(const WakeBucket& next);
  void end_change();
  void set_wait_check(bool on) { wait_check_ = on; }

  uint64_t violations() const { return violations_; }
  uint64_t grants() const { return grants_; }
  int64_t budget(unsigned rail) const { return bound_[rail]; }
  uint32_t worst_wait(unsigned rail) const { return worst_[rail]; }
  uint32_t worst_wait() const;
  void clear_worst();

 private:
  void on_cycle();
  void fail(const char* what, unsigned index, uint64_t value);

  Harness& harness_;
  int id_ = -1;
  WakeBucket now_, next_;
  bool changing_ = false;
  bool wait_check_ = true;
  std::vector<int64_t> bound_;           // tokens upper bound per rail, this cycle
  std::vector<uint32_t> grant_prev_;     // per core
  std::vector<uint32_t> port_prev_, port_prev2_;
  std::vector<int64_t> since_;           // per requester, cycle it entered, -1 when idle
  std::vector<uint32_t> worst_;
  uint64_t violations_ = 0;
  uint64_t grants_ = 0;
  bool was_reset_ = true;
};

}  // namespace lm
