#include <algorithm>
#include <cstdio>
#include <deque>

#include "lm_regs.h"
#include "top_env.h"
#include "top_newunits.h"

namespace lm {
namespace {

// The wake workload with the scheduler at its reset bucket. Each rail's wake
// current may rise over any W cycles by no more than the tokens the bucket
// can hand out in them, at the largest current per token of the two units.
int wake_current(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  Workload wake;
  if (!env.load_workload("wake", wake)) return env.finish();
  env.cfg.request.assign(kNumCores, 120);
  if (!env.bring_up(kEnBlock | kEnDroop | kEnTherm | kEnVfseq | kEnAlloc | kEnDidt)) {
    return env.finish();
  }
  h.check(env.wait_settled(400000), "settled at ratio 120");

  const uint32_t bucket = env.read(LM_ACTIVE(LM_DIDT_BUCKET));
  const uint32_t cost = env.read(LM_ACTIVE(LM_DIDT_COST));
  const double capacity = bucket & 0xFF;
  const double refill = (bucket >> 8) & 0xFF;
  const double amps_per_token = std::max(env.params.wake_amps[0] / (cost & 0xFF),
                                         env.params.wake_amps[1] / ((cost >> 8) & 0xFF));
  h.note("bucket capacity %.0f, refill %.0f, cost %u and %u, %.3f A per token", capacity, refill,
         cost & 0xFF, (cost >> 8) & 0xFF, amps_per_token);

  const unsigned windows[] = {1, 4, 16, 64};
  std::vector<std::deque<double>> history(kNumRails);
  std::vector<double> worst_ratio(4, 0.0);
  uint64_t over = 0, active_cycles = 0;
  const int watch = h.add_callback(Stage::kChecker, [&](Harness&) {
    for (unsigned r = 0; r < kNumRails; ++r) {
      double amps = 0;
      for (unsigned c = r * kCoresPerRail; c < (r + 1) * kCoresPerRail; ++c) {
        amps += env.plant->core_wake_amps(c);
      }
      active_cycles += amps > 0;
      std::deque<double>& past = history[r];
      past.push_front(amps);
      if (past.size() > 65) past.pop_back();
      for (unsigned i = 0; i < 4; ++i) {
        const unsigned w = windows[i];
        if (past.size() <= w) continue;
        const double lowest = *std::min_element(past.begin(), past.begin() + w + 1);
        const double allowed = amps_per_token * (capacity + refill * (w + 1));
        worst_ratio[i] = std::max(worst_ratio[i], (amps - lowest) / allowed);
        over += amps - lowest > allowed + 1e-9;
      }
    }
  });

  uint64_t grants_before = 0;
  for (unsigned c = 0; c < kNumCores; ++c) grants_before += env.plant->wake_grants(c);
  env.plant->set_workload(&wake);
  h.step(40 * env.cfg.interval_cycles);
  h.remove_callback(watch);
  env.plant->set_workload(nullptr);

  uint64_t grants = 0;
  for (unsigned c = 0; c < kNumCores; ++c) grants += env.plant->wake_grants(c);
  grants -= grants_before;
  for (unsigned i = 0; i < 4; ++i) {
    h.note("largest wake-current rise over %u cycles: %.2f of the bucket bound", windows[i],
           worst_ratio[i]);
  }
  h.check(grants >= 20 * kNumCores, "wake units granted %llu times",
          static_cast<unsigned long long>(grants));
  h.check(active_cycles > 0, "wake current drawn");
  h.check(over == 0, "wake current within the bucket bound (%llu windows over)",
          static_cast<unsigned long long>(over));
  return env.finish();
}

RegisterTest register_wake_current("wake_current", wake_current);

}  // namespace
}  // namespace lm
