// Electrical, thermal and agent models around lm_top for the top-level tests.
#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <deque>
#include <limits>
#include <random>
#include <string>
#include <vector>

#include "harness.h"
#include "workload.h"

namespace lm {

// V-F TABLE
// A table as programmed into the block. The plant's timing truth is its own
// silicon model and never this table.
struct VfTable {
  std::array<uint32_t, 32> ratio{};
  std::array<uint32_t, 32> vcode{};

  // Code of the first point whose ratio is at least r, plus the fused offset,
  // clamped to the code range. Above the last point the last code is used.
  uint32_t need(uint32_t r, int offset) const;
  // Highest point ratio whose need is at most the code, 0 if none.
  uint32_t fmax(uint32_t code, int offset) const;

};

enum class ClkMode { kRamp, kSwitch };

// PARAMETERS
struct RailParams {
  double r_ohm = 0.2e-3;  // regulator to die, for a rail of eight cores
  double l_h = 1.0e-12;
  double c_f = 2.5e-6;  // resonance near 100 MHz

  // Fast over-current alert of the regulator. The regulator senses its own
  // phase current, which the package network's ringing near 100 MHz does
  // not reach, so the comparator takes the inductor current through a
  // first-order low-pass (0 takes the highest current of each cycle). It
  // rises above the threshold, falls below the threshold less the
  // hysteresis, and reaches vr_lm_alert after the comparator delay. The
  // threshold at the maximum turns it off.
  double alert_amps = std::numeric_limits<double>::max();
  double alert_hysteresis_amps = 2.0;
  unsigned alert_delay_cycles = 4;
  double alert_sense_ns = 200.0;

  double resonance_mhz() const { return 1e-6 / (2.0 * M_PI * std::sqrt(l_h * c_f)); }
  // Moves the resonance and keeps the characteristic impedance and the
  // damping, so the peak droop per ampere stays the same.
  void set_resonance(double mhz) {
    const double factor = resonance_mhz() / mhz;
    l_h *= factor;
    c_f *= factor;
  }
};

struct PlantParams {
  int substeps = 8;
  double cycle_ns = 1.876;
  std::vector<RailParams> rails = std::vector<RailParams>(kNumRails);

  // Nominal dynamic energy per event in nF (energy = c x V^2). Event 0 counts
  // core clock cycles.
  std::vector<double> event_nf;
  double short_circuit_per_v = 0.3;  // relative energy per event per V above 0.8 V
  double event_peak = 2.0;  // events per core cycle, every event but the clock
  double leak_a_ref = 0.34;  // subthreshold, per core at 0.8 V and 60 C
  double leak_v_slope = 0.25;  // V per e-fold
  double leak_t_slope = 35.0;  // C per e-fold
  double leak_gate_a = 0.06;  // gate leakage per core at 0.8 V, cubic in V

  // Silicon of this die, drawn once from its own seed so that every test sees
  // the same part whatever its stimulus seed
  uint64_t silicon_seed = 7;
  double event_error = 0.03;  // true energy of each event against the nominal
  double dyn_spread = 0.03;  // per-core dynamic energy
  double leak_spread = 0.15;  // per-core leakage, log-normal

  // Sensors
  double sensor_k = 1.0;  // codes per voltage code
  double sensor_offset = -60.0;  // codes
  double sensor_offset_spread = 4.0;
  double sensor_drift_per_c = -0.02;  // codes per C from 60 C
  double sensor_noise = 0.4;  // codes rms

  // Thermal
  double t_ambient_c = 45.0;
  double r_th_c_per_w = 2.5;
  double tau_th_us = 100.0;
  unsigned therm_update_cycles = 1066;

  // Regulator
  std::array<double, 8> slew_mv_per_us{{1.25, 2.5, 5, 10, 20, 40, 80, 160}};
  unsigned vr_ack_delay = 4;  // cycles after arrival
  unsigned tel_period = 533;  // cycles
  unsigned tel_latency = 100;  // cycles from window end to valid

  // Clock generators. A ramping generator moves the frequency linearly from
  // the old to the new ratio over the lock time. A switching one runs the
  // core at the larger of the two from the request on, the worst the
  // interface allows.
  unsigned clk_lock_cycles = 40;
  ClkMode clk_mode = ClkMode::kRamp;

  // Current of a powered vector or matrix unit per core, drawn from the cycle
  // its grant rises to the cycle it falls.
  std::array<double, kNumWake> wake_amps{{3.0, 6.0}};

