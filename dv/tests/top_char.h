#pragma once

#include <cstdint>
#include <vector>

#include "harness.h"
#include "plant.h"

namespace lm {

struct MeterFit {
  std::vector<uint32_t> coef;  // PM_COEF fields
  uint32_t dyn_shift = 0;  // PM_CTRL field the coefficients are scaled for
  std::vector<uint32_t> leak;  // PM_LEAK fields, temperature point x 8 + voltage point
  std::vector<double> event_nf;  // fitted energy per event
  double leak_fit_rms = 0;  // relative rms residual of the leakage fit
};

// Least squares for x in rows x = b, by the normal equations.
std::vector<double> least_squares(const std::vector<std::vector<double>>& rows,
                                  const std::vector<double>& b);

// Fits the meter from bench runs of an unattached copy of the plant. The
// plant's constants are never read. The coefficients are scaled for
// dyn_shift, or for a lower shift when the largest would not fit its field.
MeterFit characterize_meter(Harness& harness, const PlantParams& params, uint32_t dyn_shift);

// Resistance from each rail's grid to its cores and the largest mean drop of
// a core, from bench runs of an unattached copy of the plant. Each run reads
// the rail current and the drop to every core, and the resistance is the
// least-squares slope of the rail's summed drop on its current. The largest
// drop is taken over the given workloads at the supply, ratio and
// temperature given.
struct LocalFit {
  std::vector<double> ohm;       // rails
  std::vector<double> worst_mv;  // rails
};
LocalFit characterize_local(Harness& harness, const PlantParams& params,
                            const std::vector<const Workload*>& workloads, double supply_mv,
                            uint32_t ratio, double temp_c);

// V-F tables from a shmoo of every core over the temperature range: each
// point's code covers the slowest core of the rail at its worst temperature
// plus the margin, rounded up to a whole code.
constexpr double kTableMarginMv = 10.0;
std::vector<VfTable> characterize_tables(Harness& harness, const PlantParams& params,
                                         double margin_mv);

}  // namespace lm
