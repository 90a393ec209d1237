// Checks of the plant itself against its own parameters, with the block idle.
#include <algorithm>
#include <cmath>
#include <cstdio>

#include "top_env.h"

namespace lm {
namespace {

int plant_check(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.start(170, 40);
  h.step(2000);

  // DC drop across the network resistance
  const RailParams& rail0 = env.params.rails[0];
  env.plant->set_rail_extra_current(0, 50.0, 10.0);
  h.step(4000);
  double core_amps = 0;
  for (unsigned c = 0; c < kCoresPerRail; ++c) core_amps += env.plant->core_amps(c);
  const double drop = env.plant->vreg_mv(0) - env.plant->vdie_mv(0);
  const double expected_drop = rail0.r_ohm * (50.0 + core_amps) * 1e3;
  h.check(std::fabs(drop - expected_drop) < 0.5, "DC drop %.2f mV, R x I gives %.2f mV", drop,
          expected_drop);
  env.plant->set_rail_extra_current(0, 0.0, 10.0);
  h.step(4000);

  // Resonance: a sinusoidal load swept in frequency, response peak in 50 to 150 MHz
  const unsigned rail = kNumRails - 1;
  double best_mhz = 0, best_gain = 0;
  for (double mhz = 30; mhz <= 250; mhz += 10) {
    double low = 1e9, high = -1e9;
    const double cycle_ns = 1.876;
    for (unsigned n = 0; n < 1500; ++n) {
      const double t_ns = n * cycle_ns;
      env.plant->set_rail_extra_current(rail, 10.0 + 5.0 * std::sin(2 * M_PI * mhz * 1e-3 * t_ns), 0.0);
      h.step();
      if (n > 1000) {
        low = std::min(low, env.plant->vdie_mv(rail));
        high = std::max(high, env.plant->vdie_mv(rail));
      }
    }
    const double gain = (high - low) / 10.0;  // mV per A
    if (gain > best_gain) {
      best_gain = gain;
      best_mhz = mhz;
    }
  }
  env.plant->set_rail_extra_current(rail, 0.0, 10.0);
  h.note("PDN response peak at %.0f MHz, %.2f mV per A", best_mhz, best_gain);
  h.check(best_mhz >= 50 && best_mhz <= 150, "resonance at %.0f MHz within 50 to 150 MHz", best_mhz);
  h.check(best_gain > 1.5 * rail0.r_ohm * 1e3, "resonant peak above the DC impedance");

  // Sensor codes follow K x V + offset within the noise
  h.step(2000);
  h.note("sensor 0 reads %.2f at 850 mV", env.plant->sensor_code_at(0, 850.0));
  for (unsigned c = 0; c < kNumCores; ++c) {
    const double expected = env.plant->sensor_code_at(c, env.plant->vdie_mv(rail_of_core(c)));
    h.check(std::fabs(h.in().sns_lm_code[c] - expected) < 3.0, "sensor %u code %u, expected %.1f", c,
            h.in().sns_lm_code[c], expected);
  }

  // Thermal codes at 0.125 C per LSB
  for (unsigned c = 0; c < kNumCores; ++c) {
    const double code_c = h.in().therm_lm_code[c] * 0.125;
    h.check(std::fabs(code_c - env.plant->temperature_c(c)) < 1.0, "thermal code of core %u", c);
  }

  // Telemetry units: 1/32 mV and 1/128 A, about once per interval
  uint64_t valid = 0;
  double volt = 0, curr = 0;
  for (unsigned n = 0; n < 4 * 533; ++n) {
    h.step();
    if (h.in().vr_lm_tel_valid[0]) {
      ++valid;
      volt = h.in().vr_lm_tel_volt[0] / 32.0;
      curr = h.in().vr_lm_tel_curr[0] / 128.0;
    }
  }
  h.check(valid >= 3 && valid <= 5, "telemetry valid %llu times in four intervals",
          static_cast<unsigned long long>(valid));
  h.check(std::fabs(volt - env.plant->vdie_mv(0)) < 2.0, "telemetry voltage %.1f mV", volt);
  double rail_amps = 0;
  for (unsigned c = 0; c < kCoresPerRail; ++c) rail_amps += env.plant->core_amps(c);
  h.check(std::fabs(curr - rail_amps) < 0.5, "telemetry current %.2f A, cores draw %.2f A", curr,
          rail_amps);
  return env.finish();
}

RegisterTest register_plant_check("plant_check", plant_check);

}  // namespace
}  // namespace lm