  // Timing of each core, fmax(V, T) = k (V - vt)^alpha / V in ratio units,
  // with a threshold that falls and a k that falls as the core heats
  double fmax_k = 450.0;
  double fmax_vt = 0.54;  // V at 60 C
  double fmax_alpha = 1.3;
  double fmax_vt_per_c = -0.8e-3;  // V per C
  double fmax_k_per_c = -2.0e-3;  // relative per C
  double fmax_k_spread = 0.02;  // relative rms across cores
  double fmax_vt_spread = 8e-3;  // V rms across cores

  // Local network from the rail to each core and its sensor
  double local_r_ohm = 0.5e-3;

  // Ideal rails for tests written in voltage codes. The die sits at the
  // regulator output less a droop that the test sets, with no network in
  // between. With timing tables a core meets timing up to its rail's table
  // fmax at the die voltage rounded down to a whole code, and the silicon
  // model above is not used.
  bool ideal_rails = false;
  std::vector<VfTable> timing_tables;

  PlantParams();
  // Sensor gain and offset that keep codes inside the range of SENSOR_W.
  void scale_sensors_to_width(unsigned sensor_w);
};

// FAULTS AND AGENT OPTIONS
enum class SensorFault {
  kNone,
  kStuck,       // held at the code it had
  kStuckLow,    // held at a value in range but below every threshold
  kRangeHigh,   // above the programmed range
  kRangeLow,    // below the programmed range
  kNoise,       // large noise
  kForced,      // a test drives the code directly
};

// A dead regulator takes a request and then neither moves nor acknowledges.
enum class VrAgent { kNormal, kNeverAck, kLateAck, kDead };
enum class ClkAgent { kNormal, kNeverAck };

// PER-INTERVAL RECORD
struct IntervalEnergy {
  uint64_t end_cycle = 0;  // snapshot cycle that ends the interval
  double pkg_nj = 0;
  std::vector<double> rail_nj = std::vector<double>(kNumRails, 0.0);
  std::vector<double> core_nj = std::vector<double>(kNumCores, 0.0);
  std::vector<double> rail_vmean_mv = std::vector<double>(kNumRails, 0.0);  // die
  std::vector<double> rail_vreg_mv = std::vector<double>(kNumRails, 0.0);  // regulator output
};

// PLANT
class Plant {
 public:
  Plant(Harness& harness, const PlantParams& params, uint64_t seed);

  // Steady state at the given regulator codes and core ratios.
  void init(const std::vector<uint32_t>& vcode,
            const std::vector<uint32_t>& ratio, double temp_c);
  // Registers the plant as the first edge callback.
  void attach();

  // Activity
  void set_workload(const Workload* workload) {
    workload_ = workload;
    std::fill(core_workload_.begin(), core_workload_.end(), nullptr);
  }
  // A core-specific workload takes precedence over the common one.
  void set_core_workload(unsigned core, const Workload* workload) {
    core_workload_[core] = workload;
  }
  void set_activity_scale(double scale) { activity_scale_ = scale; }
  void set_core_scale(unsigned core, double scale) { core_scale_[core] = scale; }
  void set_workload_offset(uint64_t cycle) { workload_offset_ = cycle; }
  // Wake requests follow the workload unless a test drives them (bits, or -1
  // to hand them back to the workload).
  void set_wake_request(unsigned core, int bits) { wake_override_[core] = bits; }

  // Faults and agents
  void set_sensor_fault(unsigned core, SensorFault fault, uint32_t value = 0);
  void force_sensor(unsigned core, uint32_t code);
  void set_sensor_noise(double rms) { params_.sensor_noise = rms; }
  void set_vr_agent(unsigned rail, VrAgent agent, unsigned late_cycles = 0);
  void set_clk_agent(unsigned core, ClkAgent agent);
  void set_interval_cycles(unsigned cycles) { params_.tel_period = cycles; }
  void set_clk_mode(ClkMode mode) { params_.clk_mode = mode; }
  void set_resonance(unsigned rail, double mhz) { params_.rails[rail].set_resonance(mhz); }
  void set_alert(unsigned rail, double amps, double hysteresis_amps, unsigned delay_cycles) {
    params_.rails[rail].alert_amps = amps;
    params_.rails[rail].alert_hysteresis_amps = hysteresis_amps;
    params_.rails[rail].alert_delay_cycles = delay_cycles;
  }
  void set_alert_off(unsigned rail) { params_.rails[rail].alert_amps = std::numeric_limits<double>::max(); }
  // Droop of an ideal rail below its regulator output in voltage codes,
  // reached at the given rate
  void set_die_droop(unsigned rail, double codes, double codes_per_cycle);
  void set_sensor_offset(unsigned core, double codes) { sensor_offset_[core] = codes; }
  const PlantParams& params() const { return params_; }
  // Extra load current per rail, in A, on top of the cores, reached by a
  // linear ramp over the given time.
  void set_rail_extra_current(unsigned rail, double amps, double ramp_ns = 0.0) {
    extra_target_[rail] = amps;
    extra_ramp_[rail] = ramp_ns > 0 ? std::fabs(amps - extra_amps_[rail]) / ramp_ns : 1e9;
  }

