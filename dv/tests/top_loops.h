// Interval measurements and settling figures shared by the limit-loop runs.
#pragma once

#include <algorithm>
#include <cmath>
#include <vector>

#include "top_env.h"

namespace lm {

// Steps to the end of the next interval, so the plant has closed one record.
inline void next_interval(Harness& h) {
  h.step_until([&] { return h.tick(); }, 1 << 17);
  h.step();
}

// PER-INTERVAL PROBE
// Means of the plant's true rail currents and core temperatures over each
// interval, closed at the snapshot strobe like the plant's energy records.
class IntervalProbe {
 public:
  IntervalProbe(Harness& harness, const Plant& plant)
      : harness_(harness), plant_(plant), amps_(kNumRails, 0.0), temps_(kNumCores, 0.0) {
    id_ = harness_.add_callback(Stage::kChecker, [this](Harness&) { on_edge(); });
  }
  ~IntervalProbe() { harness_.remove_callback(id_); }
  IntervalProbe(const IntervalProbe&) = delete;
  IntervalProbe& operator=(const IntervalProbe&) = delete;

  double rail_amps(unsigned rail) const { return last_amps_.empty() ? 0 : last_amps_[rail]; }
  double temp_c(unsigned core) const { return last_temps_.empty() ? 0 : last_temps_[core]; }

 private:
  void on_edge() {
    for (unsigned c = 0; c < kNumCores; ++c) {
      amps_[rail_of_core(c)] += plant_.core_amps(c);
      temps_[c] += plant_.temperature_c(c);
    }
    ++cycles_;
    if (!harness_.tick()) return;
    last_amps_ = amps_;
    last_temps_ = temps_;
    for (double& value : last_amps_) value /= cycles_;
    for (double& value : last_temps_) value /= cycles_;
    std::fill(amps_.begin(), amps_.end(), 0.0);
    std::fill(temps_.begin(), temps_.end(), 0.0);
    cycles_ = 0;
  }

  Harness& harness_;
  const Plant& plant_;
  int id_ = 0;
  std::vector<double> amps_, temps_;
  std::vector<double> last_amps_, last_temps_;
  unsigned cycles_ = 0;
};

// SETTLING
// A run settles at the first interval from which every 8-interval mean stays
// inside [target - below, target + above] up to the end of the phase. The
// figure in us is that interval plus the 8 intervals of the first window.
struct Settling {
  bool settled = false;
  unsigned first = 0;     // first interval of the first window that stays inside
  double settle_us = 0;   // 1 us per interval
  double mean = 0;        // mean from settling (or the second half) to the end
  double peak_mean8 = 0;  // highest 8-interval mean from settling to the end
};

inline Settling settle(const std::vector<double>& samples, double target, double below,
                       double above) {
  constexpr unsigned kWindow = 8;
  Settling result;
  const unsigned n = static_cast<unsigned>(samples.size());
  result.first = n;
  for (unsigned end = n; end >= kWindow; --end) {
    double mean8 = 0;
    for (unsigned k = end - kWindow; k < end; ++k) mean8 += samples[k];
    mean8 /= kWindow;
    if (mean8 < target - below || mean8 > target + above) break;
    result.first = end - kWindow;
    result.settled = true;
  }
  result.settle_us = result.settled ? result.first + kWindow : n;
  const unsigned from = result.settled ? std::max(result.first, n / 2) : n / 2;
  for (unsigned k = from; k < n; ++k) result.mean += samples[k];
  result.mean /= std::max(1u, n - from);
  for (unsigned end = std::max(from + kWindow, kWindow); end <= n; ++end) {
    double mean8 = 0;
    for (unsigned k = end - kWindow; k < end; ++k) mean8 += samples[k];
    result.peak_mean8 = std::max(result.peak_mean8, mean8 / kWindow);
  }
  return result;
}

// Highest 8-interval mean over a whole run, from its first interval.
inline double peak_mean8(const std::vector<double>& samples) {
  double peak = 0;
  for (size_t end = 8; end <= samples.size(); ++end) {
    double mean8 = 0;
    for (size_t k = end - 8; k < end; ++k) mean8 += samples[k];
    peak = std::max(peak, mean8 / 8.0);
  }
  return peak;
}

// Lists what the reference model disagreed on, when it ran.
inline void list_mismatches(TopEnv& env) {
  if (!env.reference) return;
  env.h.note("model: %llu register reads not predicted",
             static_cast<unsigned long long>(env.reference->unchecked_reads()));
  for (const mismatch& m : env.reference->mismatches()) {
    env.h.note("model mismatch at interval %llu: %s expected 0x%llx seen 0x%llx",
               static_cast<unsigned long long>(m.interval), m.name.c_str(),
               static_cast<unsigned long long>(m.expected), static_cast<unsigned long long>(m.seen));
  }
}

}  // namespace lm
