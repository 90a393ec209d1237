// Checks of the plant itself against its own parameters, with the block idle.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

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
  auto sweep = [&](double& best_mhz, double& best_gain) {
    best_mhz = 0;
    best_gain = 0;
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
  };
  double best_mhz = 0, best_gain = 0;
  sweep(best_mhz, best_gain);
  h.note("PDN response peak at %.0f MHz, %.2f mV per A", best_mhz, best_gain);
  h.check(best_mhz >= 50 && best_mhz <= 150, "resonance at %.0f MHz within 50 to 150 MHz", best_mhz);
  h.check(best_gain > 1.5 * rail0.r_ohm * 1e3, "resonant peak above the DC impedance");

  // The resonance is a parameter of each rail and keeps its peak when moved
  env.plant->set_resonance(rail, 150.0);
  double moved_mhz = 0, moved_gain = 0;
  sweep(moved_mhz, moved_gain);
  env.plant->set_resonance(rail, env.params.rails[rail].resonance_mhz());
  h.note("moved to 150 MHz: peak at %.0f MHz, %.2f mV per A", moved_mhz, moved_gain);
  h.check(std::fabs(moved_mhz - 150.0) <= 10.0, "moved resonance peaks at %.0f MHz", moved_mhz);
  h.check(std::fabs(moved_gain - best_gain) < 0.2 * best_gain, "moved resonance keeps its peak");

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

  // Telemetry units: 1/32 mV and 1/32 A, about once per interval
  uint64_t valid = 0;
  double volt = 0, curr = 0;
  for (unsigned n = 0; n < 4 * 533; ++n) {
    h.step();
    if (h.in().vr_lm_tel_valid[0]) {
      ++valid;
      volt = h.in().vr_lm_tel_volt[0] / 32.0;
      curr = h.in().vr_lm_tel_curr[0] / 32.0;
    }
  }
  h.check(valid >= 3 && valid <= 5, "telemetry valid %llu times in four intervals",
          static_cast<unsigned long long>(valid));
  h.check(std::fabs(volt - env.plant->vdie_mv(0)) < 2.0, "telemetry voltage %.1f mV", volt);
  double rail_amps = 0;
  for (unsigned c = 0; c < kCoresPerRail; ++c) rail_amps += env.plant->core_amps(c);
  h.check(std::fabs(curr - rail_amps) < 0.5, "telemetry current %.2f A, cores draw %.2f A", curr,
          rail_amps);

  // Counts of one reset interval at the top ratio, every event at its peak
  // rate, stay below full scale
  {
    Plant bench(h, env.params, env.params.silicon_seed);
    std::string text = "name peak\nprofile peak";
    for (unsigned e = 0; e < kNumEvents; ++e) text += " " + std::to_string(e == 0 ? 1.0 : env.params.event_peak);
    text += "\nsegment 1000 peak\n";
    Workload peak;
    std::string error;
    h.check(peak.parse(text, &error), "peak workload: %s", error.c_str());
    const uint32_t top_ratio = (1u << kRatioW) - 1;
    const Plant::BenchReading reading = bench.bench(900.0, top_ratio, 60.0, &peak, kIntervalCyclesReset);
    const double full = static_cast<double>((1u << kActW) - 1);
    for (unsigned e = 0; e < kNumEvents; ++e) {
      double highest = 0;
      for (const std::vector<double>& counts : reading.counts) highest = std::max(highest, counts[e]);
      h.note("event %2u: prescale %u, highest count %.0f of %.0f at ratio %u", e, env.plant->count_prescale(e),
             highest, full, top_ratio);
      h.check(highest < full, "event %u count %.0f below full scale %.0f", e, highest, full);
    }
  }

  // Characterization: fitted event energies against the die's mean, both
  // per count
  double worst_event = 0;
  for (unsigned e = 0; e < kNumEvents; ++e) {
    double truth = 0;
    for (unsigned c = 0; c < kNumCores; ++c) truth += env.plant->true_event_nf(c, e) / kNumCores;
    truth *= env.plant->count_prescale(e);
    const double error = 100.0 * (env.meter_fit.event_nf[e] - truth) / truth;
    h.note("event %2u: fitted %.3f nF, die mean at 0.8 V %.3f nF, %+.1f%%", e,
           env.meter_fit.event_nf[e], truth, error);
    worst_event = std::max(worst_event, std::fabs(error));
  }
  h.note("meter coefficients scaled for dyn_shift %u", env.cfg.dyn_shift);
  h.note("leakage fit residual %.1f%% rms", 100.0 * env.meter_fit.leak_fit_rms);
  h.check(worst_event < 15.0, "fitted event energies within 15%% of the die (%.1f%%)", worst_event);
  h.check(env.meter_fit.leak_fit_rms < 0.1, "leakage fit residual below 10%%");

  // Tables: every core of a rail meets each point at the table's code over
  // the characterized temperatures, and the slowest one within a code of
  // the margin
  for (unsigned r = 0; r < kNumRails; ++r) {
    const VfTable& table = env.cfg.tables[r];
    h.note("rail %u table: ratio %u at code %u, ratio %u at code %u, ratio %u at code %u", r,
           table.ratio[0], table.vcode[0], table.ratio[16], table.vcode[16], table.ratio[31],
           table.vcode[31]);
    for (unsigned p = 0; p < 32; ++p) {
      const double mv = table.vcode[p] * 5.0;
      bool all_pass = true, slowest_close = false;
      for (unsigned c = r * kCoresPerRail; c < (r + 1) * kCoresPerRail; ++c) {
        for (double temp = 40.0; temp <= 110.0; temp += 10.0) {
          all_pass &= env.plant->bench_timing(c, mv - kTableMarginMv, table.ratio[p], temp);
          slowest_close |= !env.plant->bench_timing(c, mv - kTableMarginMv - 5.0, table.ratio[p], temp);
        }
      }
      h.check(all_pass && slowest_close, "rail %u point %u: code %u is the margin over the slowest core",
              r, p, table.vcode[p]);
    }
  }

  // A loop on one core droops its own sensor more than its neighbours'
  Workload loop, idle;
  if (kCoresPerRail >= 2 && env.load_workload("resonant", loop) && env.load_workload("idle", idle)) {
    env.plant->set_workload(&idle);
    env.plant->set_core_workload(0, &loop);
    // The block holds its reset throttle here, which the scale undoes
    env.plant->set_core_scale(0, 8.0);
    h.step(1000);
    double own_mv = 0, neighbour_mv = 0, own_code = 0, neighbour_code = 0, own_amps = 0, neighbour_amps = 0;
    const unsigned samples = 2000;
    for (unsigned n = 0; n < samples; ++n) {
      h.step();
      own_mv += env.plant->core_mv(0) / samples;
      neighbour_mv += env.plant->core_mv(1) / samples;
      own_code += (h.in().sns_lm_code[0] - env.plant->sensor_code_at(0, 0.0)) / samples;
      neighbour_code += (h.in().sns_lm_code[1] - env.plant->sensor_code_at(1, 0.0)) / samples;
      own_amps += env.plant->core_amps(0) / samples;
      neighbour_amps += env.plant->core_amps(1) / samples;
    }
    const double expected = env.params.local_r_ohm * (own_amps - neighbour_amps) * 1e3;
    h.note("core 0 loop: own %.1f mV, neighbour %.1f mV, local drop difference %.2f mV", own_mv,
           neighbour_mv, neighbour_mv - own_mv);
    h.check(expected > 0.5 && std::fabs(neighbour_mv - own_mv - expected) < 0.3,
            "local drop of the looping core %.2f mV, R x dI gives %.2f mV", neighbour_mv - own_mv,
            expected);
    h.check(own_code < neighbour_code - 0.5 * expected / 5.0 * env.params.sensor_k,
            "the looping core's sensor reads lower than its neighbour's (%.2f against %.2f codes)",
            own_code, neighbour_code);
    env.plant->set_workload(nullptr);
    env.plant->set_core_workload(0, nullptr);
    env.plant->set_core_scale(0, 1.0);
  }

  // The environment's bench characterization finds the local resistance
  Workload vector;
  if (env.load_workload("vector", vector)) {
    const LocalFit fit = characterize_local(h, env.params, {&vector}, 1100.0, 160, 60.0);
    for (unsigned r = 0; r < kNumRails; ++r) {
      h.note("rail %u: local resistance %.3f mOhm on the bench, largest core drop %.2f mV", r, fit.ohm[r] * 1e3,
             fit.worst_mv[r]);
      h.check(std::fabs(fit.ohm[r] / env.params.local_r_ohm - 1.0) < 0.03,
              "rail %u: bench local resistance %.3f mOhm within 3%% of the plant's %.3f mOhm", r, fit.ohm[r] * 1e3,
              env.params.local_r_ohm * 1e3);
    }
  }

  // Wake requests follow the workload, and a unit draws current only while granted
  Workload wake;
  if (env.load_workload("wake", wake)) {
    env.plant->set_workload(&wake);
    uint64_t rises = 0, mismatches = 0;
    std::vector<uint32_t> last(kNumCores, 0);
    const int watch = h.add_callback(Stage::kChecker, [&](Harness& hh) {
      for (unsigned c = 0; c < kNumCores; ++c) {
        const uint32_t request = hh.in().core_lm_wake_req[c];
        rises += (request & ~last[c]) != 0;
        last[c] = request;
        const uint32_t grant = hh.out().lm_core_wake_gnt[c];
        const double expected = ((grant & 1u) ? env.params.wake_amps[0] : 0.0) +
                                ((grant & 2u) ? env.params.wake_amps[1] : 0.0);
        mismatches += std::fabs(env.plant->core_wake_amps(c) - expected) > 1e-9;
      }
    });
    h.step(3 * wake.period());
    h.remove_callback(watch);
    h.check(rises >= 3 * 3 * kNumCores, "wake requests rose %llu times",
            static_cast<unsigned long long>(rises));
    h.check(mismatches == 0, "wake current follows the grants (%llu mismatches)",
            static_cast<unsigned long long>(mismatches));
    env.plant->set_workload(nullptr);
  }
  return env.finish();
}

