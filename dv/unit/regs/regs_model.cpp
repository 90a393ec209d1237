#include "regs_model.h"

#include <cstdio>
#include <cstdlib>

// RECORD LAYOUTS OF LM_PKG
const Layout L_SNS({{"bad", 1, NC},
                    {"warm", 1, NC},
                    {"blind", 1, NR},
                    {"baseline", SW + 9, NC},
                    {"own_drop", 8, NC},
                    {"own_valid", 1, NC}});
const Layout L_DROOP({{"l1_events", 32, NR},
                      {"l2_events", 32, NR},
                      {"stretch_cycles", 32, NR},
                      {"rail_droop", 1, NR}});
const Layout L_THERM(
    {{"temp", 14, NC}, {"warn", 1, NC}, {"high", 1, NC}, {"crit", 1, NC}, {"fault", 1, NC}});
const Layout L_PM({{"core_power", 24, NC},
                   {"rail_power", 24, NR},
                   {"pkg_power", 24, 1},
                   {"rail_curr", 16, NR},
                   {"tel_stale", 1, NR},
                   {"gain", 16, NR}});
const Layout L_LIM({{"budget", 16, 1},
                    {"cap", 8, NC},
                    {"sust_budget", 16, 1},
                    {"burst_budget", 16, 1},
                    {"trim", 25, 1},
                    {"sust_ewma", 24, 1},
                    {"burst_ewma", 24, 1},
                    {"rail_ceil", 8, NR},
                    {"therm_ceil", 8, NC}});
const Layout L_ALLOC({{"target", 8, NC}, {"level", 16, 1}, {"sum", 16, 1}, {"infeasible", 1, 1}});
const Layout L_VF({{"ratio", 8, NC},
                   {"clk_busy", 1, NC},
                   {"clk_fault", 1, NC},
                   {"vcode_ack", 8, NR},
                   {"vcode_req", 8, NR},
                   {"vcode_safe", 8, NR},
                   {"vcode_target", 8, NR},
                   {"need", 8, NR},
                   {"vmodel", 12, NR},
                   {"vmean", 12, NR},
                   {"vr_busy", 1, NR},
                   {"vr_fault", 1, NR},
                   {"table_pending", 1, NR},
                   {"boot_done", 1, 1}});
const Layout L_DIDT(
    {{"tokens", 8, NR}, {"worst_wait", 10, NR}, {"grants", 32, NR}, {"violation", 1, NR}});
const Layout L_AGB({{"offset", 8, NR},
                    {"count", 16, NR},
                    {"steps_up", 16, NR},
                    {"steps_down", 16, NR},
                    {"frozen", 1, NR}});
const Layout L_SAFE({{"core_fault", SAFE_CORE_KINDS, NC},
                     {"rail_fault", SAFE_RAIL_KINDS, NR},
                     {"pkg_fault", SAFE_UNITS, 1},
                     {"core_failsafe", 1, NC},
                     {"rail_failsafe", 1, NR},
                     {"pkg_failsafe", 1, 1},
                     {"raise", 1, 1},
                     {"head_stamp", 32, 1},
                     {"head_code", 4, 1},
                     {"head_index", 6, 1},
                     {"log_count", 5, 1},
                     {"log_overflow", 16, 1},
                     {"log_drop", 1, 1}});
const Layout L_ALERT({{"alert", 1, NR},
                      {"filtered", 1, NR},
                      {"trip", 1, NR},
                      {"hold", 1, NR},
                      {"trip_pulse", 1, NR}});
const Layout L_ALERT_PUB({{"reload", 1, NR}, {"freeze", 1, NR}, {"ceiling", 8, NR}, {"cap", 8, NC}});
const Layout L_EVT({{"vr_timeout", 1, NR},
                    {"clk_timeout", 1, NC},
                    {"vr_unexpected_ack", 1, NR},
                    {"clk_unexpected_ack", 1, NC}});

const Layout::Field& Layout::at(const std::string& name) const {
  for (auto& f : fields)
    if (f.name == name) return f;
  std::fprintf(stderr, "FAIL: no field %s\n", name.c_str());
  std::exit(2);
}

void Record::set(const std::string& f, unsigned i, uint64_t v) {
  const auto& fd = layout->at(f);
  if (i >= fd.count) {
    std::fprintf(stderr, "FAIL: index %u of %s\n", i, f.c_str());
    std::exit(2);
  }
  bits.set(fd.offset + i * fd.width, fd.width, v);
}

uint64_t Record::get(const std::string& f, unsigned i) const {
  const auto& fd = layout->at(f);
  if (i >= fd.count) {
    std::fprintf(stderr, "FAIL: index %u of %s\n", i, f.c_str());
    std::exit(2);
  }
  return bits.get(fd.offset + i * fd.width, fd.width);
}

static uint32_t field(uint32_t word, uint32_t mask, unsigned shift) { return (word & mask) >> shift; }

static bool any_rise(const Record& now, const Record& before, const char* f, unsigned count) {
  const auto& fd = now.layout->at(f);
  for (unsigned i = 0; i < count; i++) {
    unsigned k = fd.offset + i * fd.width;
    bool a = (now.bits.w[k / 32] >> (k % 32)) & 1u;
    bool b = (before.bits.w[k / 32] >> (k % 32)) & 1u;
    if (a && !b) return true;
  }
  return false;
}

static bool any_set(const Record& r, const char* f, unsigned count) {
  const auto& fd = r.layout->at(f);
  for (unsigned i = 0; i < count; i++) {
    unsigned k = fd.offset + i * fd.width;
    if ((r.bits.w[k / 32] >> (k % 32)) & 1u) return true;
  }
  return false;
}

