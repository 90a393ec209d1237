#include "top_vlaw.h"

#include <algorithm>
#include <cmath>

#include "lm_regs.h"
#include "top_loops.h"

namespace lm {
namespace {

constexpr double kSlopeOne = 65536.0;  // slope LSB is 2^-16 per voltage code
constexpr int kSlopeMin = -2048;
constexpr int kSlopeMax = 2047;

struct Point {
  std::vector<double> gain = std::vector<double>(kNumRails, 0.0);  // 2^-14
  std::vector<double> vmean = std::vector<double>(kNumRails, 0.0);  // voltage codes
};

class Runner {
 public:
  Runner(TopEnv& env, const VlawPlan& plan)
      : env_(env), plan_(plan), window_(1u << env.cfg.cal_log2) {}

  unsigned intervals() const { return intervals_; }

  void step(unsigned count) {
    for (unsigned n = 0; n < count; ++n) next_interval(env_.h);
    intervals_ += count;
  }

  // A window removes P / (g x 2^cal_step_shift) of a rail's gain error, so
  // the slowest rail sets the number of windows that leave the residual.
  unsigned windows_to_converge() {
    double slowest = 0;
    for (unsigned r = 0; r < kNumRails; ++r) {
      const double power = env_.read(LM_PM_RAIL_POWER(r)) & 0xFFFFFF;
      const double gain = env_.read(LM_PM_RAIL_TEL(r)) >> 16;
      const double removed =
          power / (gain * std::ldexp(1.0, static_cast<int>(env_.cfg.cal_step_shift)));
      slowest = std::max(slowest, std::fabs(1.0 - removed));
    }
    if (slowest >= 1.0) return plan_.max_windows;
    if (slowest <= 0.0) return 1;
    const double windows = std::ceil(std::log(plan_.residual) / std::log(slowest));
    return static_cast<unsigned>(std::max(1.0, std::min(windows, double(plan_.max_windows))));
  }

  Point measure(uint32_t ratio) {
    env_.set_requests(std::vector<uint32_t>(kNumCores, ratio));
    step(plan_.settle_windows * window_);
    step(windows_to_converge() * window_);

    // Whole windows, so that every gain is weighted by its own window
    Point point;
    const unsigned count = plan_.average_windows * window_;
    for (unsigned n = 0; n < count; ++n) {
      step(1);
      for (unsigned r = 0; r < kNumRails; ++r) {
        point.gain[r] += static_cast<double>(env_.read(LM_PM_RAIL_TEL(r)) >> 16) / count;
        const uint32_t vmean = (env_.read(LM_VF_RAIL_VMODEL(r)) & LM_VF_RAIL_VMODEL_VMEAN_MASK) >>
                               LM_VF_RAIL_VMODEL_VMEAN_SHIFT;
        point.vmean[r] += static_cast<double>(vmean) / 16.0 / count;
      }
    }
    return point;
  }

 private:
  TopEnv& env_;
  const VlawPlan& plan_;
  const unsigned window_;
  unsigned intervals_ = 0;
};

uint32_t slope_field(double slope) {
  const long code = std::lround(slope * kSlopeOne);
  const long clamped = std::max<long>(kSlopeMin, std::min<long>(kSlopeMax, code));
  return static_cast<uint32_t>(clamped) & LM_PM_VLAW_SLOPE_MASK;
}

double slope_value(uint32_t field) {
  const int code = (field & 0x800u) ? static_cast<int>(field) - 4096 : static_cast<int>(field);
  return code / kSlopeOne;
}

}  // namespace

void program_vlaw(TopEnv& env, const VlawFit& fit) {
  for (unsigned r = 0; r < kNumRails; ++r) {
    env.write(LM_PM_VLAW(r), (fit.slope[r] & LM_PM_VLAW_SLOPE_MASK) |
                                 ((fit.vref[r] << LM_PM_VLAW_VREF_SHIFT) & LM_PM_VLAW_VREF_MASK));
  }
  env.commit();
}

VlawFit characterize_vlaw(TopEnv& env, const Workload& workload, const VlawPlan& plan) {
  VlawFit fit;
  fit.slope.assign(kNumRails, 0);
  fit.vref.assign(kNumRails, (LM_PM_VLAW_RESET & LM_PM_VLAW_VREF_MASK) >> LM_PM_VLAW_VREF_SHIFT);
  env.plant->set_workload(&workload);
  Runner runner(env, plan);

  // The law is linear in its slope, so after the first setting the spread of
  // the two gains is driven to zero by the secant through the last two
  // settings. The first step assumes that the whole estimate is dynamic
  // energy, which undershoots by the leakage share.
  std::vector<double> last_slope(kNumRails, 0.0), last_spread(kNumRails, 0.0);
  for (unsigned setting = 0; setting < plan.iterations; ++setting) {
    program_vlaw(env, fit);
    const Point low = runner.measure(plan.ratio_low);
    const Point high = runner.measure(plan.ratio_high);
    if (setting == 0) {
      for (unsigned r = 0; r < kNumRails; ++r) {
        fit.vref[r] = static_cast<uint32_t>(std::lround(0.5 * (low.vmean[r] + high.vmean[r])));
      }
    }

    std::vector<double> spread(kNumRails), tried(kNumRails);
    for (unsigned r = 0; r < kNumRails; ++r) {
      const double slope = slope_value(fit.slope[r]);
      spread[r] = high.gain[r] / low.gain[r] - 1.0;
      tried[r] = slope * kSlopeOne;
      const double below = low.vmean[r] - fit.vref[r];
      const double above = high.vmean[r] - fit.vref[r];
      double next = slope;
      if (setting == 0 || spread[r] == last_spread[r]) {
        const double ratio = (1.0 + spread[r]) * (1.0 + slope * above) / (1.0 + slope * below);
        next = (ratio - 1.0) / (above - ratio * below);
      } else {
        next = slope - spread[r] * (slope - last_slope[r]) / (spread[r] - last_spread[r]);
      }
      last_slope[r] = slope;
      last_spread[r] = spread[r];
      if (setting + 1 < plan.iterations) fit.slope[r] = slope_field(next);
    }
    fit.spread.push_back(spread);
    fit.slope_tried.push_back(tried);
  }
  fit.intervals = runner.intervals();
  fit.ok = true;
  return fit;
}

}  // namespace lm