// A fused offset 100 mV below the silicon on one rail must show up as
// timing failures on that rail alone, because the truth is each core's own
// curve and not the programmed table.
int wrong_fuse(const TestArgs& args) {
  TopEnv env(args);
  Harness& h = env.h;
  env.checker->set_timing_check(false);
  env.fuse_vf_offset[0] = -20;
  env.cfg.request.assign(kNumCores, 120);
  Workload compute;
  if (!env.load_workload("compute", compute)) return env.finish();
  if (!env.bring_up(kEnBlock | kEnDroop | kEnTherm | kEnVfseq | kEnAlloc)) return env.finish();
  env.plant->set_workload(&compute);
  h.check(env.wait_settled(400000), "settled at ratio 120");
  env.plant->clear_timing_failures();
  h.step(20 * env.cfg.interval_cycles);
  const std::vector<uint64_t> failures = env.plant->rail_failures();
  for (unsigned r = 0; r < kNumRails; ++r) {
    h.note("rail %u: %llu timing failures", r, static_cast<unsigned long long>(failures[r]));
    if (r == 0) {
      h.check(failures[r] > 0, "rail 0 with the low fuse fails timing");
    } else {
      h.check(failures[r] == 0, "rail %u with the right fuse meets timing", r);
    }
  }
  return env.finish();
}

RegisterTest register_plant_check("plant_check", plant_check);
RegisterTest register_wrong_fuse("wrong_fuse", wrong_fuse);

}  // namespace
}  // namespace lm