// MAP
RegsModel::RegsModel() {
  auto add = [this](uint32_t a, uint32_t reset, uint32_t mask, bool lockable) {
    meta_[a] = CfgReg{reset & mask, mask, lockable};
  };
  add(LM_CTRL, LM_CTRL_RESET, LM_CTRL_MASK, false);
  add(LM_INTERVAL, LM_INTERVAL_RESET, LM_INTERVAL_CYCLES_MASK, false);
  add(LM_SNS_CTRL, LM_SNS_CTRL_RESET(NC),
      LM_SNS_CTRL_VOTE_MASK | LM_SNS_CTRL_BASE_SHIFT_MASK | LM_SNS_CTRL_RANGE_LIMIT_MASK, false);
  add(LM_SNS_TIME, LM_SNS_TIME_RESET, LM_SNS_TIME_FREEZE_MAX_MASK | LM_SNS_TIME_WARMUP_MASK, false);
  uint32_t sensor_mask = (1u << SW) - 1u;
  add(LM_SNS_RANGE, LM_SNS_RANGE_RESET(SW), sensor_mask | (sensor_mask << 16), false);
  add(LM_SNS_STUCK, LM_SNS_STUCK_RESET, LM_SNS_STUCK_WINDOW_MASK, false);
  add(LM_SNS_MARGIN, LM_SNS_MARGIN_RESET, 0xFFFFFFFFu, false);
  add(LM_SNS_L1, LM_SNS_L1_RESET, LM_SNS_L1_REF_MASK | LM_SNS_L1_WINDOW_MASK, false);
  for (unsigned w = 0; w < WORDS; w++) {
    unsigned left = NC - 32 * w;
    add(LM_SNS_OFF(w), LM_SNS_OFF_RESET, left >= 32 ? 0xFFFFFFFFu : (1u << left) - 1u, false);
  }
  for (unsigned r = 0; r < NR; r++)
    add(LM_SNS_RAIL(r), LM_SNS_RAIL_RESET, LM_SNS_RAIL_K_GAIN_MASK | LM_SNS_RAIL_IR_GAIN_MASK, false);
  for (unsigned r = 0; r < NR; r++)
    add(LM_SNS_OWN(r), LM_SNS_OWN_RESET, LM_SNS_OWN_GAIN_MASK | LM_SNS_OWN_WORST_MASK, false);
  add(LM_DROOP_CTRL, LM_DROOP_CTRL_RESET,
      LM_DROOP_CTRL_THROTTLE_L1_MASK | LM_DROOP_CTRL_THROTTLE_L2_MASK |
          LM_DROOP_CTRL_STRETCH_HOLD_MASK | LM_DROOP_CTRL_RAMP_DWELL_MASK,
      false);
  add(LM_THERM_CTRL, LM_THERM_CTRL_RESET,
      LM_THERM_CTRL_FILT_SHIFT_MASK | LM_THERM_CTRL_EMERG_THROTTLE_MASK |
          LM_THERM_CTRL_STUCK_INTERVALS_MASK,
      false);
  add(LM_THERM_WARN, LM_THERM_WARN_RESET, LM_THERM_TRIP_SET_MASK | LM_THERM_TRIP_CLR_MASK, false);
  add(LM_THERM_HIGH, LM_THERM_HIGH_RESET, LM_THERM_TRIP_SET_MASK | LM_THERM_TRIP_CLR_MASK, false);
  add(LM_THERM_CRIT, LM_THERM_CRIT_RESET, LM_THERM_TRIP_SET_MASK | LM_THERM_TRIP_CLR_MASK, false);
  add(LM_THERM_RANGE, LM_THERM_RANGE_RESET, LM_THERM_RANGE_LO_MASK | LM_THERM_RANGE_HI_MASK, false);
  add(LM_PM_CTRL, LM_PM_CTRL_RESET,
      LM_PM_CTRL_DYN_SHIFT_MASK | LM_PM_CTRL_CAL_LOG2_MASK | LM_PM_CTRL_CAL_STEP_SHIFT_MASK |
          LM_PM_CTRL_TEL_TIMEOUT_MASK,
      false);
  for (unsigned r = 0; r < NR; r++)
    add(LM_PM_GAIN_INIT(r), LM_PM_GAIN_INIT_RESET, LM_PM_GAIN_INIT_GAIN_MASK, false);
  for (unsigned e = 0; e < NE; e++) add(LM_PM_COEF(e), LM_PM_COEF_RESET, LM_PM_COEF_COEF_MASK, false);
  for (unsigned r = 0; r < NR; r++)
    add(LM_PM_VLAW(r), LM_PM_VLAW_RESET, LM_PM_VLAW_SLOPE_MASK | LM_PM_VLAW_VREF_MASK, false);
  for (unsigned i = 0; i < LM_LEAK_ENTRIES; i++)
    add(LM_PM_LEAK(i), LM_PM_LEAK_RESET(i), LM_PM_LEAK_LEAK_MASK, false);
  add(LM_LIM_SUST_LIMIT, LM_LIM_SUST_LIMIT_RESET, LM_LIM_POWER_MASK, false);
  add(LM_LIM_BURST_LIMIT, LM_LIM_BURST_LIMIT_RESET, LM_LIM_POWER_MASK, false);
  add(LM_LIM_SHIFT, LM_LIM_SHIFT_RESET, LM_LIM_SHIFT_SUST_MASK | LM_LIM_SHIFT_BURST_MASK, false);
  uint32_t gain_mask = LM_LIM_GAIN_KP_MASK | LM_LIM_GAIN_KI_MASK;
  add(LM_LIM_SUST_GAIN, LM_LIM_SUST_GAIN_RESET, gain_mask, false);
  add(LM_LIM_TRIM_KI, LM_LIM_TRIM_KI_RESET, LM_LIM_TRIM_KI_KI_MASK, false);
  add(LM_LIM_TRIM_RANGE, LM_LIM_TRIM_RANGE_RESET, LM_LIM_POWER_MASK, false);
  add(LM_LIM_BURST_GAIN, LM_LIM_BURST_GAIN_RESET, gain_mask, false);
  add(LM_LIM_CURR_GAIN, LM_LIM_CURR_GAIN_RESET, gain_mask, false);
  add(LM_LIM_THERM_GAIN, LM_LIM_THERM_GAIN_RESET, gain_mask, false);
  add(LM_LIM_PKG, LM_LIM_PKG_RESET, LM_LIM_PKG_AW_MARGIN_MASK | LM_LIM_PKG_PKG_MAX_MASK, false);
  for (unsigned r = 0; r < NR; r++)
    add(LM_LIM_CURR_LIMIT(r), LM_LIM_CURR_LIMIT_RESET, LM_LIM_CURR_LIMIT_LIMIT_MASK, false);
  for (unsigned c = 0; c < NC; c++) {
    add(LM_LIM_CORE(c), LM_LIM_CORE_RESET,
        LM_LIM_CORE_TEMP_LIMIT_MASK | LM_LIM_CORE_CORE_MAX_MASK | LM_LIM_CORE_REQUEST_MASK, false);
    add(LM_ALLOC_CORE(c), LM_ALLOC_CORE_RESET,
        LM_ALLOC_CORE_WEIGHT_MASK | LM_ALLOC_CORE_FLOOR_MASK, false);
  }
  for (unsigned r = 0; r < NR; r++) {
    add(LM_VF_GUARD(r), LM_VF_GUARD_RESET, LM_VF_GUARD_GUARDBAND_MASK, true);
    for (unsigned p = 0; p < LM_VF_POINTS; p++)
      add(LM_VF_TABLE(r, p), LM_VF_TABLE_RESET(p), LM_VF_TABLE_RATIO_MASK | LM_VF_TABLE_VCODE_MASK,
          true);
  }
  add(LM_VF_VRANGE, LM_VF_VRANGE_RESET,
      LM_VF_VRANGE_VMIN_MASK | LM_VF_VRANGE_VMAX_MASK | LM_VF_VRANGE_BOOT_VCODE_MASK, true);
  add(LM_VF_SLEW, LM_VF_SLEW_RESET, LM_VF_SLEW_SLEW_MASK | LM_VF_SLEW_SLEW_STEP_MASK, false);
  add(LM_VF_TIMEOUT, LM_VF_TIMEOUT_RESET, LM_VF_TIMEOUT_VR_MASK | LM_VF_TIMEOUT_CLK_MASK, false);
  add(LM_VF_VMEAN, LM_VF_VMEAN_RESET, LM_VF_VMEAN_SPACING_MASK | LM_VF_VMEAN_LOG2_MASK, false);
  add(LM_VF_STAGGER, LM_VF_STAGGER_RESET,
      LM_VF_STAGGER_INCR_SPACING_MASK | LM_VF_STAGGER_INCR_STEP_MASK, false);
  add(LM_DIDT_BUCKET, LM_DIDT_BUCKET_RESET,
      LM_DIDT_BUCKET_CAPACITY_MASK | LM_DIDT_BUCKET_REFILL_MASK, false);
  add(LM_DIDT_COST, LM_DIDT_COST_RESET, LM_DIDT_COST_VECTOR_MASK | LM_DIDT_COST_MATRIX_MASK,
      false);
  add(LM_DIDT_BOUND, LM_DIDT_BOUND_RESET(NWAKE), LM_DIDT_BOUND_WAIT_BOUND_MASK, false);
  add(LM_AGB_WINDOW, LM_AGB_WINDOW_RESET,
      LM_AGB_WINDOW_WINDOW_MASK | LM_AGB_WINDOW_STEP_MASK | LM_AGB_WINDOW_HOLD_MASK, true);
  add(LM_AGB_TARGET, LM_AGB_TARGET_RESET, LM_AGB_TARGET_LOW_MASK | LM_AGB_TARGET_HIGH_MASK, true);
  add(LM_AGB_BURST, LM_AGB_BURST_RESET, LM_AGB_BURST_QUIET_GAP_MASK | LM_AGB_BURST_RESIDENCY_MASK, true);
  add(LM_SAFE, LM_SAFE_RESET, LM_SAFE_RATIO_MASK | LM_SAFE_VCODE_MASK | LM_SAFE_THROTTLE_MASK,
      true);
  add(LM_ALERT_ENABLE, LM_ALERT_ENABLE_RESET(NR), (1u << NR) - 1u, true);
  add(LM_ALERT_RESPONSE, LM_ALERT_RESPONSE_RESET,
      LM_ALERT_RESPONSE_FILTER_MASK | LM_ALERT_RESPONSE_LEVEL_MASK | LM_ALERT_RESPONSE_STEP_MASK,
      false);
  add(LM_ALERT_HOLD, LM_ALERT_HOLD_RESET, LM_ALERT_HOLD_HOLD_MASK, false);
  add(LM_ALERT_TIMEOUT, LM_ALERT_TIMEOUT_RESET,
      LM_ALERT_TIMEOUT_STUCK_MASK | LM_ALERT_TIMEOUT_HANDOFF_MASK, false);
  reset();
}

