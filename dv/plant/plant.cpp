// Electrical, thermal and agent models around lm_top for the top-level tests.
#include "plant.h"

#include <algorithm>
#include <cmath>

namespace lm {

namespace {

constexpr double kMvPerCode = 5.0;
constexpr double kMhzPerRatio = 25.0;
constexpr double kBlockMhz = 1000.0 / kCyclePs * 1000.0;

int clamp_int(int value, int low, int high) {
  return std::max(low, std::min(high, value));
}

// COUNT PRESCALE
// A core counts an event once every 2^shift events, with the smallest shift
// that keeps the count below full scale over the reset interval at the top
// of the clock ratio field and the event's peak rate. The divider runs free
// across snapshots, so an interval may start with 2^shift - 1 events already
// in it, and the fraction carried by the event phase adds one more.
unsigned count_shift(double peak_per_core_cycle) {
  const double top_ratio = static_cast<double>((1u << kRatioW) - 1);
  const double core_cycles = top_ratio * kMhzPerRatio / kBlockMhz * kIntervalCyclesReset;
  const uint64_t events = static_cast<uint64_t>(std::ceil(peak_per_core_cycle * core_cycles)) + 1;
  const uint64_t full = (uint64_t(1) << kActW) - 1;
  unsigned shift = 0;
  while (((events + (uint64_t(1) << shift) - 1) >> shift) >= full) ++shift;
  return shift;
}

}  // namespace

// V-F TABLE
uint32_t VfTable::need(uint32_t r, int offset) const {
  uint32_t code = vcode[31];
  for (unsigned i = 0; i < 32; ++i) {
    if (ratio[i] >= r) {
      code = vcode[i];
      break;
    }
  }
  return static_cast<uint32_t>(clamp_int(static_cast<int>(code) + offset, 0, 255));
}

uint32_t VfTable::fmax(uint32_t code, int offset) const {
  uint32_t best = 0;
  for (unsigned i = 0; i < 32; ++i) {
    const int point_need = clamp_int(static_cast<int>(vcode[i]) + offset, 0, 255);
    if (point_need <= static_cast<int>(code)) best = std::max(best, ratio[i]);
  }
  return best;
}

// PARAMETERS
PlantParams::PlantParams() {
  // A rail of eight cores is the reference; a rail with more cores has more
  // decoupling and a stiffer network, so droop per core current is unchanged.
  const double scale = static_cast<double>(kCoresPerRail) / 8.0;
  for (RailParams& rail : rails) {
    rail.r_ohm /= scale;
    rail.l_h /= scale;
    rail.c_f *= scale;
  }

  // clock, int, fp, vector, matrix, load, store, L2, branch, mispredict,
  // fetch, decode, fabric, TLB miss, prefetch, stall
  event_nf = {0.55, 0.25, 0.45, 1.2, 2.0, 0.3,  0.3,  0.9,
              0.1,  0.6,  0.2,  0.15, 2.5, 0.5, 0.3, 0.05};
}

void PlantParams::scale_sensors_to_width(unsigned sensor_w) {
  // Keep 0.6 V to 1.2 V inside the code range with room on both sides.
  const double full = static_cast<double>((1u << sensor_w) - 1);
  sensor_k = std::pow(2.0, static_cast<double>(sensor_w) - 8.0);
  if (sensor_w >= 10) sensor_k = 3.0;
  // 1.2 V is 240 voltage codes, placed at about 90% of the range.
  sensor_offset = 0.9 * full - sensor_k * 240.0;
  sensor_offset_spread = std::max(1.0, 4.0 * sensor_k);
  sensor_noise = 0.4 * std::min(1.0, sensor_k);
}

// PLANT
Plant::Plant(Harness& harness, const PlantParams& params, uint64_t seed)
    : harness_(harness),
      params_(params),
      rng_(seed),
      rails_(kNumRails),
      cores_(kNumCores),
      sensor_offset_(kNumCores, 0.0),
      sensor_fault_(kNumCores, SensorFault::kNone),
      sensor_fault_value_(kNumCores, 0),
      sensor_code_(kNumCores, 0),
      count_shift_(kNumEvents, 0),
      core_scale_(kNumCores, 1.0),
      extra_amps_(kNumRails, 0.0),
      extra_target_(kNumRails, 0.0),
      extra_ramp_(kNumRails, 1e9),
      vmean_sum_(kNumRails, 0.0),
      rail_mean_history_(kNumRails) {
  // Event 0 counts core clock cycles, one per cycle
  for (unsigned e = 0; e < kNumEvents; ++e) count_shift_[e] = count_shift(e == 0 ? 1.0 : params_.event_peak);

  for (unsigned c = 0; c < kNumCores; ++c) {
    sensor_offset_[c] = params_.sensor_offset + params_.sensor_offset_spread * normal_(rng_);
    cores_[c].event_frac.assign(kNumEvents, 0.0);
    cores_[c].running.assign(kNumEvents, 0);
    cores_[c].prescale_left.assign(kNumEvents, 0);
    cores_[c].snapshot.assign(kNumEvents, 0);
    cores_[c].bench_counts.assign(kNumEvents, 0.0);
  }

  // Silicon
  std::mt19937_64 silicon(params_.silicon_seed);
  std::normal_distribution<double> normal(0.0, 1.0);
  std::vector<double> event_factor(kNumEvents);
  for (unsigned e = 0; e < kNumEvents; ++e) {
    event_factor[e] = 1.0 + params_.event_error * normal(silicon);
  }
  for (unsigned c = 0; c < kNumCores; ++c) {
    const double dyn_scale = 1.0 + params_.dyn_spread * normal(silicon);
    cores_[c].event_nf.resize(kNumEvents);
    for (unsigned e = 0; e < kNumEvents; ++e) {
      cores_[c].event_nf[e] = params_.event_nf[e] * event_factor[e] * dyn_scale;
    }
    cores_[c].leak_scale = std::exp(params_.leak_spread * normal(silicon));
  }
  for (unsigned c = 0; c < kNumCores; ++c) {
    cores_[c].fmax_k = params_.fmax_k * (1.0 + params_.fmax_k_spread * normal(silicon));
    cores_[c].fmax_vt = params_.fmax_vt + params_.fmax_vt_spread * normal(silicon);
  }
  bench_rng_.seed(params_.silicon_seed + 1);
  drop_rng_.seed(params_.silicon_seed + 2);
}

void Plant::init(const std::vector<uint32_t>& vcode,
                 const std::vector<uint32_t>& ratio, double temp_c) {
  for (unsigned r = 0; r < kNumRails; ++r) {
    RailState& rail = rails_[r];
    rail.code_acked = vcode[r];
    rail.code_target = vcode[r];
    rail.code_requested = vcode[r];
    rail.v_reg = vcode[r] * kMvPerCode * 1e-3;
    rail.v_die = rail.v_reg;
    rail.v_min_cycle = rail.v_die;
    rail.i_l = 0;
    rail.busy = false;
    rail.droop_v = 0;
    rail.droop_target_v = 0;
  }
  for (unsigned c = 0; c < kNumCores; ++c) {
    cores_[c].ratio = ratio[c];
    cores_[c].ratio_new = ratio[c];
    cores_[c].ratio_now = ratio[c];
    cores_[c].clk_busy = false;
    cores_[c].temp_c = temp_c;
    cores_[c].therm_code = static_cast<uint32_t>(clamp_int(
        static_cast<int>(std::lround(temp_c / 0.125)), 0, 1023));
  }
  // Settle the network at the initial load before the first cycle.
  TopOutputs idle;
  for (unsigned n = 0; n < 2000; ++n) run_physics(idle);
  for (unsigned c = 0; c < kNumCores; ++c) {
    std::fill(cores_[c].running.begin(), cores_[c].running.end(), 0);
    std::fill(cores_[c].prescale_left.begin(), cores_[c].prescale_left.end(), 0);
    cores_[c].energy_nj = 0;
  }
  timing_failures_ = 0;
  failure_cycles_ = 0;
  std::fill(rail_failures_.begin(), rail_failures_.end(), 0);
  stretch_cycles_ = 0;
  current_ = IntervalEnergy();
  run_sensors();
  TopInputs& in = harness_.in();
  for (unsigned c = 0; c < kNumCores; ++c) {
    bench_codes_[c].fill(sensor_code_[c]);
    in.sns_lm_code[c] = sensor_code_[c];
    in.therm_lm_code[c] = cores_[c].therm_code;
  }
}

void Plant::attach() {
  if (attached_) return;
  attached_ = true;
  harness_.add_callback(Stage::kPlant, [this](Harness&) { on_edge(); });
}

void Plant::set_sensor_fault(unsigned core, SensorFault fault, uint32_t value) {
  sensor_fault_[core] = fault;
  sensor_fault_value_[core] = (fault == SensorFault::kStuck) ? sensor_code_[core] : value;
}

void Plant::force_sensor(unsigned core, uint32_t code) {
  sensor_fault_[core] = SensorFault::kForced;
  sensor_fault_value_[core] = code;
}

void Plant::set_vr_agent(unsigned rail, VrAgent agent, unsigned late_cycles) {
  rails_[rail].agent = agent;
  rails_[rail].late_cycles = late_cycles;
}

void Plant::set_clk_agent(unsigned core, ClkAgent agent) { cores_[core].agent = agent; }

void Plant::set_die_droop(unsigned rail, double codes, double codes_per_cycle) {
  rails_[rail].droop_target_v = codes * kMvPerCode * 1e-3;
  rails_[rail].droop_step_v = codes_per_cycle * kMvPerCode * 1e-3;
}

uint32_t Plant::core_ratio(unsigned core) const {
  const CoreState& state = cores_[core];
  return state.clk_busy ? std::max(state.ratio, state.ratio_new) : state.ratio;
}

double Plant::core_ratio_running(unsigned core) const {
  const CoreState& state = cores_[core];
  if (!state.clk_busy) return state.ratio;
  if (params_.clk_mode == ClkMode::kSwitch) return std::max(state.ratio, state.ratio_new);
  return state.ratio_now;
}

double Plant::pkg_watts() const {
  double sum = 0;
  for (const auto& core : cores_) sum += core.watts;
  return sum;
}

double Plant::sensor_code_at(unsigned core, double vdie_mv) const {
  const double drift = params_.sensor_drift_per_c * (cores_[core].temp_c - 60.0);
  return params_.sensor_k * vdie_mv / kMvPerCode + sensor_offset_[core] + drift;
}

const std::vector<double>& Plant::rail_mean_mv_history(unsigned rail) const {
  return rail_mean_history_[rail];
}

double Plant::leak_amps(unsigned core, double v, double t) const {
  const double subthreshold = params_.leak_a_ref * std::exp((v - 0.8) / params_.leak_v_slope) *
                              std::exp((t - 60.0) / params_.leak_t_slope);
  const double gate = params_.leak_gate_a * std::pow(std::max(0.0, v) / 0.8, 3.0);
  return cores_[core].leak_scale * (subthreshold + gate);
}

uint32_t Plant::count_events(CoreState& core, unsigned event, uint64_t events) {
  const unsigned shift = count_shift_[event];
  const uint64_t total = core.prescale_left[event] + events;
  core.prescale_left[event] = static_cast<uint32_t>(total & ((uint64_t(1) << shift) - 1));
  return static_cast<uint32_t>(total >> shift);
}

double Plant::fmax_ratio(unsigned core, double v, double temp_c) const {
  if (!params_.timing_tables.empty()) {
    const double code = std::floor(v * 1e3 / kMvPerCode + 1e-9);
    return params_.timing_tables[rail_of_core(core)].fmax(
        static_cast<uint32_t>(std::max(0.0, std::min(255.0, code))), 0);
  }
  const CoreState& state = cores_[core];
  const double vt = state.fmax_vt + params_.fmax_vt_per_c * (temp_c - 60.0);
  const double k = state.fmax_k * (1.0 + params_.fmax_k_per_c * (temp_c - 60.0));
  if (v <= vt) return 0.0;
  return k * std::pow(v - vt, params_.fmax_alpha) / v;
}

// CYCLE
void Plant::on_edge() {
  cycle_ = harness_.cycle();
  const TopOutputs& out = harness_.out();
  run_agents(out);
  run_wake(out);
  run_physics(out);
  run_sensors();
  TopInputs& in = harness_.in();
  for (unsigned c = 0; c < kNumCores; ++c) {
    in.sns_lm_code[c] = sensor_code_[c];
    in.therm_lm_code[c] = cores_[c].therm_code;
  }
  run_activity_port(out);
  run_telemetry();
  run_alert();
}

// REGULATOR AND CLOCK AGENTS
void Plant::run_agents(const TopOutputs& out) {
  TopInputs& in = harness_.in();
  const bool block_reset = !in.rst_n;

  for (unsigned r = 0; r < kNumRails; ++r) {
    RailState& rail = rails_[r];
    const bool req = out.lm_vr_req[r] != 0;
    in.vr_lm_ack[r] = 0;

    // After an acknowledge in cycle t the request is still high in t+1 and
    // must be low in t+2, so a new transfer can start in t+3 at the earliest.
    bool fresh = true;
    if (rail.holdoff > 0) {
      if (rail.holdoff == 1 && req && !block_reset) ++protocol_errors_;
      --rail.holdoff;
      fresh = false;
    }

    if (!rail.busy && req && fresh && !block_reset) {
      rail.busy = true;
      rail.arrived = false;
      rail.code_requested = out.lm_vr_code[r];
      if (rail.agent != VrAgent::kDead) rail.code_target = out.lm_vr_code[r];
      const double slew = params_.slew_mv_per_us[out.lm_vr_slew[r] & 7];
      rail.slew_v_per_ns = slew * 1e-6;
      rail.ack_wait = params_.vr_ack_delay +
                      (rail.agent == VrAgent::kLateAck ? rail.late_cycles : 0);
      ++rail.requests;
    } else if (rail.busy && req && !block_reset) {
      if (out.lm_vr_code[r] != rail.code_requested) ++protocol_errors_;
    }

    // A transfer cut off by a block reset still completes and acknowledges.
    if (rail.busy && rail.arrived && rail.agent != VrAgent::kNeverAck && rail.agent != VrAgent::kDead) {
      if (rail.ack_wait > 0) {
        --rail.ack_wait;
      } else {
        in.vr_lm_ack[r] = 1;
        rail.busy = false;
        rail.code_acked = rail.code_target;
        rail.holdoff = 2;
        ++rail.acks;
      }
    }
  }

  for (unsigned c = 0; c < kNumCores; ++c) {
    CoreState& core = cores_[c];
    const bool req = out.lm_clk_req[c] != 0;
    in.clk_lm_ack[c] = 0;
    bool fresh = true;
    if (core.holdoff > 0) {
      if (core.holdoff == 1 && req && !block_reset) ++protocol_errors_;
      --core.holdoff;
      fresh = false;
    }

    if (!core.clk_busy && req && fresh && !block_reset) {
      core.clk_busy = true;
      core.ratio_new = out.lm_clk_ratio[c];
      core.ratio_now = core.ratio;
      core.lock_count = params_.clk_lock_cycles;
      ++core.clk_requests;
    } else if (core.clk_busy && req && !block_reset) {
      if (out.lm_clk_ratio[c] != core.ratio_new) ++protocol_errors_;
    }

    if (core.clk_busy) {
      if (core.lock_count > 0) {
        const double step = (static_cast<double>(core.ratio_new) - core.ratio) /
                            std::max(1u, params_.clk_lock_cycles);
        core.ratio_now = core.ratio_now + step;
        --core.lock_count;
      } else if (core.agent != ClkAgent::kNeverAck) {
        core.ratio = core.ratio_new;
        core.ratio_now = core.ratio_new;
        core.clk_busy = false;
        in.clk_lm_ack[c] = 1;
        core.holdoff = 2;
        ++core.clk_acks;
      } else {
        // Locked at the new ratio but never reports it.
        core.ratio_now = core.ratio_new;
      }
    }
  }
}

// WAKE REQUESTS AND UNIT CURRENT
void Plant::run_wake(const TopOutputs& out) {
  TopInputs& in = harness_.in();
  const bool have_outputs = !out.lm_core_wake_gnt.empty();
  const uint64_t now = harness_.cycle() + workload_offset_;
  for (unsigned c = 0; c < kNumCores; ++c) {
    CoreState& core = cores_[c];
    const uint32_t grant = have_outputs ? out.lm_core_wake_gnt[c] & 3u : 0u;
    const uint32_t request = in.core_lm_wake_req[c] & 3u;
    double amps = 0;
    for (unsigned k = 0; k < kNumWake; ++k) {
      const bool granted = (grant >> k) & 1u;
      const bool was_granted = (core.wake_gnt >> k) & 1u;
      // The grant follows the request by a few cycles at either end, so a
      // grant that rises long after the request fell is a protocol error.
      if (granted && !was_granted) {
        ++core.wake_grants;
        if (core.wake_req_low[k] > 4 && !harness_.in_reset()) ++protocol_errors_;
      }
      if (granted) amps += params_.wake_amps[k];
      core.wake_req_low[k] = ((request >> k) & 1u) ? 0 : core.wake_req_low[k] + 1;
    }
    core.wake_gnt = grant;
    core.wake_amps = amps;

    const Workload* workload = core_workload_[c] ? core_workload_[c] : workload_;
    uint32_t next = workload ? workload->wake(c, now + 1) : 0u;
    if (wake_override_[c] >= 0) next = static_cast<uint32_t>(wake_override_[c]) & 3u;
    in.core_lm_wake_req[c] = next;
  }
}

// PDN, CORE CURRENT AND TIMING TRUTH
void Plant::run_physics(const TopOutputs& out) {
  const double dt_ns = params_.cycle_ns / params_.substeps;
  const double dt_s = dt_ns * 1e-9;
  const double cycle_s = params_.cycle_ns * 1e-9;
  const uint64_t now = cycle_ + workload_offset_;
  const bool have_outputs = !out.lm_core_stretch.empty();

  std::vector<double> rail_amps(kNumRails, 0.0);

  for (unsigned c = 0; c < kNumCores; ++c) {
    CoreState& core = cores_[c];
    const unsigned r = rail_of_core(c);
    const double v = rails_[r].v_die;
    const bool stretch = (have_outputs && out.lm_core_stretch[c] != 0) || bench_core_[c].stretch;
    const unsigned throttle = std::max(have_outputs ? out.lm_core_throttle[c] : 0u, bench_core_[c].throttle);

    // A stretched cycle runs at half the core frequency, and each throttle
    // level removes an eighth of the issue activity.
    double core_cycles = core_ratio_running(c) * kMhzPerRatio / kBlockMhz;
    if (stretch) core_cycles *= 0.5;
    const double issue = 1.0 - throttle / 8.0;

    double energy_j = 0;
    const Workload* workload = core_workload_[c] ? core_workload_[c] : workload_;
    if (workload != nullptr) {
      const std::vector<double>& rates = workload->rates(c, now);
      const double scale = activity_scale_ * core_scale_[c];
      for (unsigned e = 0; e < kNumEvents; ++e) {
        const double activity = (e == 0) ? 1.0 : issue * scale;
        core.event_frac[e] += rates[e] * activity * core_cycles;
        const double whole = std::floor(core.event_frac[e]);
        core.event_frac[e] -= whole;
        const uint32_t counted = count_events(core, e, static_cast<uint64_t>(whole));
        const uint64_t limit = (1ull << kActW) - 1;
        core.running[e] = static_cast<uint32_t>(std::min<uint64_t>(limit, uint64_t(core.running[e]) + counted));
        core.bench_counts[e] += counted;
        energy_j += whole * core.event_nf[e] * 1e-9 * v * v;
      }
      energy_j *= 1.0 + params_.short_circuit_per_v * (v - 0.8);
    }
    const double leak = leak_amps(c, v, core.temp_c);
    core.amps = energy_j / (v * cycle_s) + leak + core.wake_amps;
    core.watts = core.amps * v;
    core.energy_nj += core.watts * cycle_s * 1e9;
    rail_amps[r] += core.amps;

    // Thermal RC, one pole per core
    const double t_target = params_.t_ambient_c + params_.r_th_c_per_w * core.watts;
    const double alpha = params_.cycle_ns * 1e-3 / params_.tau_th_us;
    core.temp_c += (t_target - core.temp_c) * alpha;
    if (bench_) core.temp_c = bench_temp_c_;
  }

  for (unsigned r = 0; r < kNumRails; ++r) {
    RailState& rail = rails_[r];
    const RailParams& p = params_.rails[r];
    const double target = rail.code_target * kMvPerCode * 1e-3;
    rail.v_min_cycle = rail.v_die;
    rail.i_peak = rail.i_l;
    for (int s = 0; s < params_.substeps; ++s) {
      const double extra_step = extra_ramp_[r] * dt_ns;
      double& extra = extra_amps_[r];
      if (std::fabs(extra_target_[r] - extra) <= extra_step) {
        extra = extra_target_[r];
      } else {
        extra += (extra_target_[r] > extra) ? extra_step : -extra_step;
      }
      if (bench_) {
        rail.v_reg = bench_supply_v_;
      } else if (rail.busy || rail.v_reg != target) {
        const double step = rail.slew_v_per_ns * dt_ns;
        if (std::fabs(target - rail.v_reg) <= step || step <= 0) {
          rail.v_reg = target;
        } else {
          rail.v_reg += (target > rail.v_reg) ? step : -step;
        }
      }
      if (params_.ideal_rails) {
        const double droop_step = rail.droop_step_v / params_.substeps;
        if (std::fabs(rail.droop_target_v - rail.droop_v) <= droop_step || droop_step <= 0) {
          rail.droop_v = rail.droop_target_v;
        } else {
          rail.droop_v += (rail.droop_target_v > rail.droop_v) ? droop_step : -droop_step;
        }
        rail.i_l = rail_amps[r] + extra;
        rail.v_die = rail.v_reg - rail.droop_v;
      } else {
        // Semi-implicit Euler, stable at several steps per resonance period.
        rail.i_l += (rail.v_reg - rail.v_die - p.r_ohm * rail.i_l) / p.l_h * dt_s;
        rail.v_die += (rail.i_l - rail_amps[r] - extra) / p.c_f * dt_s;
      }
      rail.v_min_cycle = std::min(rail.v_min_cycle, rail.v_die);
      rail.i_peak = std::max(rail.i_peak, rail.i_l);
      if (p.alert_sense_ns > 0) rail.i_sense += (rail.i_l - rail.i_sense) * std::min(1.0, dt_ns / p.alert_sense_ns);
    }
    if (p.alert_sense_ns <= 0) rail.i_sense = rail.i_peak;
    if (rail.busy && rail.v_reg == target) rail.arrived = true;
    rail.tel_v_sum += rail.v_die;
    rail.tel_i_sum += rail.i_l;
    ++rail.tel_count;
    vmean_sum_[r] += rail.v_die * 1e3;
    vreg_sum_[r] += rail.v_reg * 1e3;
  }
  ++vmean_count_;

  // Local drop from the rail to each core
  for (unsigned c = 0; c < kNumCores; ++c) {
    cores_[c].v_local = rails_[rail_of_core(c)].v_min_cycle - params_.local_r_ohm * cores_[c].amps;
  }

  // Timing truth, each core against its own silicon at its own voltage
  if (have_outputs) {
    bool any = false;
    for (unsigned c = 0; c < kNumCores; ++c) {
      if (out.lm_core_throttle[c] != 0 || bench_core_[c].throttle != 0) ++rail_throttle_cycles_[rail_of_core(c)];
      if (out.lm_core_stretch[c] || bench_core_[c].stretch) {
        ++stretch_cycles_;
        ++rail_stretch_cycles_[rail_of_core(c)];
        continue;
      }
      const CoreState& core = cores_[c];
      if (core_ratio_running(c) > fmax_ratio(c, core.v_local, core.temp_c)) {
        if (timing_failures_ == 0) {
          first_failure_cycle_ = cycle_;
          first_failure_core_ = c;
        }
        ++timing_failures_;
        ++rail_failures_[rail_of_core(c)];
        any = true;
      }
    }
    failure_cycles_ += any;
  }

  // Thermal sensors update at a fixed period and hold in between.
  if (cycle_ % params_.therm_update_cycles == 0) {
    for (unsigned c = 0; c < kNumCores; ++c) {
      cores_[c].therm_code = static_cast<uint32_t>(clamp_int(
          static_cast<int>(std::lround(cores_[c].temp_c / 0.125)), 0, 1023));
    }
  }
}

// DROOP SENSORS
void Plant::run_sensors() {
  const int full = static_cast<int>((1u << kSensorW) - 1);
  for (unsigned c = 0; c < kNumCores; ++c) {
    double code = sensor_code_at(c, cores_[c].v_local * 1e3);
    double noise = params_.sensor_noise;
    if (sensor_fault_[c] == SensorFault::kNoise) noise = 6.0 * std::max(1.0, params_.sensor_k);
    code += noise * normal_(rng_);
    int value = clamp_int(static_cast<int>(std::lround(code)), 0, full);
    switch (sensor_fault_[c]) {
      case SensorFault::kStuck:
      case SensorFault::kStuckLow:
      case SensorFault::kRangeHigh:
      case SensorFault::kRangeLow:
      case SensorFault::kForced:
        value = static_cast<int>(sensor_fault_value_[c]);
        break;
      default:
        break;
    }
    sensor_code_[c] = static_cast<uint32_t>(clamp_int(value, 0, full));

    std::array<uint32_t, kBenchDelayMax + 1>& codes = bench_codes_[c];
    std::copy_backward(codes.begin(), codes.end() - 1, codes.end());
    codes[0] = sensor_code_[c];
    run_bench(c, codes[std::min(bench_response_.delay, kBenchDelayMax)]);
  }
}

// BENCH RESPONSE
// Without a delay it runs on the code of the cycle in which the block
// registers it, so the response has no latency at all.
void Plant::run_bench(unsigned core, uint32_t code) {
  BenchCore& bench = bench_core_[core];
  const BenchLevels& levels = bench_levels_[core];
  const BenchResponse& response = bench_response_;
  if (levels.set[0] == 0 && levels.set[1] == 0) {
    bench = BenchCore{};
    return;
  }

  const bool masked = response.level1_window && bench.run >= response.window;
  bench.run = code < levels.release[0] ? std::min(bench.run + 1, 255u) : 0;
  bool rise = false;
  for (unsigned l = 0; l < 2; ++l) {
    const bool off = levels.set[l] == 0 || (l == 0 && masked);
    const bool level = !off && (code < levels.set[l] || (bench.level[l] && code < levels.release[l]));
    rise |= level && !bench.level[l];
    bench.level[l] = level;
  }
  const bool* active = bench.level;

  if (!bench.stretch) {
    bench.stretch = active[1];
    bench.left = active[1] ? std::max(1u, response.stretch_hold) - 1 : 0;
  } else {
    bench.stretch = active[1] || bench.left != 0;
    bench.left = bench.left ? bench.left - 1 : 0;
  }

  const unsigned target = std::max(active[0] ? response.throttle[0] : 0u, active[1] ? response.throttle[1] : 0u);
  if (target >= bench.throttle || rise) {
    bench.throttle = std::max(target, bench.throttle);
    bench.dwell = 0;
  } else if (bench.dwell + 1 >= response.ramp_dwell) {
    --bench.throttle;
    bench.dwell = 0;
  } else {
    ++bench.dwell;
  }
}

// ACTIVITY COUNT PORT
void Plant::run_activity_port(const TopOutputs& out) {
  TopInputs& in = harness_.in();
  for (unsigned c = 0; c < kNumCores; ++c) {
    const uint32_t index = std::min<uint32_t>(act_idx_last_, kNumEvents - 1);
    in.core_lm_act_count[c] = cores_[c].snapshot[index];
  }
  act_idx_last_ = out.lm_core_act_idx;
  if (out.lm_core_act_snap) {
    for (auto& core : cores_) {
      core.snapshot = core.running;
      std::fill(core.running.begin(), core.running.end(), 0);
    }
    close_interval();
  }
}

void Plant::close_interval() {
  IntervalEnergy record;
  record.end_cycle = harness_.cycle();
  for (unsigned c = 0; c < kNumCores; ++c) {
    record.core_nj[c] = cores_[c].energy_nj;
    record.rail_nj[rail_of_core(c)] += cores_[c].energy_nj;
    record.pkg_nj += cores_[c].energy_nj;
    cores_[c].energy_nj = 0;
  }
  for (unsigned r = 0; r < kNumRails; ++r) {
    record.rail_vmean_mv[r] = vmean_count_ ? vmean_sum_[r] / vmean_count_ : 0.0;
    record.rail_vreg_mv[r] = vmean_count_ ? vreg_sum_[r] / vmean_count_ : 0.0;
    vreg_sum_[r] = 0;
    rail_mean_history_[r].push_back(record.rail_vmean_mv[r]);
    vmean_sum_[r] = 0;
  }
  vmean_count_ = 0;
  intervals_.push_back(record);
}

// TELEMETRY
void Plant::run_telemetry() {
  TopInputs& in = harness_.in();
  const uint64_t now = harness_.cycle();
  ++tel_cycle_;
  const bool window_end = tel_cycle_ % params_.tel_period == 0;
  for (unsigned r = 0; r < kNumRails; ++r) {
    RailState& rail = rails_[r];
    in.vr_lm_tel_valid[r] = 0;
    if (window_end && rail.tel_count > 0) {
      const double v = rail.tel_v_sum / rail.tel_count;
      const double i = rail.tel_i_sum / rail.tel_count;
      const uint32_t volt = static_cast<uint32_t>(
          clamp_int(static_cast<int>(std::lround(v * 1e3 * 32.0)), 0, 65535));
      const uint32_t curr = static_cast<uint32_t>(
          clamp_int(static_cast<int>(std::lround(i * 32.0)), 0, 65535));
      rail.tel_pending.push_back({now + params_.tel_latency, {volt, curr}});
      rail.tel_v_sum = 0;
      rail.tel_i_sum = 0;
      rail.tel_count = 0;
    }
    if (!rail.tel_pending.empty() && rail.tel_pending.front().first <= now) {
      in.vr_lm_tel_valid[r] = 1;
      in.vr_lm_tel_volt[r] = rail.tel_pending.front().second.first;
      in.vr_lm_tel_curr[r] = rail.tel_pending.front().second.second;
      rail.tel_pending.erase(rail.tel_pending.begin());
    }
  }
}

// REGULATOR ALERT
// The comparator runs whether or not the block is in reset.
void Plant::run_alert() {
  for (unsigned r = 0; r < kNumRails; ++r) {
    RailState& rail = rails_[r];
    const RailParams& p = params_.rails[r];
    if (!rail.alert_compare && rail.i_sense > p.alert_amps) {
      rail.alert_compare = true;
    } else if (rail.alert_compare && rail.i_sense < p.alert_amps - p.alert_hysteresis_amps) {
      rail.alert_compare = false;
    }

    bool level = rail.alert_compare;
    if (p.alert_delay_cycles > 0) {
      rail.alert_line.push_back(rail.alert_compare);
      level = false;
      while (rail.alert_line.size() > p.alert_delay_cycles) {
        level = rail.alert_line.front();
        rail.alert_line.pop_front();
      }
    }
    rail.alert_rises += level && !rail.alert;
    rail.alert = level;
    harness_.set_plant_alert(r, level);
  }
}

// BENCH
Plant::BenchReading Plant::bench(double supply_mv, uint32_t ratio, double temp_c,
                                 const Workload* workload, unsigned cycles) {
  bench_ = true;
  bench_supply_v_ = supply_mv * 1e-3;
  bench_temp_c_ = temp_c;
  set_workload(workload);
  for (CoreState& core : cores_) {
    core.ratio = ratio;
    core.ratio_new = ratio;
    core.ratio_now = ratio;
    core.clk_busy = false;
    core.wake_amps = 0;
    core.temp_c = temp_c;
  }

  // Settle the network and the event phases, then measure
  const TopOutputs none;
  const unsigned settle = 400;
  for (unsigned n = 0; n < settle; ++n) {
    ++cycle_;
    run_physics(none);
  }
  for (CoreState& core : cores_) std::fill(core.bench_counts.begin(), core.bench_counts.end(), 0.0);
  std::vector<double> volt_sum(kNumRails, 0.0), amp_sum(kNumRails, 0.0), drop_sum(kNumCores, 0.0);
  for (unsigned n = 0; n < cycles; ++n) {
    ++cycle_;
    run_physics(none);
    for (unsigned r = 0; r < kNumRails; ++r) {
      volt_sum[r] += rails_[r].v_die;
      amp_sum[r] += rails_[r].i_l;
    }
    for (unsigned c = 0; c < kNumCores; ++c) drop_sum[c] += rails_[rail_of_core(c)].v_min_cycle - cores_[c].v_local;
  }

  BenchReading reading;
  reading.seconds = cycles * params_.cycle_ns * 1e-9;
  std::normal_distribution<double> error(0.0, bench_accuracy_);
  for (unsigned r = 0; r < kNumRails; ++r) {
    reading.rail_mv.push_back(volt_sum[r] / cycles * 1e3 * (1.0 + error(bench_rng_)));
    reading.rail_amps.push_back(amp_sum[r] / cycles * (1.0 + error(bench_rng_)));
  }
  for (const CoreState& core : cores_) reading.counts.push_back(core.bench_counts);
  for (unsigned c = 0; c < kNumCores; ++c) {
    reading.core_drop_mv.push_back(drop_sum[c] / cycles * 1e3 * (1.0 + error(drop_rng_)));
  }
  bench_ = false;
  return reading;
}

}  // namespace lm
