// Transaction-level reference model of lm_top, driven from the block's ports.
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#ifndef LM_NUM_CORES
#define LM_NUM_CORES 32
#endif
#ifndef LM_NUM_RAILS
#define LM_NUM_RAILS 4
#endif
#ifndef LM_SENSOR_W
#define LM_SENSOR_W 8
#endif
#ifndef LM_NUM_EVENTS
#define LM_NUM_EVENTS 16
#endif
#ifndef LM_ACT_W
#define LM_ACT_W 16
#endif

namespace lm {

// SIZES
struct model_size {
  int cores = LM_NUM_CORES;
  int rails = LM_NUM_RAILS;
  int sensor_w = LM_SENSOR_W;
  int events = LM_NUM_EVENTS;
  int act_w = LM_ACT_W;

  int cores_per_rail() const { return cores / rails; }
  int rail_of(int core) const { return core / cores_per_rail(); }
  int num_macs() const;
};

// PORTS
// One clock cycle of lm_top ports, sampled after the outputs have settled
// and before the rising edge that ends the cycle.
struct port_in {
  bool rst_n = false;
  bool test_mode = false;
  uint32_t apb_paddr = 0;
  bool apb_psel = false;
  bool apb_penable = false;
  bool apb_pwrite = false;
  uint32_t apb_pwdata = 0;
  uint32_t apb_pstrb = 0;
  std::vector<uint32_t> sns_code;        // cores
  std::vector<uint32_t> wake_req;        // cores, bit 0 vector, bit 1 matrix
  std::vector<uint32_t> act_count;       // cores
  std::vector<bool> clk_ack;             // cores
  std::vector<uint32_t> therm_code;      // cores
  std::vector<bool> vr_ack;              // rails
  std::vector<bool> tel_valid;           // rails
  std::vector<uint32_t> tel_volt;        // rails
  std::vector<uint32_t> tel_curr;        // rails
  std::vector<int32_t> fuse_vf_offset;   // rails, signed
  std::vector<int32_t> fuse_agb_min;     // rails, signed
  std::vector<int32_t> fuse_agb_max;     // rails, signed
  std::vector<bool> vr_alert;            // rails, asynchronous

  explicit port_in(const model_size& size = model_size());
};

struct port_out {
  uint32_t apb_prdata = 0;
  bool apb_pready = false;
  bool apb_pslverr = false;
  bool irq = false;
  std::vector<uint32_t> throttle;        // cores
  std::vector<bool> stretch;             // cores
  std::vector<uint32_t> wake_gnt;        // cores
  bool act_snap = false;
  uint32_t act_idx = 0;
  std::vector<uint32_t> clk_ratio;       // cores
  std::vector<bool> clk_req;             // cores
  std::vector<uint32_t> vr_code;         // rails
  std::vector<uint32_t> vr_slew;         // rails
  std::vector<bool> vr_req;              // rails