void RegsModel::reset() {
  shadow_.clear();
  for (auto& m : meta_) shadow_[m.first] = m.second.reset;
  active_ = shadow_;
  lock_ = pending_ = applied_ = false;
  for (unsigned r = 0; r < LM_MAX_RAILS; r++) table_dirty_[r] = table_pending_[r] = false;
  apply_check_ = apply_index_ = apply_count_ = 0;
  cycle_ = stamp_ = 0;
  tick_prev_ = tick_prev2_ = false;
  for (unsigned a = 0; a <= LM_MAX_RAILS; a++) acc_[a] = pend_[a] = snap_[a] = 0;
  resid_.assign(NC, 0);
  for (unsigned u = 0; u < LM_NUM_UNITS_TIMED; u++) {
    busy_prev_[u] = false;
    done_[u] = 0;
  }
  overrun_ = 0;
  prev_ = Inputs();
  for (unsigned r = 0; r < NR; r++) prev_.sns.set("blind", r, 1);
  irq_status_ = irq_enable_ = 0;
  irq_out_ = false;
  cmd_bad_.assign(NC, false);
  cmd_fault_.assign(NC, false);
  cmd_violation_.assign(NR, false);
  cmd_worst_.assign(NR, false);
  cmd_core_clr_.assign(NC, 0);
  cmd_rail_clr_.assign(NR, 0);
  cmd_pkg_clr_ = 0;
  cmd_log_pop_ = cmd_overflow_clr_ = false;
  shadow_write_age_ = 1;
  for (unsigned r = 0; r < LM_MAX_RAILS; r++) trips_[r] = 0;
}

std::vector<uint32_t> RegsModel::mapped_addresses() const {
  std::vector<uint32_t> list;
  Inputs zero;
  for (uint32_t a = 0; a < 0x10000u; a += 4) {
    bool writable;
    uint32_t data;
    if (decode(a, writable, data, zero)) list.push_back(a);
  }
  return list;
}