  // State
  double vdie_mv(unsigned rail) const { return rails_[rail].v_die * 1e3; }
  double vreg_mv(unsigned rail) const { return rails_[rail].v_reg * 1e3; }
  double vdie_min_cycle_mv(unsigned rail) const { return rails_[rail].v_min_cycle * 1e3; }
  // Lowest voltage at the core in the last cycle, after its local drop
  double core_mv(unsigned core) const { return cores_[core].v_local * 1e3; }
  double core_amps(unsigned core) const { return cores_[core].amps; }
  // Activity count of the last snapshot, as the core returns it
  uint32_t snapshot_count(unsigned core, unsigned event) const { return cores_[core].snapshot[event]; }
  double core_wake_amps(unsigned core) const { return cores_[core].wake_amps; }
  // True energy of one event on a core at 0.8 V, in nF, for reports only.
  double true_event_nf(unsigned core, unsigned event) const { return cores_[core].event_nf[event]; }
  // Events per count of the cores' counters, for reports only.
  uint32_t count_prescale(unsigned event) const { return 1u << count_shift_[event]; }
  uint64_t wake_grants(unsigned core) const { return cores_[core].wake_grants; }
  double core_watts(unsigned core) const { return cores_[core].watts; }
  double pkg_watts() const;
  double temperature_c(unsigned core) const { return cores_[core].temp_c; }
  // Ratio the core's clock may run at in this cycle (the larger of old and
  // new while a change is open).
  uint32_t core_ratio(unsigned core) const;
  uint32_t core_ratio_settled(unsigned core) const { return cores_[core].ratio; }
  // Ratio the core's clock actually runs at in this cycle.
  double core_ratio_running(unsigned core) const;
  bool clk_busy(unsigned core) const { return cores_[core].clk_busy; }
  uint32_t vr_acked_code(unsigned rail) const { return rails_[rail].code_acked; }
  uint32_t vr_target_code(unsigned rail) const { return rails_[rail].code_target; }
  bool vr_busy(unsigned rail) const { return rails_[rail].busy; }
  // Regulator output current at the end of the last cycle, its peak in it,
  // and the current the alert comparator sees
  double rail_amps(unsigned rail) const { return rails_[rail].i_l; }
  double rail_peak_amps(unsigned rail) const { return rails_[rail].i_peak; }
  double alert_sense_amps(unsigned rail) const { return rails_[rail].i_sense; }
  // Comparator state and the alert after the comparator delay
  bool alert_compare(unsigned rail) const { return rails_[rail].alert_compare; }
  bool alert(unsigned rail) const { return rails_[rail].alert; }
  uint64_t alert_rises(unsigned rail) const { return rails_[rail].alert_rises; }
  uint64_t vr_requests(unsigned rail) const { return rails_[rail].requests; }
  uint64_t vr_acks(unsigned rail) const { return rails_[rail].acks; }
  uint64_t clk_requests(unsigned core) const { return cores_[core].clk_requests; }
  uint64_t clk_acks(unsigned core) const { return cores_[core].clk_acks; }
  uint32_t sensor_code(unsigned core) const { return sensor_code_[core]; }
  // Code the sensor would read at a given die voltage, without noise.
  double sensor_code_at(unsigned core, double vdie_mv) const;