  explicit port_out(const model_size& size = model_size());
};

// ACTIVE CONFIGURATION
struct ctrl_cfg {
  bool en_block = false, en_droop = false, en_therm = false, en_pmeter = false;
  bool en_cal = false, en_limit = false, en_alloc = false, en_vfseq = false;
  bool en_agb = false, en_didt = false, en_safe = false;
  uint32_t interval_cycles = 533;
};

struct snsif_cfg {
  uint32_t vote = 2;
  uint32_t base_shift = 0;
  uint32_t freeze_max = 0;
  uint32_t warmup = 0;
  uint32_t range_lo = 0;
  uint32_t range_hi = 0;
  uint32_t range_limit = 0;
  uint32_t stuck_window = 0;
  int32_t margin_set[2] = {0, 0};         // signed voltage codes
  int32_t margin_rel[2] = {0, 0};
  uint32_t l1_ref = 0;                    // level-1 reference, 0 need, 1 Vnet
  uint32_t l1_window = 0;                 // W, cycles
  std::vector<bool> sensor_off;          // cores
  std::vector<uint32_t> k_gain;          // rails, u2.8
  std::vector<uint32_t> ir_gain;         // rails
  std::vector<uint32_t> own_gain;        // rails
  std::vector<uint32_t> own_worst;       // rails, u4.4
};

struct droop_cfg {
  uint32_t throttle_l1 = 0;
  uint32_t throttle_l2 = 0;
  uint32_t stretch_hold = 0;
  uint32_t ramp_dwell = 0;
};

struct therm_cfg {
  uint32_t filt_shift = 0;
  uint32_t warn_set = 0, warn_clr = 0;
  uint32_t high_set = 0, high_clr = 0;
  uint32_t crit_set = 0, crit_clr = 0;
  uint32_t range_lo = 0, range_hi = 0;
  uint32_t stuck_intervals = 0;
  uint32_t emerg_throttle = 0;
};

struct pmeter_cfg {
  std::vector<uint32_t> coef;            // events
  std::vector<uint32_t> leak;            // 64, index temp * 8 + volt
  uint32_t dyn_shift = 0;
  std::vector<uint32_t> gain_init;       // rails, u2.14
  std::vector<uint32_t> vlaw_slope;      // rails, signed 12 bits
  std::vector<uint32_t> vlaw_vref;       // rails, voltage code
  uint32_t cal_log2 = 0;
  uint32_t cal_step_shift = 0;
  uint32_t tel_timeout = 0;
};

struct limit_cfg {
  uint32_t sust_limit = 0, burst_limit = 0;
  uint32_t sust_shift = 0, burst_shift = 0;
  uint32_t sust_kp = 0, sust_ki = 0, trim_ki = 0;
  uint32_t trim_range = 0;
  uint32_t burst_kp = 0, burst_ki = 0;
  std::vector<uint32_t> curr_limit;      // rails
  uint32_t curr_kp = 0, curr_ki = 0;
  std::vector<uint32_t> temp_limit;      // cores, thermal code
  uint32_t therm_kp = 0, therm_ki = 0;
  uint32_t aw_margin = 0;
  uint32_t pkg_max = 0;
  std::vector<uint32_t> core_max;        // cores
  std::vector<uint32_t> request;         // cores
};

struct alloc_cfg {
  std::vector<uint32_t> weight;          // cores
  std::vector<uint32_t> floor;           // cores
};

struct vfseq_cfg {
  std::vector<std::vector<uint32_t>> vf_ratio;  // rails x 32
  std::vector<std::vector<uint32_t>> vf_vcode;  // rails x 32
  std::vector<uint32_t> guardband;               // rails
  uint32_t vmin = 0, vmax = 255, boot_vcode = 0;
  uint32_t slew = 0;
  uint32_t slew_step = 0;                        // 2^-16 code per cycle
  uint32_t vr_timeout = 0, clk_timeout = 0;
  uint32_t vmean_log2 = 0, vmean_spacing = 1;
  uint32_t incr_spacing = 0, incr_step = 0;
};

struct didt_cfg {
  uint32_t capacity = 0, refill = 0;
  uint32_t cost[2] = {0, 0};                     // vector, matrix
  uint32_t wait_bound = 0;
};

struct agb_cfg {
  uint32_t window = 0, step = 0, hold = 0;
  uint32_t low_target = 0, high_target = 0;
  uint32_t quiet_gap = 0, residency = 0;
};

struct safe_cfg {
  uint32_t failsafe_ratio = 0;
  uint32_t failsafe_vcode = 0;
  uint32_t failsafe_throttle = 0;
};

struct valert_cfg {
  std::vector<bool> enable;              // rails
  uint32_t filter = 1;                   // cycles
  uint32_t level = 4;
  uint32_t step = 4;
  uint32_t hold = 8;                     // intervals
  uint32_t stuck_timeout = 1000;         // intervals
  uint32_t handoff_timeout = 16;         // intervals
};

struct config {
  ctrl_cfg ctrl;
  snsif_cfg snsif;
  droop_cfg droop;
  therm_cfg therm;
  pmeter_cfg pmeter;
  limit_cfg limit;
  alloc_cfg alloc;
  vfseq_cfg vfseq;
  safe_cfg safe;
  didt_cfg didt;
  agb_cfg agb;
  valert_cfg valert;