// LEGALITY, IN THE ORDER OF THE CHECK NUMBERS
unsigned RegsModel::legality(const std::map<uint32_t, uint32_t>& sh, unsigned& index) {
  index = 0;
  uint32_t interval = sh.at(LM_INTERVAL) & 0xFFFFu;
  if (interval < LM_INTERVAL_CYCLES_MIN) return LM_CHECK_INTERVAL;
  if (field(sh.at(LM_SNS_CTRL), LM_SNS_CTRL_VOTE_MASK, 0) < 1) return LM_CHECK_SNS_VOTE;
  uint32_t range = sh.at(LM_SNS_RANGE);
  if (field(range, LM_SNS_RANGE_LO_MASK, 0) >= field(range, LM_SNS_RANGE_HI_MASK, 16))
    return LM_CHECK_SNS_RANGE;
  // Margins are signed 8-bit voltage codes
  uint32_t margin = sh.at(LM_SNS_MARGIN);
  int32_t set[2] = {(int8_t)(margin & 0xFFu), (int8_t)((margin >> 8) & 0xFFu)};
  int32_t rel[2] = {(int8_t)((margin >> 16) & 0xFFu), (int8_t)((margin >> 24) & 0xFFu)};
  uint32_t l1_word = sh.at(LM_SNS_L1);
  bool on_vnet = field(l1_word, LM_SNS_L1_REF_MASK, LM_SNS_L1_REF_SHIFT) != 0;
  uint32_t l1_window = field(l1_word, LM_SNS_L1_WINDOW_MASK, LM_SNS_L1_WINDOW_SHIFT);
  for (unsigned l = 0; l < 2; l++)
    if (rel[l] < set[l]) {
      index = l;
      return LM_CHECK_SNS_MARGIN_REL;
    }
  if (!on_vnet && set[0] < set[1]) return LM_CHECK_SNS_MARGIN_ORDER;
  uint32_t droop = sh.at(LM_DROOP_CTRL);
  uint32_t l1 = droop & 7u, l2 = (droop >> 4) & 7u;
  if (l1 < 1) return LM_CHECK_DROOP_L1;
  if (l2 < l1) return LM_CHECK_DROOP_ORDER;
  auto set_of = [&](uint32_t a) { return sh.at(a) & 0x3FFu; };
  auto clr_of = [&](uint32_t a) { return (sh.at(a) >> 16) & 0x3FFu; };
  if (clr_of(LM_THERM_WARN) > set_of(LM_THERM_WARN)) return LM_CHECK_THERM_WARN_HYST;
  if (clr_of(LM_THERM_HIGH) > set_of(LM_THERM_HIGH)) return LM_CHECK_THERM_HIGH_HYST;
  if (clr_of(LM_THERM_CRIT) > set_of(LM_THERM_CRIT)) return LM_CHECK_THERM_CRIT_HYST;
  if (set_of(LM_THERM_WARN) > set_of(LM_THERM_HIGH) || set_of(LM_THERM_HIGH) > set_of(LM_THERM_CRIT))
    return LM_CHECK_THERM_TRIP_ORDER;
  if (set_of(LM_THERM_RANGE) >= clr_of(LM_THERM_RANGE)) return LM_CHECK_THERM_RANGE;
  for (unsigned r = 0; r < NR; r++) {
    uint32_t g = sh.at(LM_PM_GAIN_INIT(r)) & 0xFFFFu;
    if (g < LM_PM_GAIN_INIT_MIN || g > LM_PM_GAIN_INIT_MAX) {
      index = r;
      return LM_CHECK_PM_GAIN_INIT;
    }
  }
  uint32_t shift = sh.at(LM_LIM_SHIFT);
  if ((shift & 0x1Fu) > 20) return LM_CHECK_LIM_SUST_SHIFT;
  if (((shift >> 8) & 0xFu) > 12) return LM_CHECK_LIM_BURST_SHIFT;
  uint32_t vr = sh.at(LM_VF_VRANGE);
  uint32_t vmin = vr & 0xFFu, vmax = (vr >> 8) & 0xFFu, boot = (vr >> 16) & 0xFFu;
  if (boot < vmin || boot > vmax) return LM_CHECK_VF_BOOT;
  for (unsigned r = 0; r < NR; r++)
    for (unsigned p = 1; p < LM_VF_POINTS; p++) {
      uint32_t now = sh.at(LM_VF_TABLE(r, p)), before = sh.at(LM_VF_TABLE(r, p - 1));
      if ((now & 0xFFu) < (before & 0xFFu) || ((now >> 8) & 0xFFu) < ((before >> 8) & 0xFFu)) {
        index = r * LM_VF_POINTS + p;
        return LM_CHECK_VF_TABLE;
      }
    }
  uint32_t vmean = sh.at(LM_VF_VMEAN);
  uint64_t spacing = vmean & 0xFFFFu, log2 = (vmean >> 16) & 0xFu;
  if (spacing < 1 || (spacing << log2) > interval) return LM_CHECK_VF_VMEAN;
  uint32_t fs = (sh.at(LM_SAFE) >> 8) & 0xFFu;
  if (fs < vmin || fs > vmax) return LM_CHECK_SAFE_VCODE;

  // Di/dt, in plain integers so nothing wraps
  uint32_t bucket = sh.at(LM_DIDT_BUCKET), costs = sh.at(LM_DIDT_COST);
  int64_t capacity = field(bucket, LM_DIDT_BUCKET_CAPACITY_MASK, LM_DIDT_BUCKET_CAPACITY_SHIFT);
  int64_t refill = field(bucket, LM_DIDT_BUCKET_REFILL_MASK, LM_DIDT_BUCKET_REFILL_SHIFT);
  int64_t cost[2] = {field(costs, LM_DIDT_COST_VECTOR_MASK, LM_DIDT_COST_VECTOR_SHIFT),
                     field(costs, LM_DIDT_COST_MATRIX_MASK, LM_DIDT_COST_MATRIX_SHIFT)};
  int64_t bound = field(sh.at(LM_DIDT_BOUND), LM_DIDT_BOUND_WAIT_BOUND_MASK, 0);
  int64_t cmax = cost[0] > cost[1] ? cost[0] : cost[1];
  int64_t span = bound - (int64_t)LM_DIDT_LATENCY;
  if (refill < 1) return LM_CHECK_DIDT_REFILL;
  for (unsigned k = 0; k < 2; k++)
    if (cost[k] < 1) {
      index = k;
      return LM_CHECK_DIDT_COST;
    }
  if (capacity < cmax + refill - 1) return LM_CHECK_DIDT_CAPACITY;
  if (span < 0 || span < (int64_t)NWAKE) return LM_CHECK_DIDT_BOUND;
  if (span * refill < (int64_t)NWAKE * cmax) return LM_CHECK_DIDT_RATE;

  // Adaptive guardband
  uint32_t window = sh.at(LM_AGB_WINDOW), target = sh.at(LM_AGB_TARGET);
  if (field(window, LM_AGB_WINDOW_WINDOW_MASK, LM_AGB_WINDOW_WINDOW_SHIFT) < 1)
    return LM_CHECK_AGB_WINDOW;
  if (field(target, LM_AGB_TARGET_LOW_MASK, LM_AGB_TARGET_LOW_SHIFT) >
      field(target, LM_AGB_TARGET_HIGH_MASK, LM_AGB_TARGET_HIGH_SHIFT))
    return LM_CHECK_AGB_TARGET;

  // Level references
  if (set[1] < 0 || rel[1] < 0) return LM_CHECK_SNS_L2_MARGIN;
  if (on_vnet && !(set[0] < rel[0] && rel[0] < 0)) return LM_CHECK_SNS_L1_VNET;
  if (l1_window > LM_SNS_L1_WINDOW_MAX) return LM_CHECK_SNS_L1_WINDOW;

  // Regulator alert, the handoff product in 64 bits so nothing wraps
  uint32_t response = sh.at(LM_ALERT_RESPONSE), timeout = sh.at(LM_ALERT_TIMEOUT);
  uint32_t filter = field(response, LM_ALERT_RESPONSE_FILTER_MASK, LM_ALERT_RESPONSE_FILTER_SHIFT);
  if (filter < LM_ALERT_FILTER_MIN || filter > LM_ALERT_FILTER_MAX) return LM_CHECK_ALERT_FILTER;
  if (field(sh.at(LM_ALERT_HOLD), LM_ALERT_HOLD_HOLD_MASK, 0) < LM_ALERT_HOLD_MIN)
    return LM_CHECK_ALERT_HOLD;
  if (field(timeout, LM_ALERT_TIMEOUT_STUCK_MASK, LM_ALERT_TIMEOUT_STUCK_SHIFT) < 1)
    return LM_CHECK_ALERT_STUCK;
  int64_t handoff = field(timeout, LM_ALERT_TIMEOUT_HANDOFF_MASK, LM_ALERT_TIMEOUT_HANDOFF_SHIFT);
  int64_t clk_timeout = field(sh.at(LM_VF_TIMEOUT), LM_VF_TIMEOUT_CLK_MASK, LM_VF_TIMEOUT_CLK_SHIFT);
  if (handoff < (int64_t)LM_ALERT_TARGET_TICKS ||
      (handoff - (int64_t)LM_ALERT_TARGET_TICKS) * (int64_t)interval < clk_timeout)
    return LM_CHECK_ALERT_HANDOFF;
  return LM_CHECK_NONE;
}

