// Helpers shared by the wake scheduler and guardband tests.
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "lm_regs.h"
#include "top_env.h"
#include "wake_checker.h"

namespace lm {

enum : uint32_t {
  kEnAgb = 1u << 8,
  kEnDidt = 1u << 9,
};

constexpr uint32_t kDidtLatency = 2;
constexpr uint32_t kWakePerRail = 2 * kCoresPerRail;

// Prints the first model mismatches ahead of the verdict
inline int finish_with_mismatches(TopEnv& env) {
  if (env.reference) {
    size_t shown = 0;
    for (const mismatch& m : env.reference->mismatches()) {
      if (shown++ == 12) break;
      std::printf("mismatch at model cycle %llu: %s expected 0x%llx seen 0x%llx\n",
                  static_cast<unsigned long long>(m.cycle), m.name.c_str(),
                  static_cast<unsigned long long>(m.expected), static_cast<unsigned long long>(m.seen));
    }
  }
  return env.finish();
}

inline void write_bucket(TopEnv& env, const WakeBucket& bucket) {
  env.write(LM_DIDT_BUCKET, (bucket.capacity & 0xFF) | ((bucket.refill & 0xFF) << 8));
  env.write(LM_DIDT_COST, (bucket.cost[0] & 0xFF) | ((bucket.cost[1] & 0xFF) << 8));
  env.write(LM_DIDT_BOUND, bucket.wait_bound & 0x3FF);
}

// Writes the bucket, commits it and tells the checker around the apply.
inline uint32_t apply_bucket(TopEnv& env, WakeChecker& checker, const WakeBucket& bucket) {
  write_bucket(env, bucket);
  checker.begin_change(bucket);
  const uint32_t status = env.commit();
  checker.end_change();
  return status;
}

// Smallest legal bound for a bucket at this size
inline uint32_t legal_bound(const WakeBucket& bucket) {
  const uint32_t cost_max = std::max(bucket.cost[0], bucket.cost[1]);
  const uint32_t rate = (kWakePerRail * cost_max + bucket.refill - 1) / bucket.refill;
  return kDidtLatency + std::max(kWakePerRail, rate);
}

inline void write_agb(TopEnv& env, uint32_t window, uint32_t step, uint32_t hold, uint32_t low,
                      uint32_t high) {
  env.write(LM_AGB_WINDOW, (window & 0xFF) | ((step & 0xF) << 8) | ((hold & 0xFF) << 16));
  env.write(LM_AGB_TARGET, (low & 0xFFFF) | ((high & 0xFFFF) << 16));
}

// Drives core_lm_wake_req from a stimulus callback. Each requester idles,
// raises its request, holds it until the grant (or withdraws it after a
// while with the given chance), holds the grant and releases it.
class WakeTraffic {
 public:
  WakeTraffic(Harness& harness, uint64_t seed);
  ~WakeTraffic();
  WakeTraffic(const WakeTraffic&) = delete;
  WakeTraffic& operator=(const WakeTraffic&) = delete;

  void set_random(bool on) { random_ = on; }
  void set_rates(double raise, double withdraw, unsigned hold_max) {
    raise_ = raise;
    withdraw_ = withdraw;
    hold_max_ = hold_max;
  }
  // Every requester raises its request in the next cycle and holds it
  void raise_all();
  void drop_all();
  bool all_granted() const;
  bool all_low() const;
  uint64_t withdrawals() const { return withdrawals_; }
  uint64_t raises() const { return raises_; }

 private:
  enum class State { kIdle, kWaiting, kGranted };
  void on_edge();

  Harness& harness_;
  int id_ = -1;
  std::mt19937_64 rng_;
  bool random_ = false;
  double raise_ = 0.02, withdraw_ = 0.01;
  unsigned hold_max_ = 40;
  std::vector<State> state_;
  std::vector<unsigned> left_;
  std::vector<uint32_t> bits_;           // requests driven, per core
  uint64_t withdrawals_ = 0, raises_ = 0;
};

}  // namespace lm
