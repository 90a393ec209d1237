// Internal state of the reference model, one class per unit.
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "lm_model.h"
#include "lm_regs.h"

// LEVEL-1 REFERENCE REGISTER
// A register header from before SNS_L1 describes a block without it, whose
// level 1 is on need. The model then takes SNS_L1 at the Interface
// document's address and fields with level 1 on need at reset, so it still
// runs against that block.
#ifndef LM_SNS_L1
#define LM_SNS_L1 0x0124u
#define LM_SNS_L1_RESET 0x00000000u
#define LM_SNS_L1_REF_SHIFT 0u
#define LM_SNS_L1_REF_MASK 0x00000001u
#define LM_SNS_L1_WINDOW_SHIFT 16u
#define LM_SNS_L1_WINDOW_MASK 0xFFFF0000u
#define LM_SNS_L1_WINDOW_MAX 255u
#define LM_CHECK_SNS_L2_MARGIN 27u
#define LM_CHECK_SNS_L1_VNET 28u
#define LM_CHECK_SNS_L1_WINDOW 29u
#endif

namespace lm {

// FIXED-POINT HELPERS
inline int64_t sat_s(int64_t value, int bits) {
  const int64_t hi = (int64_t(1) << (bits - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (bits - 1));
  return value > hi ? hi : (value < lo ? lo : value);
}
inline uint64_t sat_u(int64_t value, int bits) {
  const int64_t hi = (int64_t(1) << bits) - 1;
  return uint64_t(value > hi ? hi : (value < 0 ? 0 : value));
}
inline int64_t clamp64(int64_t value, int64_t lo, int64_t hi) {
  return value < lo ? lo : (value > hi ? hi : value);
}
inline int64_t asr(int64_t value, int shift) { return value >> shift; }  // floor
inline uint32_t mask(int bits) { return bits >= 32 ? 0xffffffffu : ((1u << bits) - 1); }
inline int32_t sext(uint32_t value, int bits) {
  const uint32_t sign = 1u << (bits - 1);
  value &= mask(bits);
  return int32_t(value ^ sign) - int32_t(sign);
}

// SUPERVISION CONSTANTS
constexpr int kSafeCoreKinds = 4;
constexpr int kSafeRailKinds = 7;
constexpr int kSafeUnits = 5;
constexpr int kCoreClkTimeout = 0, kCoreTherm = 1, kCoreCrit = 2, kCoreClkAck = 3;
constexpr int kRailVrTimeout = 0, kRailTelStale = 1, kRailBlind = 2, kRailWakeBound = 3, kRailVrAck = 4;
constexpr int kRailAlertStuck = 5, kRailHandoff = 6;
constexpr uint32_t kIrqFault = 15, kIrqLogNotEmpty = 16, kIrqLogOverflow = 17, kIrqFailsafe = 18;
constexpr uint32_t kIrqSafeMask = 0xfu << kIrqFault;
constexpr uint32_t kIrqAllMask = 0xfffff;
constexpr int kSafePickStages = 1;     // pick register between the picker and the log write
constexpr uint32_t kSafeCoreBase = 0x8A00, kSafeRailBase = 0x8B00, kSafePkgAddr = 0x8B20;
constexpr uint32_t kSafeLogStampAddr = 0x8B24, kSafeLogEntryAddr = 0x8B28, kSafeLogPopAddr = 0x8B2C;
constexpr uint32_t kSafeLogOverflowAddr = 0x8B30;

// REGULATOR ALERT REGISTERS
// Taken from the Regulator alert document rather than the register header,
// so the header is checked against it by the unit tests.
constexpr uint32_t kAlertEnableAddr = 0x0C80, kAlertResponseAddr = 0x0C84;
constexpr uint32_t kAlertHoldAddr = 0x0C88, kAlertTimeoutAddr = 0x0C8C;
constexpr uint32_t kAlertResponseMask = 0x00ff070f, kAlertResponseReset = 0x00040401;
constexpr uint32_t kAlertHoldMask = 0xff, kAlertHoldReset = 0x8;
constexpr uint32_t kAlertTimeoutMask = 0xffffffff, kAlertTimeoutReset = 0x001003E8;
constexpr uint32_t kAlertRailBase = 0x8D00, kAlertTripsBase = 0x8D20;
constexpr uint32_t kAlertTripsMax = 0xffff;
constexpr uint32_t kIrqAlertTrip = 19;
constexpr uint32_t kCheckAlertFilter = 30, kCheckAlertHold = 31, kCheckAlertStuck = 32, kCheckAlertHandoff = 33;
constexpr uint32_t kAlertFilterMax = 8;
constexpr uint32_t kAlertTelLag = 4;       // intervals of throttled telemetry in the current loop
constexpr uint32_t kAlertTargetTicks = 3;  // the stepped targets are taken at tick k + 2

// REPORTING
class checker {
 public:
  uint64_t cycle = 0;
  uint64_t stamp = 0;
  uint64_t checks = 0;
  uint64_t fails = 0;
  size_t limit = 32;
  std::vector<mismatch> log;
  bool enabled[int(check_group::num_groups)] = {true, true, true, true, true};

  bool on(check_group group) const { return enabled[int(group)]; }
  bool expect(check_group group, const std::string& name, uint64_t expected, uint64_t seen) {
    if (!on(group)) return true;
    checks++;
    if (expected == seen) return true;
    fails++;
    if (log.size() < limit) log.push_back({cycle, stamp, name, expected, seen});
    return false;
  }
  // Indexed names are formed only when a check fails
  bool expect(check_group group, const char* name, int index, uint64_t expected, uint64_t seen) {
    if (!on(group)) return true;
    checks++;
    if (expected == seen) return true;
    checks--;
    return expect(group, name + std::string("[") + std::to_string(index) + "]", expected, seen);
  }
  void rule(check_group group, const char* name, int index, bool held, uint64_t expected = 1,
            uint64_t seen = 0) {
    if (!on(group)) return;
    checks++;
    if (held) return;
    checks--;
    rule(group, name + std::string("[") + std::to_string(index) + "]", held, expected, seen);
  }
  void rule(check_group group, const std::string& name, bool held, uint64_t expected = 1,
            uint64_t seen = 0) {
    if (!on(group)) return;
    checks++;
    if (held) return;
    fails++;
    if (log.size() < limit) log.push_back({cycle, stamp, name, expected, seen});
  }
};

std::string indexed(const char* name, int index);

// INPUTS OF THE INTERVAL UNITS AT ONE TICK
struct tick_inputs {
  std::vector<uint32_t> therm_code;                // sampled at the tick
  std::vector<std::vector<uint32_t>> act_snapshot; // cores x events, snapshotted at the tick
  std::vector<uint32_t> vmean;                     // published by lm_vfseq at the tick
};

// Rail hold of the intake, each flag 2 while undecided
struct rail_hold {
  int track_held = 0;  // fault, open request or stale telemetry
  int held = 0;        // fault, request past its ramp or stale telemetry
};

// UNIT MODELS
// Each interval unit starts its pass from the records published at a tick
// and publishes its result at the next tick.
class therm_model {
 public:
  therm_pub pub;
  std::vector<uint32_t> droop_level;  // therm_droop_level_q
  std::vector<bool> force;            // therm_vfseq_force_q

  void reset(const model_size& size);
  void cycle(const config& cfg, const std::vector<uint32_t>& code, const std::vector<bool>& fault_clr);
  void start_pass(const config& cfg, const std::vector<uint32_t>& code);
  void publish();
  // New filtered temperature from f and x = code * 16, both u10.4
  static int64_t filter_step(int64_t filt, int64_t x, uint32_t shift);

 private:
  struct core_state {
    bool primed = false;
    int64_t filt = 0;
    uint32_t last_code = 0;
    uint32_t same_count = 0;
    bool warn = false, high = false;
  };
  model_size size_;
  std::vector<core_state> core_;
  std::vector<uint32_t> code_q_, pass_temp_;
  std::vector<bool> crit_, fault_, crit_tick_, fault_tick_, pass_warn_, pass_high_;
  std::vector<uint32_t> fault_delay_;
};

class pmeter_model {
 public:
  pmeter_pub pub;

  void reset(const model_size& size, const config& cfg);
  void cycle(const config& cfg, const port_in& in);
  void start_pass(const config& cfg, const port_in& in, const std::vector<uint32_t>& vmean,
                  const therm_pub& therm);
  void publish(const std::vector<std::vector<uint32_t>>& snapshot);
  static uint32_t leakage(const std::vector<uint32_t>& table, uint32_t v, uint32_t temp);
  static uint32_t voltage_factor(uint32_t v, uint32_t slope, uint32_t vref);

 private:
  struct pass_inputs {
    bool started = false, enabled = false, cal = false;
    std::vector<uint32_t> vmean, temp, volt, curr;
    std::vector<bool> stale;
    pmeter_cfg cfg;
  };
  model_size size_;
  std::vector<uint32_t> tel_volt_, tel_curr_, miss_, gain_;
  std::vector<bool> tel_seen_, taint_;
  std::vector<int64_t> diff_;
  uint32_t window_ = 0;
  pass_inputs pass_;
};

class limit_model {
 public:
  limit_pub pub;

  void reset(const model_size& size, const config& cfg);
  void start_pass(const config& cfg, bool applied, const pmeter_pub& power, const therm_pub& therm,
                  const alloc_pub& alloc, const valert_pub& alert);
  void publish(const config& cfg);

 private:
  struct loop {
    int64_t u;
    int64_t m_prev;
    bool chase;  // last integrated error negative, current loops only
    bool approach;  // approaching the band from far below, current loops only
  };
  void clear_states();
  int64_t burst_setpoint(const limit_cfg& lim) const;
  bool update(loop& state, int64_t measure, int64_t setpoint, uint32_t kp, uint32_t ki, int64_t applied,
              int64_t margin, int64_t range, bool first, bool deadband, bool bounded);
  model_size size_;
  loop sust_{0, 0, false}, burst_{0, 0, false};
  std::vector<loop> curr_, therm_;
  std::vector<int64_t> curr_last_;   // raw telemetry current of the previous pass
  std::vector<int64_t> curr_older_;  // and of the pass before it
  int64_t trim_ = 0, sust_ewma_ = 0, burst_ewma_ = 0;
  bool primed_ = false, unclamped_ = false;
};

class alloc_model {
 public:
  alloc_pub pub;

  void reset(const model_size& size);
  void start_pass(const config& cfg, const limit_pub& limit, const valert_pub& alert);
  void publish();
  static alloc_pub fill(const model_size& size, const std::vector<uint32_t>& weight,
                        const std::vector<uint32_t>& lo, const std::vector<uint32_t>& hi,
                        uint32_t budget);

 private:
  model_size size_;
  alloc_pub pass_;
};

// Fast path: sensor input flops to the throttle outputs. A flag that the
// model cannot decide (need not known exactly) taints the cores it reaches.
class fast_model {
 public:
  snsif_stat snsif;
  droop_stat droop;
  int snsif_ready = 0;                            // snsif_droop_ready_q, 2 while undecided
  bool untracked = false;                         // admission undecided, outputs not checked
  threshold_writes thresholds;   // writes of the shared datapath
  std::vector<uint32_t> snsif_need_lo, snsif_need_hi;  // snsif_vfseq_need_q range

  std::vector<bool> stretch_q;        // expected lm_core_stretch, this cycle
  std::vector<uint32_t> throttle_q;   // expected lm_core_throttle, this cycle
  std::vector<bool> stretch_no_prot;  // the same without the reset protection
  std::vector<uint32_t> throttle_no_prot;
  int prot_q_ = 1;                    // protection that formed this cycle's outputs
  int prot = 1;                       // 0 off, 1 on, 2 not decided
  std::vector<bool> rail_droop_q;     // droop_units_rail_droop_q
  std::vector<bool> agb_stretch_q;    // droop_agb_stretch_q
  std::vector<bool> agb_mitig_q;      // droop_agb_mitig_q
  std::vector<bool> agb_known;        // both are decided on the rail this cycle
  std::vector<bool> agb_need_droop_q; // snsif_agb_droop_q, droop at a level on need
  std::vector<bool> agb_timeout_q;    // snsif_agb_timeout_q
  std::vector<bool> agb_timeout_known;
  std::vector<bool> core_known, rail_known, counters_known;
  std::vector<bool> level_unknown;    // a fail-safe level the model cannot decide, this cycle
  std::vector<bool> level_unknown_q;  // the same for the outputs of this cycle
  std::vector<bool> baseline_known;   // the sensor's baseline is a single value
  std::vector<bool> state_known;      // the sensor's state is a single one
  std::vector<bool> blind_known;      // rails whose blind flag is decided
  std::vector<uint32_t> alert_level;  // valert_droop_level_q, rails, this cycle
  bool blind_unsure = false;          // a blind flag was undecided at some time

  void reset(const model_size& size);
  void cycle(const config& cfg, const port_in& in, const std::vector<uint32_t>& vmodel,
             const std::vector<uint32_t>& need_lo, const std::vector<uint32_t>& need_hi,
             const std::vector<uint32_t>& rail_curr, const std::vector<uint32_t>& therm_level,
             int vfseq_ready, const std::vector<int>& valid, const std::vector<bool>& bad_clr,
             const std::vector<rail_hold>& hold_cause);
  // Meter records as they stand in the coming cycle. A caller that leaves
  // them out runs without a publish, so every core takes its rail's
  // worst-case drop while the meter is on too.
  void set_meter(bool tick, const std::vector<uint32_t>& core_power, const std::vector<uint32_t>& vmean);
  // Own drop in use and whether it is the estimate, as they stand now
  uint32_t own_drop(const config& cfg, int core) const;
  bool own_valid(int core) const { return own_valid_[core]; }
  static uint32_t own_estimate(uint32_t power, uint32_t vmean, uint32_t gain);

  // A core whose droop flags were undecided keeps every droop state they
  // allow, each with the outputs it gives in this cycle. The observed
  // outputs remove the states they contradict. Returns whether some state
  // explained them, and leaves the core decided when exactly one is left.
  bool ambiguous(int core) const { return !cands_[core].empty(); }
  bool observe(int core, bool stretch, uint32_t throttle, bool throttle_seen);

 private:
  enum { kAcquire = 0, kWarmup = 1, kActive = 2 };
  static constexpr uint8_t kOnlyActive = 1 << kActive;
  static constexpr size_t kMaxCands = 256;
  struct flag2 {
    uint8_t val = 0, unk = 0;
  };
  struct sensor_state {
    int state = 0;
    bool bad = false;
    int64_t base = 0, base_hi = 0;      // range of the baseline
    uint8_t states = 1 << kAcquire;     // every state it may be in
    uint32_t warm_count = 0, warm_hi = 0;
    uint16_t shifts = 1;                // every shift N the count may be set for
    uint32_t tset_lo[2] = {0, 0}, tset_hi[2] = {0, 0}, trel_lo[2] = {0, 0}, trel_hi[2] = {0, 0};
    uint32_t u_lo = 0, u_hi = 0;
    uint32_t oor = 0;
    uint32_t run_lo = 0, run_hi = 0;    // cycles below the level-1 release, a range
    bool changed = true;
    bool active_prev = false, active_prev_maybe = false;
  };
  struct core_state {
    uint8_t lv = 0;
    bool str = false;
    uint32_t left = 0;
    uint32_t thr = 0;
    uint32_t dwell = 0;
    bool operator==(const core_state& other) const {
      return lv == other.lv && str == other.str && left == other.left && thr == other.thr &&
             dwell == other.dwell;
    }
  };
  struct core_cand {
    core_state state;     // droop state from the next edge
    bool stretch = false; // outputs of the next cycle
    uint32_t throttle = 0;
    bool operator==(const core_cand& other) const {
      return state == other.state && stretch == other.stretch && throttle == other.throttle;
    }
    uint64_t key() const {
      return uint64_t(state.lv) | uint64_t(state.str) << 2 | uint64_t(stretch) << 3 | uint64_t(throttle & 15) << 4 |
             uint64_t(state.thr & 15) << 8 | uint64_t(state.left & 0xff) << 12 | uint64_t(state.dwell & 0xffff) << 20;
    }
  };
  struct visit {
    int sensor = 0;
    int age = 0;
    uint32_t vmodel = 0, curr = 0, need_lo = 0, need_hi = 0, k_gain = 0, ir_gain = 0, own = 0;
    int32_t margin_set[2] = {0, 0}, margin_rel[2] = {0, 0};
    uint32_t l1_ref = 0;
    uint32_t code = 0;
    int state = 0;
    int64_t base = 0, base_hi = 0;
    uint8_t states = 1 << kAcquire;
    uint32_t warm_count = 0, warm_hi = 0;
    uint16_t shifts = 1;
    bool in_range = false, frozen = false, frozen_unknown = false;
    uint32_t base_shift = 0, warmup = 0;
  };

  bool admitted(const config& cfg, int s) const;
  bool enabled(const config& cfg, int s) const;
  const std::vector<int>* valid_ = nullptr;
  uint32_t threshold(int64_t base, int64_t offset) const;

  model_size size_;
  bool intake_en_ = false;
  bool droop_en_prev_ = false;        // droop_en of the last cycle
  std::vector<sensor_state> sensor_;
  std::vector<uint32_t> code_q_, code_prev_;
  std::vector<flag2> set_s1_, hold_s1_, rail_set_s1_, rail_hold_s1_;
  core_state step_core(const config& cfg, const core_state& now, uint8_t set, uint8_t hold, bool droop_en,
                       uint32_t alert) const;

  std::vector<core_state> core_;
  std::vector<std::vector<core_cand>> cands_;
  std::vector<uint8_t> rail_level_, any_q_, any_prev_;
  std::vector<uint8_t> rail_level_before_, level_unknown_before_;  // rail level bits as tracking sees them
  std::vector<uint8_t> level_known_;                                // rail level bits the model has decided
  std::vector<bool> frozen_q_;        // need-level freeze of the last cycle
  std::vector<bool> frozen_maybe_q_;
  std::vector<uint32_t> quiet_, active_prev_;
  std::vector<uint32_t> freeze_count_, freeze_count_hi_;  // need-level count, a range
  std::vector<uint32_t> vnet_count_, vnet_count_hi_;      // level-1 droop on Vnet, a range
  std::vector<rail_hold> held_q_;
  std::vector<uint32_t> active_prev_hi_;
  std::vector<visit> visits_;
  uint32_t window_ = 0;
  bool intake_was_en_ = false;
  uint64_t schedule_ = 0;
  uint32_t vote_prev_ = 0;
  std::vector<uint32_t> need_q1_lo_, need_q1_hi_;

  // Own drop: estimates, their valid flags and the pass after a fresh publish
  std::vector<uint32_t> own_est_;
  std::vector<bool> own_valid_;
  int64_t own_pass_age_ = -1;  // cycles since the publish that started the pass
  bool meter_tick_ = false;
  std::vector<uint32_t> meter_power_, meter_vmean_;
};

// Sequencer at transaction level: it follows the handshakes seen at the
// ports, checks every request against the ordering rules, keeps the
// modelled voltage and its mean, and bounds the need seen by the sensors.
class vfseq_model {
 public:
  vfseq_stat stat;
  std::vector<uint32_t> vmodel;      // vfseq_snsif_vmodel_q, u8.4
  std::vector<uint32_t> vmean_pub;   // vfseq_pmeter_vmean_q
  std::vector<uint32_t> need_lo, need_hi;  // range of vfseq_snsif_need_q
  std::vector<uint32_t> tick_target, prev_target;
  std::vector<int> valid;             // vfseq_snsif_valid_q: 0, 1, or 2 while undecided
  uint64_t targets_stamp = 0;
  int ready = 0;                     // vfseq_droop_ready_q: 0, 1, or 2 while undecided
  bool boot_done_known = true;
  bool events_known = true;
  bool evt_vr_timeout = false, evt_clk_timeout = false, evt_unexpected = false;
  std::vector<bool> evt_vr_ack, evt_clk_ack;   // unexpected acknowledges, per rail and core
  std::vector<int> safe_rail;                  // safe_vfseq_rail_q: 0, 1, or 2 while undecided
  std::vector<int> alert_hold;                 // valert_vfseq_hold_q: 0, 1, or 2 while undecided

  std::vector<bool> adopted;                   // rails whose new table was taken this cycle
  std::vector<bool> adopted_q;                 // registered adoption strobe to lm_regs
  std::vector<bool> regs_pending_q;            // lm_regs pending flags of the last cycle
  bool tick = false;                           // regs_units_tick_q of this cycle

  void reset(const model_size& size);
  void start(const config& cfg);
  void set_tables(const vfseq_cfg& shadow, const vfseq_cfg& active, const std::vector<bool>& pending);
  // The model takes a table for certain at the latest cycle the rail may
  // adopt it, so lm_regs may hold either copy then and in the next cycle.
  bool copy_undecided(int rail) const { return adopt_from_[rail] >= 0 || adopted[rail] || adopted_q[rail]; }
  void adopt(int rail, const port_in& in);
  void cycle(const config& cfg, const port_in& in, const port_out& out,
             const std::vector<bool>& rail_droop, const std::vector<bool>& droop_known,
             const std::vector<bool>& force, const std::vector<int32_t>& agb_offset, uint32_t count,
             checker& check);
  void commit();
  void set_snsif_need(const std::vector<uint32_t>& hi);
  void publish_mean(const config& cfg);
  void take_targets(const config& cfg, const alloc_pub& alloc, uint64_t stamp);

  bool core_status_known(int core) const;
  bool rail_status_known(int rail) const;
  bool target_known(int rail) const;
  bool table_known(int rail) const;
  bool hold_known(int rail) const;
  bool fault_known(int rail) const;
  bool clk_fault_known(int core) const;

 private:
  // A status flag that follows its cause after a fixed number of cycles
  struct delayed_flag {
    bool value = false;
    std::vector<std::pair<uint64_t, bool>> pending;  // cycle from which, value
    void at(uint64_t cycle, bool set) { pending.push_back({cycle, set}); }
    void advance(uint64_t cycle) {
      for (auto it = pending.begin(); it != pending.end();) {
        if (it->first <= cycle) {
          value = it->second;
          it = pending.erase(it);
        } else {
          ++it;
        }
      }
    }
  };
  struct core_port {
    bool known = false, open = false, timed_out = false, fault = false, bringup = false, recover = false;
    delayed_flag fault_flag;
    uint32_t ratio = 0, req_ratio = 0;
    uint64_t rise = 0, last_edge = 0;
    int64_t fault_edge = -1000;
    int drop = 0;
  };
  struct rail_port {
    bool known = false, open = false, timed_out = false, fault = false, take_q = false, recover = false;
    delayed_flag fault_flag;
    uint64_t flag_unsure_until = 0;  // the flag's fall is undecided before this cycle
    uint64_t recover_at = 0;
    int bringup = 0;                 // 0 idle, 1 cores to lo, 2 boot code, 3 done
    bool valid_seen = false;
    uint64_t valid_at = 0;
    uint64_t fault_edge = 0;
    uint32_t ack_code = 0, req_code = 0, req_slew = 0;
    uint64_t rise = 0, last_edge = 0;
    int drop = 0;
  };
  struct event {
    uint64_t at;
    bool vr_timeout, clk_timeout, unexpected;
    int rail = -1, core = -1;          // source of an unexpected acknowledge
  };

  uint32_t exposure(int core) const;
  uint32_t core_target(const config& cfg, int core, const std::vector<uint32_t>& target,
                       const std::vector<bool>& force) const;
  uint32_t rail_floor(const config& cfg, int rail, uint32_t exposure_max) const;
  uint32_t rail_vt(const config& cfg, int rail, const std::vector<uint32_t>& target,
                   const std::vector<bool>& force, uint32_t cap = UINT32_MAX) const;
  uint32_t pending_vt(const config& cfg, int rail, const port_in& in, const std::vector<uint32_t>& target,
                      const std::vector<bool>& force) const;
  uint32_t boot_floor(const config& cfg, int rail, const port_in& in) const;
  uint32_t failsafe_floor(const config& cfg, int rail, const port_in& in) const;
  void adopt_tables(const config& cfg, const port_in& in);
  const vfseq_cfg& committed(int rail) const;
  bool pending(int rail, const port_in& in) const;
  uint32_t fmax_either(int rail, uint32_t vcode) const;

  model_size size_;
  vfseq_cfg table_;
  const vfseq_cfg* shadow_table_ = nullptr;
  const vfseq_cfg* active_table_ = nullptr;
  const std::vector<bool>* regs_pending_ = nullptr;
  vfseq_cfg alt_table_;                // pending table while its adoption is undecided
  std::vector<int32_t> alt_offset_;
  std::vector<int64_t> adopt_from_;    // first cycle a pending table could be adopted
  std::vector<int64_t> adopt_unsure_;  // cycles adoption has stayed allowed
  std::vector<uint32_t> adopt_m_, adopt_vs_;
  std::vector<bool> pending_prev_;     // a table was pending in the last cycle
  std::vector<uint64_t> pending_edge_; // cycle the pending state last changed
  std::vector<uint32_t> safe_held_;    // cycles the supervisor has held the rail
  std::vector<int32_t> offset_;
  std::vector<core_port> core_;
  std::vector<rail_port> rail_;
  std::vector<int64_t> vm_;
  std::vector<uint64_t> vmean_sum_;
  std::vector<uint32_t> vmean_count_, vmodel_tick_;
  std::vector<std::vector<uint32_t>> need_hist_lo_, need_hist_hi_;
  std::vector<bool> droop_prev_, droop_known_prev_;
  std::vector<int> alert_prev_;
  std::vector<uint64_t> quiet_, work_;
  std::vector<uint32_t> step_bound_;
  std::vector<uint64_t> idle_;          // cycles without an open handshake on the rail
  std::vector<uint32_t> step_reach_;    // largest incr_step since reset, 255 for no limit
  std::vector<uint32_t> snsif_need_hi_prev_, snsif_need_hi_cur_;
  std::vector<int32_t> agb_offset_, agb_offset_before_;
  std::vector<uint64_t> agb_offset_change_;
  std::vector<int64_t> last_increase_;
  bool started_ = false, loaded_ = false;
  uint32_t slew_prev_ = 0;
  uint32_t spacing_prev_ = 0, step_prev_ = 0;
  uint64_t vr_timeout_ = 0, clk_timeout_ = 0;
  int64_t wait_left_ = -1;
  uint64_t cycles_ = 0, last_tick_ = 0, target_change_ = 0;
  int64_t ready_at_ = -1, boot_at_ = -1;
  std::vector<event> events_;
};

// Wake scheduler, cycle by cycle
class didt_model {
 public:
  didt_stat stat;
  std::vector<uint32_t> grant_q;       // lm_core_wake_gnt this cycle
  std::vector<bool> violation_q;       // violation flags at lm_regs this cycle

  void reset(const model_size& size);
  void cycle(const config& cfg, const port_in& in, const std::vector<bool>& violation_clr,
             const std::vector<bool>& worst_clr);

 private:
  struct requester {
    bool req_q = false;                // input flop
    bool queued = false;               // in the age order
    uint64_t enter = 0;                // cycle it entered the order
    uint64_t order = 0;                // age rank, smaller is older
  };
  model_size size_;
  std::vector<requester> req_;         // core x 2 + kind
  std::vector<int64_t> tokens_;
  std::vector<uint64_t> worst_;
  bool enabled_ = false;
  uint64_t enable_start_ = 0;
  uint64_t cycles_ = 0;
  uint64_t next_order_ = 0;
};

// Adaptive guardband: cycle-rate counting and a step decision at the window end
class agb_model {
 public:
  agb_stat stat;
  std::vector<int32_t> offset;         // agb_vfseq_offset_q
  std::vector<bool> known;             // offset and status are decided

  void reset(const model_size& size);
  void load_fuses(const port_in& in);
  void cycle(const config& cfg, const std::vector<bool>& mitig, const std::vector<bool>& stretch,
             const std::vector<bool>& droop, const std::vector<bool>& need_droop,
             const std::vector<bool>& timeout, const std::vector<bool>& inputs_known, const std::vector<bool>& blind,
             const std::vector<bool>& fault);
  void tick(const config& cfg, const port_in& in);

 private:
  struct rail_state {
    bool hold_seen = false;
    uint32_t count = 0;
    bool armed = true;
    uint32_t quiet = 0;
    int64_t balance = 0;
    bool sag = false;
    uint32_t position = 0;
    uint32_t holddown = 0;
    bool inputs_known = true;
  };
  model_size size_;
  std::vector<rail_state> rail_;
};

// Regulator alert, cycle by cycle. The inputs are the values lm_valert
// sees in the cycle: the port, the sequencer status one cycle late and the
// supervisor's rail force.
struct valert_inputs {
  bool tick = false;
  std::vector<bool> port;                // vr_lm_alert
  std::vector<uint32_t> lo;              // regs_valert_lo_q
  std::vector<uint32_t> ratio;           // vfseq_valert_stat_q, cores
  std::vector<bool> clk_busy, clk_fault; // cores
  std::vector<bool> core_known;          // cores whose fault flag is decided
  bool boot_done = false, boot_known = true;
  std::vector<int> safe_rail;            // safe_valert_rail_q, 2 while undecided
};

class valert_model {
 public:
  struct rail_state {
    bool sync1 = false, sync2 = false;   // synchronizer flops
    uint32_t count = 0;                  // cycles of the synchronized alert, saturating at 8
    bool filtered = false;               // filtered alert of the last cycle
    bool trip = false;
    bool trip_pulse = false;
    uint32_t level = 0;                  // valert_droop_level_q
    uint32_t lo = 0;                     // lo of the last capture
    uint32_t ceiling = 0;                // R of the last capture
    bool reload = false;                 // a trip waits for the next record
    uint32_t ticks = 0;                  // ticks since the last trip, saturating
    uint32_t hold = 0;                   // hold counter, intervals
    uint32_t stuck_timer = 0, handoff_timer = 0;
    bool done = false;                   // every core done in the last cycle, registered
    bool done_open = false;              // that term rests on a status the model has not decided
    bool normal = false;                 // normal targets in the last cycle, registered
    bool normal_open = false;            // that term rests on a status the model has not decided
    bool stuck = false, handoff = false; // valert_safe_stuck_q, valert_safe_handoff_q
    bool capture_known = true;           // every captured ratio was decided
    bool handoff_known = true;           // the handoff cause is decided
    bool unsure = false;                 // the clear of this trip was undecided in some cycle
    bool known = true;                   // trip and level decided
    bool hold_known = true;              // hold counter decided
    uint64_t clear_at = 0;               // cycle of a clear the model could not place
    uint32_t settle = 0;                 // cycles since that clear
    uint32_t hold_ticks = 0;             // ticks since an undecided hold ran out
  };

  valert_pub pub;                        // valert_units_pub_q
  valert_stat stat;                      // valert_regs_stat_q
  std::vector<rail_state> rail;
  std::vector<uint32_t> captured;        // A[c]
  std::vector<uint32_t> droop_level;     // valert_droop_level_q
  std::vector<bool> vfseq_hold;          // valert_vfseq_hold_q
  std::vector<bool> safe_stuck, safe_handoff;
  std::vector<bool> known;               // rails whose trip, hold and level are decided
  std::vector<bool> pub_known;           // rails whose ceiling and caps in pub are decided
  std::vector<bool> handoff_known;       // rails whose handoff cause is decided
  std::vector<bool> hold_known;          // rails whose hold and freeze are decided

  void reset(const model_size& size);
  void cycle(const config& cfg, const valert_inputs& in);
  bool active(const config& cfg, int rail) const;
  static bool core_done(int core, const valert_inputs& in, uint32_t bound);

 private:
  void outputs();
  model_size size_;
  uint64_t cycles_ = 0, last_tick_ = 0;
};

// Supervision. Some fault causes reach lm_safe at a cycle the documents bound
// but do not fix (the sequencer's fault flags around a timeout), so the model
// keeps every state that a legal timing could have produced. A register read
// or the interrupt port removes the states it contradicts, and a mismatch is
// reported only when no state is left.
struct safe_entry {
  uint32_t stamp = 0, code = 0, index = 0;
  bool operator==(const safe_entry& other) const {
    return stamp == other.stamp && code == other.code && index == other.index;
  }
};

struct safe_view {
  std::vector<uint8_t> core_fault, rail_fault;
  uint8_t pkg_fault = 0;
  std::vector<bool> core_failsafe, rail_failsafe;
  bool pkg_failsafe = false;
  bool raise = false, drop = false;
  safe_entry head;
  uint32_t count = 0, overflow = 0;
};

struct safe_state {
  std::vector<uint8_t> core_rec, rail_rec, core_pend, rail_pend;
  uint8_t pkg_rec = 0, pkg_pend = 0;
  std::vector<int> stage_code, stage_index;   // picker stages, code 0 when empty
  std::vector<safe_entry> log;                // oldest first
  uint32_t overflow = 0;
  bool raise_q = false, drop_q = false;
  std::vector<bool> core_fs_q, rail_fs_q;
  bool pkg_fs_q = false;
  std::vector<uint32_t> level_q;
  uint32_t irq = 0;                           // IRQ_STATUS bits of the supervisor sources
  bool irq_q = false;                         // their share of lm_irq
  bool prev_nonempty = false;
  std::vector<bool> prev_core_fs;
  uint32_t read_value = 0;                    // read in flight, as this state predicts it
  bool operator==(const safe_state& other) const;
};

struct safe_inputs {
  bool enabled = false;
  uint32_t stamp = 0;
  uint32_t throttle = 0;
  std::vector<uint8_t> core_cause, core_unknown, rail_cause, rail_unknown;
  uint8_t pkg_cause = 0, pkg_unknown = 0;
  std::vector<uint8_t> core_clr, rail_clr;
  uint8_t pkg_clr = 0;
  bool pop = false, overflow_clr = false;
  uint32_t irq_enable = 0, irq_clear = 0;
};

class safe_model {
 public:
  std::vector<safe_state> states;
  bool lost = false;                          // too many states to follow

  void reset(const model_size& size);
  void cycle(const safe_inputs& in);
  safe_view view(const safe_state& state) const;

  // Outputs of this cycle, decided when every state agrees
  bool force(int core, bool& known) const;
  uint32_t level(int core, bool& known) const;
  bool rail(int rail, bool& known) const;
  bool irq_q(bool& known) const;

  // Register reads and the interrupt port
  bool is_register(uint32_t addr) const;
  uint32_t read(const safe_state& state, uint32_t addr) const;
  bool predict(uint32_t addr, uint32_t& data, uint32_t& known) const;
  void start_read(uint32_t addr);
  bool observe_read(uint32_t addr, uint32_t mask_bits, uint32_t seen);
  bool observe_irq(bool low_part, bool seen);

 private:
  void step(safe_state& state, const safe_inputs& in, const std::vector<uint8_t>& core_raise,
            const std::vector<uint8_t>& rail_raise, uint8_t pkg_raise) const;
  void merge();
  model_size size_;
};

// Register file: shadow and active copies, apply, status and counters
struct write_effect {
  uint32_t irq_clear = 0;
  uint32_t overrun_clear = 0;
  uint32_t done_clear = 0;
  int resid_clear = 0;               // core + 1, 0 for none
  int trips_clear = 0;               // rail + 1, 0 for none
};

class regs_model {
 public:
  config shadow;
  config active;
  bool applied_pulse = false;        // regs_units_applied_q
  bool commit_pending = false;
  bool lock = false;
  uint32_t apply_check = 0, apply_index = 0, apply_count = 0;
  uint32_t irq_status = 0, irq_enable = 0, irq_set = 0;
  bool irq_q = false;
  uint32_t overrun = 0;
  uint64_t energy_pkg = 0, energy_pkg_snap = 0;
  std::vector<uint64_t> energy_rail, energy_rail_snap;
  std::vector<uint32_t> resid;
  std::vector<bool> resid_known;
  std::vector<uint32_t> alert_trips;                  // ALERT_TRIPS(r)

  std::vector<bool> snsif_bad_clr, therm_fault_clr;  // command pulses of this cycle
  std::vector<bool> bad_clr_next, fault_clr_next;
  std::vector<bool> violation_clr, worst_clr;         // lm_didt_cmd_t of this cycle
  std::vector<bool> violation_clr_next, worst_clr_next;
  std::vector<uint8_t> safe_core_clr, safe_rail_clr, safe_core_clr_next, safe_rail_clr_next;
  uint8_t safe_pkg_clr = 0, safe_pkg_clr_next = 0;
  bool safe_pop = false, safe_pop_next = false, safe_overflow_clr = false, safe_overflow_clr_next = false;
  int64_t last_config_write = -1000;                   // cycle a shadow write last completed
  uint32_t deferrals = 0;
  std::vector<bool> table_dirty, table_pending;       // per rail

  void reset(const model_size& size);
  // Returns false when the write completes with PSLVERR. A table write is
  // refused when its rail was pending in the first access cycle.
  bool write(uint32_t addr, uint32_t data, uint32_t strobe, write_effect& effect, uint64_t cycle,
             bool table_refused = false);
  bool config_read(uint32_t addr, uint32_t& data) const;
  bool is_config(uint32_t addr) const;
  int table_rail(uint32_t addr) const;  // rail of a VF_TABLE shadow word, else -1
  void adopt(int rail);
  bool count_trips(const std::vector<bool>& pulse, int clear);
  bool apply();
  config decode(bool use_shadow) const;
  uint32_t check_config(const config& cfg, uint32_t& index) const;
  static uint32_t didt_bound_reset(const model_size& size);

 private:
  struct cfg_reg {
    uint32_t mask, reset;
    bool lockable;
    uint32_t shadow, active;
  };
  void build_map();
  model_size size_;
  std::map<uint32_t, cfg_reg> map_;
};

class model_impl {
 public:
  explicit model_impl(const model_size& size);

  model_size size;
  checker check;
  regs_model regs;
  fast_model fast;
  therm_model therm;
  pmeter_model pmeter;
  limit_model limit;
  alloc_model alloc;
  vfseq_model vfseq;
  didt_model didt;
  agb_model agb;
  safe_model safe;
  valert_model valert;
  valert_stat alert_stat_q;                 // valert_regs_stat_q as lm_regs sees it in this cycle
  valert_pub alert_pub_q;                   // valert_units_pub_q, likewise
  std::vector<bool> alert_known_q, alert_hold_known_q, alert_pub_known_q;
  uint64_t alert_undecided_passes = 0;      // passes that took an undecided alert record

  bool in_reset = true;
  int sync_count = 0;
  uint64_t cycles = 0;
  uint64_t stamp = 0;
  uint32_t count = 0;                // cycle within the interval
  uint64_t unchecked_reads = 0;
  uint64_t fast_skipped = 0;
  uint64_t fast_skipped_kind[int(skip_kind::num_kinds)] = {0, 0, 0, 0};
  uint64_t fast_ambiguous = 0;
  uint64_t prot_release_cycle = 0;
  bool pub_known = false;
  std::vector<std::vector<uint32_t>> act_snapshot;
  uint32_t act_idx_q = 0;
  int meter_pass_cycle = -1;
  bool meter_enabled = false;
  bool read_error = false;
  uint32_t access_cycle = 0;
  uint32_t read_data = 0, read_mask = 0;
  uint32_t setup_data = 0, setup_mask = 0;  // the read's sequencer fields, taken in the setup cycle
  std::vector<bool> prev_warn, prev_high, prev_crit, prev_fault, prev_bad, prev_blind, prev_stale,
      prev_infeasible, prev_violation;
  bool fuses_loaded = false;
  std::vector<bool> table_pending_before;   // lm_regs pending flags at the start of the cycle
  int table_write_rail = -1;                // rail of a table write in its first access cycle
  bool table_write_refused = false;
  bool table_write_undecided = false;

  // Clock fields of the sequencer status as lm_valert sees them this cycle
  std::vector<uint32_t> status_ratio;
  std::vector<bool> status_busy;
  std::vector<uint32_t> state_ratio;        // ratio of the last acknowledged transfer
  std::vector<bool> port_req_q;             // lm_clk_req of the last cycle
  std::vector<uint32_t> port_ratio_q;

  void cycle(const port_in& in, const port_out& out);
  bool tick() const;
  void reset_all();
  bool read_register(uint32_t addr, uint32_t& data, uint32_t& known, bool effects);
  uint32_t staged_status_bits(uint32_t addr) const;
  uint32_t irq_known_mask() const;

 private:
  void check_outputs(const port_in& in, const port_out& out);
  write_effect check_apb(const port_in& in, const port_out& out);
  void regs_cycle(const port_in& in, const write_effect& effect, const std::vector<uint32_t>& throttle_now,
                  const std::vector<bool>& throttle_known, uint32_t irq_enable,
                  const std::vector<bool>& sensor_bad, const std::vector<bool>& rail_blind);
  void take_tick(const port_in& in);
  void take_clock_status(const port_out& out);
  void safe_cycle(const config& cfg, const write_effect& effect, uint32_t irq_enable, const std::vector<bool>& bad,
                  bool bad_known, const std::vector<bool>& violation);
};

}  // namespace lm