// STATUS REGISTERS
bool RegsModel::status_read(uint32_t a, uint32_t& d, const Inputs& in) const {
  d = 0;
  switch (a) {
    case LM_PM_PKG_POWER: d = (uint32_t)in.pm.get("pkg_power"); return true;
    case LM_LIM_BUDGET: d = (uint32_t)in.lim.get("budget"); return true;
    case LM_LIM_SUB_BUDGET:
      d = (uint32_t)in.lim.get("sust_budget") | ((uint32_t)in.lim.get("burst_budget") << 16);
      return true;
    case LM_LIM_TRIM: {
      uint32_t t = (uint32_t)in.lim.get("trim");
      d = (t & (1u << 24)) ? (t | 0xFE000000u) : t;
      return true;
    }
    case LM_LIM_SUST_EWMA: d = (uint32_t)in.lim.get("sust_ewma"); return true;
    case LM_LIM_BURST_EWMA: d = (uint32_t)in.lim.get("burst_ewma"); return true;
    case LM_ALLOC_LEVEL:
      d = (uint32_t)in.alloc.get("level") | ((uint32_t)in.alloc.get("sum") << 16);
      return true;
    case LM_PKG_FLAGS:
      d = (uint32_t)in.alloc.get("infeasible") << LM_PKG_FLAGS_ALLOC_INFEASIBLE_SHIFT |
          (uint32_t)in.vf.get("boot_done") << LM_PKG_FLAGS_VF_BOOT_DONE_SHIFT;
      return true;
    case LM_SAFE_PKG:
      d = (uint32_t)in.safe.get("pkg_fault") |
          (uint32_t)in.safe.get("pkg_failsafe") << LM_SAFE_FAILSAFE_SHIFT;
      return true;
    case LM_SAFE_LOG_STAMP: d = (uint32_t)in.safe.get("head_stamp"); return true;
    case LM_SAFE_LOG_ENTRY:
      d = (uint32_t)in.safe.get("head_code") << LM_SAFE_LOG_ENTRY_CODE_SHIFT |
          (uint32_t)in.safe.get("head_index") << LM_SAFE_LOG_ENTRY_INDEX_SHIFT |
          (uint32_t)in.safe.get("log_count") << LM_SAFE_LOG_ENTRY_COUNT_SHIFT;
      return true;
    case LM_SAFE_LOG_OVERFLOW: d = (uint32_t)in.safe.get("log_overflow"); return true;
    default: break;
  }
  for (unsigned c = 0; c < NC; c++) {
    if (a == LM_CORE_FLAGS(c)) {
      d = (uint32_t)in.sns.get("bad", c) << LM_CORE_FLAGS_SNS_BAD_SHIFT |
          (uint32_t)in.sns.get("warm", c) << LM_CORE_FLAGS_SNS_WARM_SHIFT |
          (uint32_t)in.therm.get("warn", c) << LM_CORE_FLAGS_THERM_WARN_SHIFT |
          (uint32_t)in.therm.get("high", c) << LM_CORE_FLAGS_THERM_HIGH_SHIFT |
          (uint32_t)in.therm.get("crit", c) << LM_CORE_FLAGS_THERM_CRIT_SHIFT |
          (uint32_t)in.therm.get("fault", c) << LM_CORE_FLAGS_THERM_FAULT_SHIFT |
          (uint32_t)in.vf.get("clk_busy", c) << LM_CORE_FLAGS_VF_CLK_BUSY_SHIFT |
          (uint32_t)in.vf.get("clk_fault", c) << LM_CORE_FLAGS_VF_CLK_FAULT_SHIFT;
      return true;
    }
    if (a == LM_SNS_BASELINE(c)) {
      uint32_t b = (uint32_t)in.sns.get("baseline", c);
      unsigned w = SW + 9;
      d = (b >> (w - 1)) & 1u ? (b | ~((1u << w) - 1u)) : b;
      return true;
    }
    if (a == LM_SNS_OWN_DROP(c)) {
      d = (uint32_t)in.sns.get("own_drop", c) << LM_SNS_OWN_DROP_DROP_SHIFT |
          (uint32_t)in.sns.get("own_valid", c) << LM_SNS_OWN_DROP_VALID_SHIFT;
      return true;
    }
    if (a == LM_THERM_TEMP(c)) {
      d = (uint32_t)in.therm.get("temp", c);
      return true;
    }
    if (a == LM_PM_CORE_POWER(c)) {
      d = (uint32_t)in.pm.get("core_power", c);
      return true;
    }
    if (a == LM_SAFE_CORE(c)) {
      d = (uint32_t)in.safe.get("core_fault", c) |
          (uint32_t)in.safe.get("core_failsafe", c) << LM_SAFE_FAILSAFE_SHIFT;
      return true;
    }
    if (a == LM_CORE_RATIO(c)) {
      d = (uint32_t)in.lim.get("cap", c) << LM_CORE_RATIO_LIM_CAP_SHIFT |
          (uint32_t)in.lim.get("therm_ceil", c) << LM_CORE_RATIO_LIM_THERM_CEIL_SHIFT |
          (uint32_t)in.alloc.get("target", c) << LM_CORE_RATIO_ALLOC_TARGET_SHIFT |
          (uint32_t)in.vf.get("ratio", c) << LM_CORE_RATIO_VF_RATIO_SHIFT;
      return true;
    }
  }
  for (unsigned r = 0; r < NR; r++) {
    if (a == LM_RAIL_FLAGS(r)) {
      d = (uint32_t)in.sns.get("blind", r) << LM_RAIL_FLAGS_SNS_BLIND_SHIFT |
          (uint32_t)in.droop.get("rail_droop", r) << LM_RAIL_FLAGS_DROOP_RAIL_SHIFT |
          (uint32_t)in.pm.get("tel_stale", r) << LM_RAIL_FLAGS_PM_TEL_STALE_SHIFT |
          (uint32_t)in.vf.get("vr_busy", r) << LM_RAIL_FLAGS_VF_VR_BUSY_SHIFT |
          (uint32_t)in.vf.get("vr_fault", r) << LM_RAIL_FLAGS_VF_VR_FAULT_SHIFT |
          (uint32_t)in.vf.get("table_pending", r) << LM_RAIL_FLAGS_VF_TABLE_PENDING_SHIFT |
          (uint32_t)in.didt.get("violation", r) << LM_RAIL_FLAGS_DIDT_VIOLATION_SHIFT |
          (uint32_t)in.agb.get("frozen", r) << LM_RAIL_FLAGS_AGB_FROZEN_SHIFT;
      return true;
    }
    if (a == LM_SAFE_RAIL(r)) {
      d = (uint32_t)in.safe.get("rail_fault", r) |
          (uint32_t)in.safe.get("rail_failsafe", r) << LM_SAFE_FAILSAFE_SHIFT;
      return true;
    }
    if (a == LM_DIDT_RAIL_WAIT(r)) {
      d = (uint32_t)in.didt.get("worst_wait", r) << LM_DIDT_RAIL_WAIT_WORST_WAIT_SHIFT |
          (uint32_t)in.didt.get("tokens", r) << LM_DIDT_RAIL_WAIT_TOKENS_SHIFT;
      return true;
    }
    if (a == LM_DIDT_RAIL_GRANTS(r)) {
      d = (uint32_t)in.didt.get("grants", r);
      return true;
    }
    if (a == LM_AGB_RAIL(r)) {
      d = (uint32_t)in.agb.get("offset", r) << LM_AGB_RAIL_OFFSET_SHIFT |
          (uint32_t)in.agb.get("count", r) << LM_AGB_RAIL_COUNT_SHIFT;
      return true;
    }
    if (a == LM_AGB_RAIL_STEPS(r)) {
      d = (uint32_t)in.agb.get("steps_up", r) << LM_AGB_RAIL_STEPS_UP_SHIFT |
          (uint32_t)in.agb.get("steps_down", r) << LM_AGB_RAIL_STEPS_DOWN_SHIFT;
      return true;
    }
    if (a == LM_DROOP_L1_EVENTS(r)) {
      d = (uint32_t)in.droop.get("l1_events", r);
      return true;
    }
    if (a == LM_DROOP_L2_EVENTS(r)) {
      d = (uint32_t)in.droop.get("l2_events", r);
      return true;
    }
    if (a == LM_DROOP_STRETCH_CYCLES(r)) {
      d = (uint32_t)in.droop.get("stretch_cycles", r);
      return true;
    }
    if (a == LM_PM_RAIL_POWER(r)) {
      d = (uint32_t)in.pm.get("rail_power", r);
      return true;
    }
    if (a == LM_PM_RAIL_TEL(r)) {
      d = (uint32_t)in.pm.get("rail_curr", r) | (uint32_t)in.pm.get("gain", r) << 16;
      return true;
    }
    if (a == LM_VF_RAIL_VCODE(r)) {
      d = (uint32_t)in.vf.get("vcode_ack", r) | (uint32_t)in.vf.get("vcode_req", r) << 8 |
          (uint32_t)in.vf.get("vcode_safe", r) << 16 | (uint32_t)in.vf.get("vcode_target", r) << 24;
      return true;
    }
    if (a == LM_VF_RAIL_NEED(r)) {
      d = (uint32_t)in.vf.get("need", r);
      return true;
    }
    if (a == LM_LIM_RAIL_CEIL(r)) {
      d = (uint32_t)in.lim.get("rail_ceil", r);
      return true;
    }
    if (a == LM_VF_RAIL_VMODEL(r)) {
      d = (uint32_t)in.vf.get("vmodel", r) | (uint32_t)in.vf.get("vmean", r) << 16;
      return true;
    }
    if (a == LM_ALERT_RAIL(r)) {
      d = (uint32_t)in.alert.get("alert", r) << LM_ALERT_RAIL_ALERT_SHIFT |
          (uint32_t)in.alert.get("filtered", r) << LM_ALERT_RAIL_FILTERED_SHIFT |
          (uint32_t)in.alert.get("trip", r) << LM_ALERT_RAIL_TRIP_SHIFT |
          (uint32_t)in.alert.get("hold", r) << LM_ALERT_RAIL_HOLD_SHIFT |
          (uint32_t)in.alert_pub.get("ceiling", r) << LM_ALERT_RAIL_CEILING_SHIFT;
      return true;
    }
  }
  return false;
}