  explicit config(const model_size& size = model_size());
};

// PUBLISHED RECORDS
struct therm_pub {
  std::vector<uint32_t> temp;            // u10.4
  std::vector<bool> warn, high, crit, fault;
};

struct pmeter_pub {
  std::vector<uint32_t> core_power;
  std::vector<uint32_t> rail_power;
  uint32_t pkg_power = 0;
  std::vector<uint32_t> rail_curr;
  std::vector<bool> tel_stale;
  std::vector<uint32_t> gain;            // u2.14
};

struct limit_pub {
  uint32_t budget = 0;
  std::vector<uint32_t> cap;
  uint32_t sust_budget = 0, burst_budget = 0;
  int64_t trim = 0;
  uint32_t sust_ewma = 0, burst_ewma = 0;
  std::vector<uint32_t> rail_ceil;
  std::vector<uint32_t> therm_ceil;
};

struct alloc_pub {
  std::vector<uint32_t> target;
  uint32_t level = 0;
  uint32_t sum = 0;
  bool infeasible = false;
};

struct valert_pub {
  std::vector<bool> reload;              // rails, a trip belongs to the interval that ended
  std::vector<bool> freeze;              // rails, tripped or in hold at the tick
  std::vector<uint32_t> ceiling;         // rails, reloaded ceiling R
  std::vector<uint32_t> cap;             // cores, all ones when not capped
};

struct snsif_stat {
  std::vector<bool> bad, warm;
  std::vector<bool> blind;               // rails
  std::vector<int32_t> baseline;         // signed, 8 fraction bits
};

struct droop_stat {
  std::vector<uint32_t> l1_events, l2_events, stretch_cycles;
  std::vector<bool> rail_droop;
};

struct vfseq_stat {
  std::vector<uint32_t> ratio;
  std::vector<bool> clk_busy, clk_fault;
  std::vector<uint32_t> vcode_ack, vcode_req, vcode_safe, vcode_target, need;
  std::vector<uint32_t> vmodel, vmean;   // u8.4
  std::vector<bool> vr_busy, vr_fault, table_pending;
  bool boot_done = false;
};

struct valert_stat {
  std::vector<bool> alert;               // second synchronizer flop
  std::vector<bool> filtered;            // filtered alert of the previous cycle
  std::vector<bool> trip, hold;
  std::vector<bool> trip_pulse;          // cycle after each trip
};

struct didt_stat {
  std::vector<uint32_t> tokens, worst_wait, grants;
  std::vector<bool> violation;
};

struct agb_stat {
  std::vector<int32_t> offset;           // signed codes
  std::vector<uint32_t> count, steps_up, steps_down;
  std::vector<bool> frozen;
};

// RESULTS
struct mismatch {
  uint64_t cycle = 0;                    // cycles since rst_n rose
  uint64_t interval = 0;                 // model interval stamp
  std::string name;                      // register or port, with index
  uint64_t expected = 0;
  uint64_t seen = 0;
};

// Why a core's outputs went unchecked in a cycle
// Threshold writes of the shared datapath. A write whose need or baseline is
// a range leaves the sensor's flags undecided near its thresholds.
struct threshold_writes {
  uint64_t total = 0;
  uint64_t need_range = 0;
  uint64_t baseline_range = 0;
};

enum class skip_kind : int {
  admission,   // a rail's valid bit rose in a cycle the model cannot place
  droop,       // a droop flag of the core or its rail undecided, or its quiet spell
  protection,  // the end of the reset protection not yet placed
  failsafe,    // the supervisor's throttle level undecided (throttle only)
  num_kinds
};

enum class check_group : int {
  apb,         // read data and PSLVERR of every completed transfer
  fast,        // stretch and throttle outputs every cycle
  snapshot,    // activity strobe and index
  vfseq,       // handshake and ordering rules, safety invariant
  didt,        // wake grants every cycle
  num_groups
};

// MODEL
class model_impl;

class model {
 public:
  explicit model(const model_size& size = model_size());
  ~model();
  model(const model&) = delete;
  model& operator=(const model&) = delete;

  const model_size& size() const;

  // Call once per rising edge with the ports of the cycle that the edge
  // ends. The observed outputs are checked against the model's prediction
  // for that cycle, then the model takes the edge.
  void cycle(const port_in& in, const port_out& out);

  // Check control
  void enable_check(check_group group, bool on);
  void set_mismatch_limit(size_t limit);  // keep at most this many records

  // Results
  uint64_t checks() const;
  uint64_t mismatch_count() const;
  const std::vector<mismatch>& mismatches() const;
  bool ok() const { return mismatch_count() == 0; }
  std::string first_mismatch_text() const;

  // Where the model stands
  uint64_t cycles_since_reset() const;
  uint64_t stamp() const;                 // interval count as regs_units_stamp_q
  bool in_reset() const;
  bool tick_now() const;                  // the next cycle is the tick cycle
  uint32_t cycle_in_interval() const;

  // Expected content of a register now. Returns false for an address that
  // completes with PSLVERR. Only the bits set in known_mask are predicted.
  bool expect_read(uint32_t addr, uint32_t& data, uint32_t& known_mask) const;
  uint64_t unchecked_reads() const;
  uint64_t alert_undecided_passes() const;  // limit and alloc passes that took an undecided alert record
  uint64_t fast_skipped() const;           // core-cycles whose outputs the model could not decide
  uint64_t fast_skipped(skip_kind kind) const;
  uint64_t fast_ambiguous() const;         // core-cycles checked against more than one droop state
  threshold_writes fast_writes() const;    // threshold writes and those the model could not decide

  // Model state for directed tests
  const config& active() const;
  const config& shadow() const;
  const therm_pub& therm() const;
  const pmeter_pub& pmeter() const;
  const limit_pub& limit() const;
  const alloc_pub& alloc() const;
  const snsif_stat& snsif() const;
  const droop_stat& droop() const;
  const vfseq_stat& vfseq() const;
  const didt_stat& didt() const;
  const agb_stat& agb() const;
  const valert_pub& valert() const;       // valert_units_pub_q
  const valert_stat& valert_status() const;
  uint32_t expected_alert_level(int rail) const;  // valert_droop_level_q
  uint32_t expected_grant(int core) const;
  uint32_t expected_stretch(int core) const;
  uint32_t expected_throttle(int core) const;

  // Stamp of the last tick whose allocator targets lm_vfseq took
  uint64_t targets_taken_stamp() const;

 private:
  model_impl* impl_;
};

// Unit functions, also exercised alone by the model unit tests
uint32_t vf_need(const vfseq_cfg& cfg, int rail, int32_t fuse_offset, uint32_t ratio);
uint32_t vf_fmax(const vfseq_cfg& cfg, int rail, int32_t fuse_offset, uint32_t vcode);
// A point of the table reaches the ratio and its need is at most the code
bool vf_covers(const vfseq_cfg& cfg, int rail, int32_t fuse_offset, uint32_t ratio, uint32_t vcode);

}  // namespace lm
