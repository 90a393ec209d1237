#pragma once

#include <cstdint>
#include <vector>

#include "top_env.h"
#include "workload.h"

namespace lm {

struct VlawPlan {
  uint32_t ratio_low = 80;
  uint32_t ratio_high = 140;
  unsigned settle_windows = 2;  // after each change of ratio or law
  unsigned average_windows = 4;  // gain and voltage means after convergence
  unsigned max_windows = 40;
  double residual = 0.002;  // calibration error left at the end of a point
  unsigned iterations = 3;  // law settings measured, the last one only checked
};

struct VlawFit {
  std::vector<uint32_t> slope;  // PM_VLAW slope fields
  std::vector<uint32_t> vref;  // PM_VLAW vref fields
  std::vector<std::vector<double>> spread;  // per setting and rail, high-point gain over low minus one
  std::vector<std::vector<double>> slope_tried;  // per setting and rail, 2^-16 per code
  unsigned intervals = 0;  // spent in the routine
  bool ok = false;
};

// Voltage-law bring-up as firmware runs it, through APB alone: the
// calibrated gains and interval-mean voltages at two steady ratios of one
// workload give each rail's slope. The plant's constants are never read, and
// the workload is left running.
VlawFit characterize_vlaw(TopEnv& env, const Workload& workload, const VlawPlan& plan);

// Writes the slopes and references to PM_VLAW and commits them.
void program_vlaw(TopEnv& env, const VlawFit& fit);

}  // namespace lm