// DECODE OF ONE ADDRESS
bool RegsModel::decode(uint32_t a, bool& writable, uint32_t& d, const Inputs& in) const {
  writable = false;
  d = 0;
  if (a & 3u) return false;
  switch (a) {
    case LM_ID: d = LM_ID_RESET; return true;
    case LM_PARAM: d = LM_PARAM_VALUE(NC, NR, SW, NE, AW); return true;
    case LM_COMMIT: d = pending_ ? 1u : 0u; writable = true; return true;
    case LM_APPLY_STATUS:
      d = apply_check_ | apply_index_ << LM_APPLY_STATUS_INDEX_SHIFT |
          apply_count_ << LM_APPLY_STATUS_COUNT_SHIFT;
      return true;
    case LM_LOCK: d = lock_ ? 1u : 0u; writable = !lock_; return true;
    case LM_CYCLE: d = cycle_; return true;
    case LM_STAMP: d = stamp_; return true;
    case LM_IRQ_STATUS: d = irq_status_; writable = true; return true;
    case LM_IRQ_ENABLE: d = irq_enable_; writable = true; return true;
    case LM_OVERRUN: d = overrun_; writable = true; return true;
    case LM_ENERGY_PKG_LO: d = (uint32_t)acc_[NR]; return true;
    case LM_ENERGY_PKG_HI: d = snap_[NR]; return true;
    case LM_DIDT_CLR: writable = true; return true;
    case LM_SAFE_LOG_POP: writable = true; return true;
    default: break;
  }
  // Supervision records and the overflow counter take writes, the log head
  // is read only
  bool safe_writable = a == LM_SAFE_PKG || a == LM_SAFE_LOG_OVERFLOW;
  for (unsigned c = 0; c < NC; c++) safe_writable |= a == LM_SAFE_CORE(c);
  for (unsigned r = 0; r < NR; r++) safe_writable |= a == LM_SAFE_RAIL(r);
  if (safe_writable) {
    writable = true;
    return status_read(a, d, in);
  }
  for (unsigned u = 0; u < LM_NUM_UNITS_TIMED; u++)
    if (a == LM_DONE_CYCLE(u)) {
      d = done_[u];
      writable = true;
      return true;
    }
  for (unsigned w = 0; w < WORDS; w++)
    if (a == LM_SNS_BAD_CLR(w) || a == LM_THERM_FAULT_CLR(w)) {
      writable = true;
      return true;
    }
  auto it = meta_.find(a);
  if (it != meta_.end()) {
    d = shadow_.at(a);
    writable = !(it->second.lockable && lock_);
    // The table of a rail that is pending, or becomes pending at this cycle's
    // apply, is not writable.
    int r = table_rail(a);
    if (r >= 0 && (table_pending_[r] || (table_dirty_[r] && apply_ok_now()))) writable = false;
    return true;
  }
  if (a >= LM_ACTIVE_OFFSET && a < 2 * LM_ACTIVE_OFFSET) {
    auto at = meta_.find(a - LM_ACTIVE_OFFSET);
    if (at != meta_.end()) {
      d = active_.at(at->first);
      return true;
    }
  }
  for (unsigned c = 0; c < NC; c++)
    if (a == LM_RESID(c)) {
      d = resid_[c];
      writable = true;
      return true;
    }
  for (unsigned r = 0; r < NR; r++) {
    if (a == LM_ALERT_TRIPS(r)) {
      d = trips_[r];
      writable = true;
      return true;
    }
    if (a == LM_ENERGY_RAIL_LO(r)) {
      d = (uint32_t)acc_[r];
      return true;
    }
    if (a == LM_ENERGY_RAIL_HI(r)) {
      d = snap_[r];
      return true;
    }
  }
  return status_read(a, d, in);
}

