#include "top_char.h"

#include <algorithm>
#include <cmath>
#include <string>

namespace lm {

std::vector<double> least_squares(const std::vector<std::vector<double>>& rows,
                                  const std::vector<double>& b) {
  const std::size_t n = rows.empty() ? 0 : rows[0].size();
  std::vector<std::vector<double>> m(n, std::vector<double>(n + 1, 0.0));
  for (std::size_t k = 0; k < rows.size(); ++k) {
    for (std::size_t i = 0; i < n; ++i) {
      for (std::size_t j = 0; j < n; ++j) m[i][j] += rows[k][i] * rows[k][j];
      m[i][n] += rows[k][i] * b[k];
    }
  }

  // Gaussian elimination with partial pivoting
  for (std::size_t col = 0; col < n; ++col) {
    std::size_t pivot = col;
    for (std::size_t i = col + 1; i < n; ++i) {
      if (std::fabs(m[i][col]) > std::fabs(m[pivot][col])) pivot = i;
    }
    std::swap(m[col], m[pivot]);
    if (m[col][col] == 0.0) continue;
    for (std::size_t i = 0; i < n; ++i) {
      if (i == col) continue;
      const double factor = m[i][col] / m[col][col];
      for (std::size_t j = col; j <= n; ++j) m[i][j] -= factor * m[col][j];
    }
  }
  std::vector<double> x(n, 0.0);
  for (std::size_t i = 0; i < n; ++i) x[i] = m[i][i] != 0.0 ? m[i][n] / m[i][i] : 0.0;
  return x;
}

namespace {

Workload kernel(unsigned event, double rate) {
  std::string text = "name kernel\nprofile k";
  for (unsigned e = 0; e < kNumEvents; ++e) {
    const double value = e == 0 ? 1.0 : (e == event ? rate : 0.0);
    text += " " + std::to_string(value);
  }
  text += "\nsegment 1000 k\n";
  Workload workload;
  workload.parse(text, nullptr);
  return workload;
}

}  // namespace

MeterFit characterize_meter(Harness& harness, const PlantParams& params, uint32_t dyn_shift) {
  Plant bench(harness, params, params.silicon_seed);
  MeterFit fit;

  // LEAKAGE
  // Clocks stopped at a grid of supplies and chuck temperatures, fitted as
  // log-quadratic in voltage and log-linear in temperature with a cross term.
  std::vector<std::vector<double>> rows;
  std::vector<double> logs;
  for (double supply : {600.0, 700.0, 800.0, 900.0, 1000.0, 1100.0}) {
    for (double temp : {30.0, 60.0, 90.0, 110.0}) {
      const Plant::BenchReading reading = bench.bench(supply, 0, temp, nullptr, 1000);
      double watts = 0, volts = 0;
      for (unsigned r = 0; r < kNumRails; ++r) {
        watts += reading.rail_amps[r] * reading.rail_mv[r] * 1e-3;
        volts += reading.rail_mv[r] * 1e-3 / kNumRails;
      }
      rows.push_back({1.0, volts, volts * volts, temp, volts * temp});
      logs.push_back(std::log(watts / kNumCores));
    }
  }
  const std::vector<double> leak_model = least_squares(rows, logs);
  auto leak_watts = [&](double volts, double temp) {
    return std::exp(leak_model[0] + leak_model[1] * volts + leak_model[2] * volts * volts +
                    leak_model[3] * temp + leak_model[4] * volts * temp);
  };
  double residual = 0;
  for (std::size_t k = 0; k < rows.size(); ++k) {
    const double model = leak_watts(rows[k][1], rows[k][3]);
    const double measured = std::exp(logs[k]);
    residual += (model - measured) * (model - measured) / (measured * measured);
  }
  fit.leak_fit_rms = std::sqrt(residual / rows.size());

  // The meter interpolates bilinearly on a grid of 160 mV and 16 C, which
  // overestimates an exponential between points by up to a tenth. The table
  // entries are therefore fitted, with relative weights, to the model over
  // the measured range rather than sampled at the points. A weak pull to the
  // sampled value keeps entries that no sample reaches.
  const unsigned points = 64;
  rows.clear();
  std::vector<double> target;
  for (double volts = 0.6; volts <= 1.1001; volts += 0.01) {
    for (double temp = 30.0; temp <= 110.001; temp += 2.0) {
      const double u = volts / 0.16, t = temp / 16.0;
      const unsigned u0 = static_cast<unsigned>(u), t0 = static_cast<unsigned>(t);
      const unsigned u1 = std::min(u0 + 1, 7u), t1 = std::min(t0 + 1, 7u);
      const double fu = u - u0, ft = t - t0;
      const double value = leak_watts(volts, temp);
      std::vector<double> row(points, 0.0);
      row[t0 * 8 + u0] += (1 - fu) * (1 - ft) / value;
      row[t0 * 8 + u1] += fu * (1 - ft) / value;
      row[t1 * 8 + u0] += (1 - fu) * ft / value;
      row[t1 * 8 + u1] += fu * ft / value;
      rows.push_back(row);
      target.push_back(1.0);
    }
  }
  for (unsigned t = 0; t < 8; ++t) {
    for (unsigned u = 0; u < 8; ++u) {
      const double value = leak_watts(0.16 * u, 16.0 * t);
      std::vector<double> row(points, 0.0);
      row[t * 8 + u] = 0.01 / value;
      rows.push_back(row);
      target.push_back(0.01);
    }
  }
  const std::vector<double> table = least_squares(rows, target);
  fit.leak.assign(points, 0);
  for (unsigned i = 0; i < points; ++i) {
    fit.leak[i] = static_cast<uint32_t>(std::max(0.0, std::min(65535.0, std::round(table[i] * 1000.0))));
  }

  // DYNAMIC ENERGY
  // One kernel per event on top of the clock, at two supplies, each rail an
  // equation. Leakage is measured at the same point with the clocks stopped.
  rows.clear();
  std::vector<double> energy;
  const uint32_t ratio = 100;
  const double temp = 60.0;
  for (double supply : {750.0, 950.0}) {
    const Plant::BenchReading idle = bench.bench(supply, 0, temp, nullptr, 1000);
    for (unsigned event = 0; event < kNumEvents; ++event) {
      const Workload workload = kernel(event, 1.0);
      const Plant::BenchReading reading = bench.bench(supply, ratio, temp, &workload, 2000);
      for (unsigned r = 0; r < kNumRails; ++r) {
        const double volts = reading.rail_mv[r] * 1e-3;
        const double joules =
            (reading.rail_amps[r] - idle.rail_amps[r]) * volts * reading.seconds;
        std::vector<double> row(kNumEvents, 0.0);
        for (unsigned c = r * kCoresPerRail; c < (r + 1) * kCoresPerRail; ++c) {
          for (unsigned e = 0; e < kNumEvents; ++e) row[e] += reading.counts[c][e] * volts * volts;
        }
        // Scale to nF so that the fit is well conditioned
        for (double& value : row) value *= 1e-9;
        rows.push_back(row);
        energy.push_back(joules);
      }
    }
  }
  fit.event_nf = least_squares(rows, energy);

  // The fit is per count as the die's counters read, so a core that
  // prescales an event has that event's energy times the prescale. The shift
  // comes down one step at a time until the largest coefficient fits.
  const double largest = *std::max_element(fit.event_nf.begin(), fit.event_nf.end());
  fit.dyn_shift = dyn_shift;
  while (fit.dyn_shift > 0 && largest * 25e-6 * std::ldexp(1.0, static_cast<int>(fit.dyn_shift)) > 4095.0) {
    --fit.dyn_shift;
  }
  const double scale = 25e-6 * std::ldexp(1.0, static_cast<int>(fit.dyn_shift));
  fit.coef.assign(kNumEvents, 0);
  for (unsigned e = 0; e < kNumEvents; ++e) {
    fit.coef[e] = static_cast<uint32_t>(std::max(0.0, std::min(4095.0, std::round(fit.event_nf[e] * scale))));
  }
  return fit;
}

LocalFit characterize_local(Harness& harness, const PlantParams& params,
                            const std::vector<const Workload*>& workloads, double supply_mv,
                            uint32_t ratio, double temp_c) {
  Plant bench(harness, params, params.silicon_seed);
  LocalFit fit;
  fit.ohm.assign(kNumRails, 0.0);
  fit.worst_mv.assign(kNumRails, 0.0);

  // Clocks stopped and every workload at two ratios and two supplies
  std::vector<Plant::BenchReading> readings;
  std::vector<bool> worst_point;
  for (double supply : {0.8 * supply_mv, supply_mv}) {
    readings.push_back(bench.bench(supply, 0, temp_c, nullptr, 1000));
    worst_point.push_back(false);
    for (const Workload* workload : workloads) {
      for (uint32_t run_ratio : {ratio / 2, ratio}) {
        readings.push_back(bench.bench(supply, run_ratio, temp_c, workload, 2000));
        worst_point.push_back(supply == supply_mv && run_ratio == ratio);
      }
    }
  }

  for (unsigned r = 0; r < kNumRails; ++r) {
    double xy = 0, xx = 0;
    for (std::size_t k = 0; k < readings.size(); ++k) {
      double drop = 0;
      for (unsigned c = r * kCoresPerRail; c < (r + 1) * kCoresPerRail; ++c) {
        drop += readings[k].core_drop_mv[c] * 1e-3;
        if (worst_point[k]) fit.worst_mv[r] = std::max(fit.worst_mv[r], readings[k].core_drop_mv[c]);
      }
      xy += readings[k].rail_amps[r] * drop;
      xx += readings[k].rail_amps[r] * readings[k].rail_amps[r];
    }
    fit.ohm[r] = xx > 0 ? xy / xx : 0.0;
  }
  return fit;
}

std::vector<VfTable> characterize_tables(Harness& harness, const PlantParams& params,
                                         double margin_mv) {
  Plant bench(harness, params, params.silicon_seed);
  std::vector<VfTable> tables(kNumRails);
  for (unsigned r = 0; r < kNumRails; ++r) {
    VfTable& table = tables[r];
    for (unsigned p = 0; p < 32; ++p) {
      const uint32_t ratio = 40 + 4 * p;
      double worst_mv = 0;
      for (unsigned c = r * kCoresPerRail; c < (r + 1) * kCoresPerRail; ++c) {
        for (double temp = 40.0; temp <= 110.0; temp += 10.0) {
          // Bisection to 0.1 mV between a failing and a passing supply
          double low = 300.0, high = 1400.0;
          while (high - low > 0.1) {
            const double mid = 0.5 * (low + high);
            if (bench.bench_timing(c, mid, ratio, temp)) {
              high = mid;
            } else {
              low = mid;
            }
          }
          worst_mv = std::max(worst_mv, high);
        }
      }
      table.ratio[p] = ratio;
      table.vcode[p] = static_cast<uint32_t>(std::min(255.0, std::ceil((worst_mv + margin_mv) / 5.0)));
    }
  }
  return tables;
}

}  // namespace lm