  // BENCH RESPONSE
  // A bound on the droop response for the guardband runs, never part of the
  // product. Each core applies both droop levels from the cycle its sensor
  // code is registered in the block, with no vote and no pipeline. A level
  // sets when the code is below its set threshold and holds while it is below
  // its release threshold. Level 2 stretches for at least the hold time, and
  // the throttle jumps to the larger level's setting and steps down one level
  // per dwell once both clear. With the level-1 window on, level 1 is masked
  // once the code has been below its release for the window's cycles, until
  // it is back at or above it. A set threshold of 0 turns that level off.
  // With a delay the response runs on the code of that many cycles before,
  // so a delay of 1 acts at edge 1 of the block's fast path.
  struct BenchLevels {
    uint32_t set[2] = {0, 0};
    uint32_t release[2] = {0, 0};
  };
  struct BenchResponse {
    unsigned stretch_hold = 1;
    unsigned throttle[2] = {0, 0};
    unsigned ramp_dwell = 0;
    bool level1_window = false;
    unsigned window = 0;
    unsigned delay = 0;  // cycles, at most kBenchDelayMax
  };
  static constexpr unsigned kBenchDelayMax = 3;
  void set_bench_response(const BenchResponse& response) { bench_response_ = response; }
  void set_bench_levels(unsigned core, const BenchLevels& levels) { bench_levels_[core] = levels; }
  void set_bench_level1(unsigned core, uint32_t set, uint32_t release) {
    bench_levels_[core].set[0] = set;
    bench_levels_[core].release[0] = release;
  }
  void clear_bench() {
    std::fill(bench_levels_.begin(), bench_levels_.end(), BenchLevels{});
  }
  // Cycle of the workload loop the plant plays in this cycle
  uint64_t workload_cycle() const { return cycle_ + workload_offset_; }

  // Timing failures
  uint64_t timing_failures() const { return timing_failures_; }
  uint64_t first_failure_cycle() const { return first_failure_cycle_; }
  unsigned first_failure_core() const { return first_failure_core_; }
  uint64_t stretch_cycles() const { return stretch_cycles_; }
  // Core cycles with a throttle level above 0, and stretched core cycles, per rail
  std::vector<uint64_t> rail_throttle_cycles() const { return rail_throttle_cycles_; }
  std::vector<uint64_t> rail_stretch_cycles() const { return rail_stretch_cycles_; }
  uint64_t failure_cycles() const { return failure_cycles_; }
  std::vector<uint64_t> rail_failures() const { return rail_failures_; }
  void clear_timing_failures() {
    timing_failures_ = 0;
    failure_cycles_ = 0;
    std::fill(rail_failures_.begin(), rail_failures_.end(), 0);
  }

  // Completed intervals, one record per snapshot strobe
  const std::vector<IntervalEnergy>& intervals() const { return intervals_; }
  const std::vector<double>& rail_mean_mv_history(unsigned rail) const;

  // Protocol problems seen by the agents
  uint64_t protocol_errors() const { return protocol_errors_; }

  // BENCH
  // A plant that is not attached can be measured on its own, as a tester
  // measures a die without the controller: every rail at one supply, every
  // core at one ratio and held at one temperature.
  struct BenchReading {
    std::vector<double> rail_mv;  // die voltage, mean over the window
    std::vector<double> rail_amps;  // supply current, mean over the window
    std::vector<std::vector<double>> counts;  // core x event over the window, as counted
    std::vector<double> core_drop_mv;  // rail grid to each core, mean over the window
    double seconds = 0;
  };
  BenchReading bench(double supply_mv, uint32_t ratio, double temp_c,
                     const Workload* workload, unsigned cycles);
  // Relative accuracy of the bench current and voltage readings (rms). The
  // drop to each core is read differentially, with the same relative error.
  void set_bench_accuracy(double relative) { bench_accuracy_ = relative; }
  // Pass or fail of a core's timing pattern at a quiet supply, as a shmoo
  // point on the tester.
  bool bench_timing(unsigned core, double mv, double ratio, double temp_c) const {
    return ratio <= fmax_ratio(core, mv * 1e-3, temp_c);
  }

 private:
  struct RailState {
    double v_reg = 0.9;
    double v_die = 0.9;
    double i_l = 0.0;
    double v_min_cycle = 0.9;
    double i_peak = 0.0;
    double i_sense = 0.0;
    bool alert_compare = false;
    bool alert = false;
    std::deque<bool> alert_line;  // comparator delay
    uint64_t alert_rises = 0;
    double droop_v = 0;  // ideal rail
    double droop_target_v = 0;
    double droop_step_v = 0;  // per cycle
    uint32_t code_acked = 180;
    uint32_t code_target = 180;
    uint32_t code_requested = 180;
    double slew_v_per_ns = 0;
    bool busy = false;
    bool arrived = false;
    unsigned ack_wait = 0;
    unsigned holdoff = 0;
    VrAgent agent = VrAgent::kNormal;
    unsigned late_cycles = 0;
    uint64_t requests = 0;
    uint64_t acks = 0;
    // Telemetry window and delay line
    double tel_v_sum = 0;
    double tel_i_sum = 0;
    unsigned tel_count = 0;
    std::vector<std::pair<uint64_t, std::pair<uint32_t, uint32_t>>> tel_pending;
  };