int RegsModel::table_rail(uint32_t a) {
  for (unsigned r = 0; r < NR; r++)
    if (a >= LM_VF_TABLE(r, 0) && a <= LM_VF_TABLE(r, LM_VF_POINTS - 1) && (a & 3u) == 0)
      return static_cast<int>(r);
  return -1;
}

// An apply that passes in the current cycle, for a transfer in its first
// access cycle, where no write completes.
bool RegsModel::apply_ok_now() const {
  unsigned index;
  return tick() && pending_ && !deferring() && legality(shadow_, index) == LM_CHECK_NONE;
}

Access RegsModel::access(bool write, uint32_t addr, uint32_t data, unsigned strb,
                         const Inputs& in) const {
  (void)data;
  Access r;
  bool writable;
  uint32_t d;
  bool hit = decode(addr, writable, d, in);
  r.err = !hit || (write && (!writable || strb != 0xFu));
  r.rdata = (!write && !r.err) ? d : 0;
  return r;
}

// ONE CYCLE
void RegsModel::cycle(const Inputs& in, bool wr, uint32_t wa, uint32_t wd, bool rd, uint32_t ra) {
  bool tick_now = tick();

  // Shadow, LOCK, COMMIT
  std::map<uint32_t, uint32_t> shadow_next = shadow_;
  bool commit_now = false, lock_next = lock_;
  if (wr) {
    auto it = meta_.find(wa);
    if (it != meta_.end()) shadow_next[wa] = wd & it->second.mask;
    if (wa == LM_COMMIT && (wd & 1u)) commit_now = true;
    if (wa == LM_LOCK && (wd & 1u)) lock_next = true;
  }

  // Apply, deferred by a shadow write in this cycle or the seven before it.
  // Otherwise the shadow set has not changed since then, so it is the set
  // that was checked and the set that is applied.
  bool shadow_write = wr && meta_.count(wa);
  bool defer = shadow_write || deferring();
  bool apply_req = tick_now && (pending_ || commit_now) && !defer;
  unsigned index;
  unsigned check = legality(shadow_, index);
  bool apply_ok = apply_req && check == LM_CHECK_NONE;
  bool apply_rej = apply_req && check != LM_CHECK_NONE;
  std::map<uint32_t, uint32_t> active_next = apply_ok ? shadow_ : active_;

  // V-F tables: an apply leaves the active table words and makes the dirty
  // rails pending, and an adopt of a pending rail copies its shadow words.
  bool dirty_next[LM_MAX_RAILS], table_pending_next[LM_MAX_RAILS];
  for (unsigned r = 0; r < NR; r++) {
    dirty_next[r] = table_dirty_[r];
    table_pending_next[r] = table_pending_[r];
    const bool adopt = ((in.adopt >> r) & 1u) && table_pending_[r];
    for (unsigned p = 0; p < LM_VF_POINTS; p++) {
      const uint32_t a = LM_VF_TABLE(r, p);
      active_next[a] = adopt ? shadow_.at(a) : active_.at(a);
    }
    if (adopt) table_pending_next[r] = false;
    if (apply_ok && table_dirty_[r]) {
      table_pending_next[r] = true;
      dirty_next[r] = false;
    }
    if (wr && table_rail(wa) == static_cast<int>(r) && meta_.count(wa)) dirty_next[r] = true;
  }
  for (unsigned r = 0; r < NR; r++) {
    table_dirty_[r] = dirty_next[r];
    table_pending_[r] = table_pending_next[r];
  }
  if (apply_ok) {
    apply_check_ = 0;
    apply_index_ = 0;
    apply_count_ = (apply_count_ + 1) & 0xFFFFu;
  } else if (apply_rej) {
    apply_check_ = check;
    apply_index_ = index;
  }
  pending_ = (pending_ || commit_now) && !apply_req;
  shadow_write_age_ = shadow_write ? 1u : (shadow_write_age_ < 1000u ? shadow_write_age_ + 1u : 1000u);
  applied_ = apply_ok;

  // Commands
  std::vector<bool> bad_next(NC, false), fault_next(NC, false);
  for (unsigned w = 0; wr && w < WORDS; w++)
    for (unsigned i = 0; i < 32 && 32 * w + i < NC; i++) {
      if (wa == LM_SNS_BAD_CLR(w)) bad_next[32 * w + i] = (wd >> i) & 1u;
      if (wa == LM_THERM_FAULT_CLR(w)) fault_next[32 * w + i] = (wd >> i) & 1u;
    }
  std::vector<bool> violation_next(NR, false), worst_next(NR, false);
  for (unsigned r = 0; wr && wa == LM_DIDT_CLR && r < NR; r++) {
    violation_next[r] = (wd >> (LM_DIDT_CLR_VIOLATION_SHIFT + r)) & 1u;
    worst_next[r] = (wd >> (LM_DIDT_CLR_WORST_SHIFT + r)) & 1u;
  }

  // Supervision commands
  std::vector<uint32_t> core_clr_next(NC, 0), rail_clr_next(NR, 0);
  uint32_t pkg_clr_next = 0;
  bool pop_next = false, overflow_clr_next = false;
  if (wr) {
    for (unsigned c = 0; c < NC; c++)
      if (wa == LM_SAFE_CORE(c)) core_clr_next[c] = wd & LM_SAFE_CORE_FAULT_MASK;
    for (unsigned r = 0; r < NR; r++)
      if (wa == LM_SAFE_RAIL(r)) rail_clr_next[r] = wd & LM_SAFE_RAIL_FAULT_MASK;
    if (wa == LM_SAFE_PKG) pkg_clr_next = wd & LM_SAFE_PKG_FAULT_MASK;
    pop_next = wa == LM_SAFE_LOG_POP && (wd & LM_SAFE_LOG_POP_POP_MASK);
    overflow_clr_next = wa == LM_SAFE_LOG_OVERFLOW;
  }

  // Energy, two stages after the tick
  uint32_t snap_next[LM_MAX_RAILS + 1];
  for (unsigned a = 0; a < NACC; a++) {
    snap_next[a] = snap_[a];
    bool lo = rd && (a < NR ? ra == LM_ENERGY_RAIL_LO(a) : ra == LM_ENERGY_PKG_LO);
    if (lo) snap_next[a] = (uint32_t)(acc_[a] >> 32);
  }
  for (unsigned a = 0; a < NACC; a++) {
    uint64_t power = a < NR ? in.pm.get("rail_power", a) : in.pm.get("pkg_power");
    uint64_t acc_next = tick_prev2_ ? acc_[a] + pend_[a] : acc_[a];
    if (tick_prev_) pend_[a] = power;
    acc_[a] = acc_next;
    snap_[a] = snap_next[a];
  }

  // Throttle residency
  for (unsigned c = 0; c < NC; c++) {
    bool throttled = in.throttle[c] != 0;
    if (wr && wa == LM_RESID(c))
      resid_[c] = throttled ? 1u : 0u;
    else if (throttled)
      resid_[c] = resid_[c] + 1u;
  }

  // Alert trips, saturating, and a write in a trip cycle leaves 1
  for (unsigned r = 0; r < NR; r++) {
    bool trip = in.alert.get("trip_pulse", r) != 0;
    if (wr && wa == LM_ALERT_TRIPS(r))
      trips_[r] = trip ? 1u : 0u;
    else if (trip && trips_[r] < LM_ALERT_TRIPS_COUNT_MASK)
      trips_[r]++;
  }

  // Overrun and done cycle
  uint32_t overrun_event = 0;
  for (unsigned u = 0; u < LM_NUM_UNITS_TIMED; u++) {
    if (tick_now && in.busy[u]) overrun_event |= 1u << u;
    bool fall = busy_prev_[u] && !in.busy[u];
    if (wr && wa == LM_DONE_CYCLE(u))
      done_[u] = fall ? cycle_ : 0u;
    else if (fall && cycle_ > done_[u])
      done_[u] = cycle_;
    busy_prev_[u] = in.busy[u];
  }
  uint32_t overrun_clear = (wr && wa == LM_OVERRUN) ? (wd & LM_OVERRUN_MASK) : 0u;
  overrun_ = (overrun_ & ~overrun_clear) | overrun_event;

  // Interrupts
  uint32_t ev = 0;
  if (apply_rej) ev |= 1u << LM_IRQ_APPLY_REJECT_SHIFT;
  if (apply_ok) ev |= 1u << LM_IRQ_APPLY_DONE_SHIFT;
  if (overrun_event) ev |= 1u << LM_IRQ_OVERRUN_SHIFT;
  if (any_rise(in.therm, prev_.therm, "warn", NC)) ev |= 1u << LM_IRQ_THERM_WARN_SHIFT;
  if (any_rise(in.therm, prev_.therm, "high", NC)) ev |= 1u << LM_IRQ_THERM_HIGH_SHIFT;
  if (any_rise(in.therm, prev_.therm, "crit", NC)) ev |= 1u << LM_IRQ_THERM_CRIT_SHIFT;
  if (any_rise(in.therm, prev_.therm, "fault", NC)) ev |= 1u << LM_IRQ_THERM_FAULT_SHIFT;
  if (any_rise(in.sns, prev_.sns, "bad", NC)) ev |= 1u << LM_IRQ_SNS_BAD_SHIFT;
  if (any_rise(in.sns, prev_.sns, "blind", NR)) ev |= 1u << LM_IRQ_SNS_BLIND_SHIFT;
  if (any_set(in.evt, "vr_timeout", NR)) ev |= 1u << LM_IRQ_VR_TIMEOUT_SHIFT;
  if (any_set(in.evt, "clk_timeout", NC)) ev |= 1u << LM_IRQ_CLK_TIMEOUT_SHIFT;
  if (any_set(in.evt, "vr_unexpected_ack", NR) || any_set(in.evt, "clk_unexpected_ack", NC))
    ev |= 1u << LM_IRQ_UNEXPECTED_ACK_SHIFT;
  if (in.alloc.get("infeasible") && !prev_.alloc.get("infeasible"))
    ev |= 1u << LM_IRQ_ALLOC_INFEASIBLE_SHIFT;
  if (any_rise(in.pm, prev_.pm, "tel_stale", NR)) ev |= 1u << LM_IRQ_TEL_STALE_SHIFT;
  if (any_rise(in.didt, prev_.didt, "violation", NR)) ev |= 1u << LM_IRQ_DIDT_VIOLATION_SHIFT;
  if (in.safe.get("raise")) ev |= 1u << LM_IRQ_FAULT_SHIFT;
  if (in.safe.get("log_count") != 0 && prev_.safe.get("log_count") == 0)
    ev |= 1u << LM_IRQ_LOG_NOT_EMPTY_SHIFT;
  if (in.safe.get("log_drop")) ev |= 1u << LM_IRQ_LOG_OVERFLOW_SHIFT;
  if (any_rise(in.safe, prev_.safe, "core_failsafe", NC)) ev |= 1u << LM_IRQ_FAILSAFE_SHIFT;
  if (any_set(in.alert, "trip_pulse", NR)) ev |= 1u << LM_IRQ_ALERT_TRIP_SHIFT;
  uint32_t irq_clear = (wr && wa == LM_IRQ_STATUS) ? (wd & LM_IRQ_ALL_MASK) : 0u;
  irq_out_ = (irq_status_ & irq_enable_) != 0;
  irq_status_ = (irq_status_ & ~irq_clear) | ev;
  if (wr && wa == LM_IRQ_ENABLE) irq_enable_ = wd & LM_IRQ_ALL_MASK;

  // Commit the rest of the state
  shadow_ = shadow_next;
  active_ = active_next;
  lock_ = lock_next;
  cmd_bad_ = bad_next;
  cmd_fault_ = fault_next;
  cmd_violation_ = violation_next;
  cmd_worst_ = worst_next;
  cmd_core_clr_ = core_clr_next;
  cmd_rail_clr_ = rail_clr_next;
  cmd_pkg_clr_ = pkg_clr_next;
  cmd_log_pop_ = pop_next;
  cmd_overflow_clr_ = overflow_clr_next;
  prev_ = in;
  tick_prev2_ = tick_prev_;
  tick_prev_ = tick_now;
  if (tick_now) stamp_++;
  cycle_ = tick_now ? 0 : cycle_ + 1;
}