  struct CoreState {
    uint32_t ratio = 40;
    uint32_t ratio_new = 40;
    double ratio_now = 40;
    bool clk_busy = false;
    unsigned lock_count = 0;
    unsigned holdoff = 0;
    ClkAgent agent = ClkAgent::kNormal;
    uint64_t clk_requests = 0;
    uint64_t clk_acks = 0;
    double amps = 0;
    double wake_amps = 0;
    uint32_t wake_gnt = 0;
    uint64_t wake_grants = 0;
    std::array<unsigned, kNumWake> wake_req_low{};  // cycles since the request was high
    double watts = 0;
    double temp_c = 60;
    uint32_t therm_code = 480;
    std::vector<double> event_frac;
    std::vector<uint32_t> running;
    std::vector<uint32_t> prescale_left;  // events not yet counted
    std::vector<uint32_t> snapshot;
    std::vector<double> bench_counts;
    double energy_nj = 0;
    // Silicon
    std::vector<double> event_nf;  // true energy per event
    double leak_scale = 1.0;
    double fmax_k = 0;
    double fmax_vt = 0;
    double v_local = 0.9;
  };

  void on_edge();
  void run_agents(const TopOutputs& out);
  void run_physics(const TopOutputs& out);
  void run_sensors();
  void run_activity_port(const TopOutputs& out);
  void run_wake(const TopOutputs& out);
  void run_telemetry();
  void run_alert();
  void close_interval();
  double leak_amps(unsigned core, double v, double t) const;
  uint32_t count_events(CoreState& core, unsigned event, uint64_t events);
  double fmax_ratio(unsigned core, double v, double temp_c) const;

  Harness& harness_;
  PlantParams params_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
  std::vector<RailState> rails_;
  std::vector<CoreState> cores_;
  std::vector<double> sensor_offset_;
  std::vector<SensorFault> sensor_fault_;
  std::vector<uint32_t> sensor_fault_value_;
  std::vector<uint32_t> sensor_code_;
  std::vector<unsigned> count_shift_;  // log2 of each event's prescale
  std::vector<double> core_scale_;
  std::vector<double> extra_amps_;
  std::vector<double> extra_target_;
  std::vector<double> extra_ramp_;  // A per ns
  const Workload* workload_ = nullptr;
  std::vector<const Workload*> core_workload_ = std::vector<const Workload*>(kNumCores, nullptr);
  std::vector<int> wake_override_ = std::vector<int>(kNumCores, -1);
  double activity_scale_ = 1.0;
  uint64_t workload_offset_ = 0;
  uint32_t act_idx_last_ = 0;
  uint64_t timing_failures_ = 0;
  uint64_t first_failure_cycle_ = 0;
  unsigned first_failure_core_ = 0;
  uint64_t stretch_cycles_ = 0;
  std::vector<uint64_t> rail_throttle_cycles_ = std::vector<uint64_t>(kNumRails, 0);
  std::vector<uint64_t> rail_stretch_cycles_ = std::vector<uint64_t>(kNumRails, 0);
  uint64_t failure_cycles_ = 0;
  std::vector<uint64_t> rail_failures_ = std::vector<uint64_t>(kNumRails, 0);
  uint64_t protocol_errors_ = 0;
  struct BenchCore {
    bool level[2] = {false, false};
    unsigned run = 0;  // consecutive cycles below the level-1 release
    bool stretch = false;
    unsigned left = 0;
    unsigned throttle = 0;
    unsigned dwell = 0;
  };
  void run_bench(unsigned core, uint32_t code);
  BenchResponse bench_response_;
  std::vector<BenchLevels> bench_levels_ = std::vector<BenchLevels>(kNumCores);
  std::vector<BenchCore> bench_core_ = std::vector<BenchCore>(kNumCores);
  std::vector<std::array<uint32_t, kBenchDelayMax + 1>> bench_codes_ =
      std::vector<std::array<uint32_t, kBenchDelayMax + 1>>(kNumCores);  // last codes, newest first
  IntervalEnergy current_;
  std::vector<double> vmean_sum_;
  std::vector<double> vreg_sum_ = std::vector<double>(kNumRails, 0.0);
  unsigned vmean_count_ = 0;
  std::vector<IntervalEnergy> intervals_;
  std::vector<std::vector<double>> rail_mean_history_;
  uint64_t tel_cycle_ = 0;
  uint64_t cycle_ = 0;
  bool attached_ = false;

  // Bench state
  bool bench_ = false;
  double bench_supply_v_ = 0;
  double bench_temp_c_ = 0;
  double bench_accuracy_ = 0.005;
  std::mt19937_64 bench_rng_;
  std::mt19937_64 drop_rng_;  // own stream, so the other readings keep theirs
};

}  // namespace lm
