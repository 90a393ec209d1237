// Register file model: map, shadow and active copies, apply checks, counters.
#include <algorithm>

#include "lm_model_impl.h"
#include "lm_regs.h"

namespace lm {

// MAP
void regs_model::build_map() {
  map_.clear();
  auto add = [this](uint32_t addr, uint32_t mask_bits, uint32_t reset, bool lockable) {
    map_[addr] = cfg_reg{mask_bits, reset & mask_bits, lockable, 0, 0};
  };
  const int words = (size_.cores + 31) / 32;
  const uint32_t range_mask = mask(size_.sensor_w) | (mask(size_.sensor_w) << 16);

  add(LM_CTRL, LM_CTRL_MASK, LM_CTRL_RESET, false);
  add(LM_INTERVAL, 0xffff, LM_INTERVAL_RESET, false);
  add(LM_SNS_CTRL, 0x00ff0f7f, LM_SNS_CTRL_RESET(uint32_t(size_.cores)), false);
  add(LM_SNS_TIME, 0xffffffff, LM_SNS_TIME_RESET, false);
  add(LM_SNS_RANGE, range_mask, LM_SNS_RANGE_RESET(size_.sensor_w), false);
  add(LM_SNS_STUCK, 0xffff, LM_SNS_STUCK_RESET, false);
  add(LM_SNS_MARGIN, 0xffffffff, LM_SNS_MARGIN_RESET, false);
  add(LM_SNS_L1, LM_SNS_L1_REF_MASK | LM_SNS_L1_WINDOW_MASK, LM_SNS_L1_RESET, false);
  for (int w = 0; w < words; w++) {
    const int bits = size_.cores - 32 * w;
    add(LM_SNS_OFF(w), bits >= 32 ? 0xffffffffu : mask(bits), 0, false);
  }
  for (int r = 0; r < size_.rails; r++) add(LM_SNS_RAIL(r), 0x0fff03ff, LM_SNS_RAIL_RESET, false);
  for (int r = 0; r < size_.rails; r++) {
    add(LM_SNS_OWN(r), LM_SNS_OWN_GAIN_MASK | LM_SNS_OWN_WORST_MASK, LM_SNS_OWN_RESET, false);
  }
  add(LM_DROOP_CTRL, 0xffffff77, LM_DROOP_CTRL_RESET, false);
  add(LM_THERM_CTRL, 0xffff0077, LM_THERM_CTRL_RESET, false);
  add(LM_THERM_WARN, 0x03ff03ff, LM_THERM_WARN_RESET, false);
  add(LM_THERM_HIGH, 0x03ff03ff, LM_THERM_HIGH_RESET, false);
  add(LM_THERM_CRIT, 0x03ff03ff, LM_THERM_CRIT_RESET, false);
  add(LM_THERM_RANGE, 0x03ff03ff, LM_THERM_RANGE_RESET, false);
  add(LM_PM_CTRL, 0x00ffff1f, LM_PM_CTRL_RESET, false);
  for (int r = 0; r < size_.rails; r++) add(LM_PM_GAIN_INIT(r), 0xffff, LM_PM_GAIN_INIT_RESET, false);
  for (int e = 0; e < size_.events; e++) add(LM_PM_COEF(e), 0xfff, LM_PM_COEF_RESET, false);
  for (int r = 0; r < size_.rails; r++) add(LM_PM_VLAW(r), 0x00ff0fff, LM_PM_VLAW_RESET, false);
  for (int i = 0; i < 64; i++) add(LM_PM_LEAK(i), 0xffff, LM_PM_LEAK_RESET(i), false);
  add(LM_LIM_SUST_LIMIT, 0xffffff, LM_LIM_SUST_LIMIT_RESET, false);
  add(LM_LIM_BURST_LIMIT, 0xffffff, LM_LIM_BURST_LIMIT_RESET, false);
  add(LM_LIM_SHIFT, 0x0f1f, LM_LIM_SHIFT_RESET, false);
  add(LM_LIM_SUST_GAIN, 0xffffffff, LM_LIM_SUST_GAIN_RESET, false);
  add(LM_LIM_TRIM_KI, 0xffff, LM_LIM_TRIM_KI_RESET, false);
  add(LM_LIM_TRIM_RANGE, 0xffffff, LM_LIM_TRIM_RANGE_RESET, false);
  add(LM_LIM_BURST_GAIN, 0xffffffff, LM_LIM_BURST_GAIN_RESET, false);
  add(LM_LIM_CURR_GAIN, 0xffffffff, LM_LIM_CURR_GAIN_RESET, false);
  add(LM_LIM_THERM_GAIN, 0xffffffff, LM_LIM_THERM_GAIN_RESET, false);
  add(LM_LIM_PKG, 0xffffffff, LM_LIM_PKG_RESET, false);
  for (int r = 0; r < size_.rails; r++) add(LM_LIM_CURR_LIMIT(r), 0xffff, LM_LIM_CURR_LIMIT_RESET, false);
  for (int c = 0; c < size_.cores; c++) add(LM_LIM_CORE(c), 0xffff03ff, LM_LIM_CORE_RESET, false);
  for (int c = 0; c < size_.cores; c++) add(LM_ALLOC_CORE(c), 0xffff, LM_ALLOC_CORE_RESET, false);
  for (int r = 0; r < size_.rails; r++) add(LM_VF_GUARD(r), 0xff, LM_VF_GUARD_RESET, true);
  add(LM_VF_VRANGE, 0xffffff, LM_VF_VRANGE_RESET, true);
  add(LM_VF_SLEW, 0xffff0007, LM_VF_SLEW_RESET, false);
  add(LM_VF_TIMEOUT, 0xffffffff, LM_VF_TIMEOUT_RESET, false);
  add(LM_VF_VMEAN, 0x000fffff, LM_VF_VMEAN_RESET, false);
  add(LM_VF_STAGGER, 0x00ffffff, LM_VF_STAGGER_RESET, false);
  add(LM_DIDT_BUCKET, 0xffff, LM_DIDT_BUCKET_RESET, false);
  add(LM_DIDT_COST, 0xffff, LM_DIDT_COST_RESET, false);
  add(LM_DIDT_BOUND, 0x3ff, didt_bound_reset(size_), false);
  add(LM_AGB_WINDOW, 0x00ff0fff, LM_AGB_WINDOW_RESET, true);
  add(LM_AGB_TARGET, 0xffffffff, LM_AGB_TARGET_RESET, true);
  add(LM_AGB_BURST, 0xffff, LM_AGB_BURST_RESET, true);
  add(LM_SAFE, 0x0007ffff, LM_SAFE_RESET, true);
  for (int r = 0; r < size_.rails; r++) {
    for (int p = 0; p < 32; p++) add(LM_VF_TABLE(r, p), 0xffff, LM_VF_TABLE_RESET(p), true);
  }
  add(kAlertEnableAddr, mask(size_.rails), mask(size_.rails), true);
  add(kAlertResponseAddr, kAlertResponseMask, kAlertResponseReset, false);
  add(kAlertHoldAddr, kAlertHoldMask, kAlertHoldReset, false);
  add(kAlertTimeoutAddr, kAlertTimeoutMask, kAlertTimeoutReset, false);
  for (auto& entry : map_) {
    entry.second.shadow = entry.second.reset;
    entry.second.active = entry.second.reset;
  }
}

// DECODE
config regs_model::decode(bool use_shadow) const {
  config cfg(size_);
  auto word = [&](uint32_t addr) {
    const cfg_reg& reg = map_.at(addr);
    return use_shadow ? reg.shadow : reg.active;
  };
  auto field = [](uint32_t value, int lsb, int width) { return (value >> lsb) & mask(width); };

  const uint32_t ctrl = word(LM_CTRL);
  cfg.ctrl.en_block = ctrl & 1;
  cfg.ctrl.en_droop = (ctrl >> 1) & 1;
  cfg.ctrl.en_therm = (ctrl >> 2) & 1;
  cfg.ctrl.en_pmeter = (ctrl >> 3) & 1;
  cfg.ctrl.en_cal = (ctrl >> 4) & 1;
  cfg.ctrl.en_limit = (ctrl >> 5) & 1;
  cfg.ctrl.en_alloc = (ctrl >> 6) & 1;
  cfg.ctrl.en_vfseq = (ctrl >> 7) & 1;
  cfg.ctrl.en_agb = (ctrl >> 8) & 1;
  cfg.ctrl.en_didt = (ctrl >> 9) & 1;
  cfg.ctrl.en_safe = (ctrl >> 10) & 1;
  cfg.ctrl.interval_cycles = word(LM_INTERVAL) & 0xffff;

  const uint32_t sns = word(LM_SNS_CTRL);
  cfg.snsif.vote = field(sns, 0, 7);
  cfg.snsif.base_shift = field(sns, 8, 4);
  cfg.snsif.range_limit = field(sns, 16, 8);
  cfg.snsif.freeze_max = field(word(LM_SNS_TIME), 0, 16);
  cfg.snsif.warmup = field(word(LM_SNS_TIME), 16, 16);
  cfg.snsif.range_lo = field(word(LM_SNS_RANGE), 0, size_.sensor_w);
  cfg.snsif.range_hi = field(word(LM_SNS_RANGE), 16, size_.sensor_w);
  cfg.snsif.stuck_window = field(word(LM_SNS_STUCK), 0, 16);
  const uint32_t margin = word(LM_SNS_MARGIN);
  cfg.snsif.margin_set[0] = sext(field(margin, 0, 8), 8);
  cfg.snsif.margin_set[1] = sext(field(margin, 8, 8), 8);
  cfg.snsif.margin_rel[0] = sext(field(margin, 16, 8), 8);
  cfg.snsif.margin_rel[1] = sext(field(margin, 24, 8), 8);
  cfg.snsif.l1_ref = (word(LM_SNS_L1) & LM_SNS_L1_REF_MASK) >> LM_SNS_L1_REF_SHIFT;
  cfg.snsif.l1_window = (word(LM_SNS_L1) & LM_SNS_L1_WINDOW_MASK) >> LM_SNS_L1_WINDOW_SHIFT;
  for (int c = 0; c < size_.cores; c++) cfg.snsif.sensor_off[c] = (word(LM_SNS_OFF(c / 32)) >> (c % 32)) & 1;
  for (int r = 0; r < size_.rails; r++) {
    cfg.snsif.k_gain[r] = field(word(LM_SNS_RAIL(r)), 0, 10);
    cfg.snsif.ir_gain[r] = field(word(LM_SNS_RAIL(r)), 16, 12);
    cfg.snsif.own_gain[r] = (word(LM_SNS_OWN(r)) & LM_SNS_OWN_GAIN_MASK) >> LM_SNS_OWN_GAIN_SHIFT;
    cfg.snsif.own_worst[r] = (word(LM_SNS_OWN(r)) & LM_SNS_OWN_WORST_MASK) >> LM_SNS_OWN_WORST_SHIFT;
  }

  const uint32_t droop = word(LM_DROOP_CTRL);
  cfg.droop.throttle_l1 = field(droop, 0, 3);
  cfg.droop.throttle_l2 = field(droop, 4, 3);
  cfg.droop.stretch_hold = field(droop, 8, 8);
  cfg.droop.ramp_dwell = field(droop, 16, 16);

  const uint32_t therm = word(LM_THERM_CTRL);
  cfg.therm.filt_shift = field(therm, 0, 3);
  cfg.therm.emerg_throttle = field(therm, 4, 3);
  cfg.therm.stuck_intervals = field(therm, 16, 16);
  cfg.therm.warn_set = field(word(LM_THERM_WARN), 0, 10);
  cfg.therm.warn_clr = field(word(LM_THERM_WARN), 16, 10);
  cfg.therm.high_set = field(word(LM_THERM_HIGH), 0, 10);
  cfg.therm.high_clr = field(word(LM_THERM_HIGH), 16, 10);
  cfg.therm.crit_set = field(word(LM_THERM_CRIT), 0, 10);
  cfg.therm.crit_clr = field(word(LM_THERM_CRIT), 16, 10);
  cfg.therm.range_lo = field(word(LM_THERM_RANGE), 0, 10);
  cfg.therm.range_hi = field(word(LM_THERM_RANGE), 16, 10);

  const uint32_t pm = word(LM_PM_CTRL);
  cfg.pmeter.dyn_shift = field(pm, 0, 5);
  cfg.pmeter.cal_log2 = field(pm, 8, 4);
  cfg.pmeter.cal_step_shift = field(pm, 12, 4);
  cfg.pmeter.tel_timeout = field(pm, 16, 8);
  for (int r = 0; r < size_.rails; r++) cfg.pmeter.gain_init[r] = field(word(LM_PM_GAIN_INIT(r)), 0, 16);
  for (int e = 0; e < size_.events; e++) cfg.pmeter.coef[e] = field(word(LM_PM_COEF(e)), 0, 12);
  for (int r = 0; r < size_.rails; r++) {
    cfg.pmeter.vlaw_slope[r] = field(word(LM_PM_VLAW(r)), 0, 12);
    cfg.pmeter.vlaw_vref[r] = field(word(LM_PM_VLAW(r)), 16, 8);
  }
  for (int i = 0; i < 64; i++) cfg.pmeter.leak[i] = field(word(LM_PM_LEAK(i)), 0, 16);

  cfg.limit.sust_limit = field(word(LM_LIM_SUST_LIMIT), 0, 24);
  cfg.limit.burst_limit = field(word(LM_LIM_BURST_LIMIT), 0, 24);
  cfg.limit.sust_shift = field(word(LM_LIM_SHIFT), 0, 5);
  cfg.limit.burst_shift = field(word(LM_LIM_SHIFT), 8, 4);
  cfg.limit.sust_kp = field(word(LM_LIM_SUST_GAIN), 0, 16);
  cfg.limit.sust_ki = field(word(LM_LIM_SUST_GAIN), 16, 16);
  cfg.limit.trim_ki = field(word(LM_LIM_TRIM_KI), 0, 16);
  cfg.limit.trim_range = field(word(LM_LIM_TRIM_RANGE), 0, 24);
  cfg.limit.burst_kp = field(word(LM_LIM_BURST_GAIN), 0, 16);
  cfg.limit.burst_ki = field(word(LM_LIM_BURST_GAIN), 16, 16);
  cfg.limit.curr_kp = field(word(LM_LIM_CURR_GAIN), 0, 16);
  cfg.limit.curr_ki = field(word(LM_LIM_CURR_GAIN), 16, 16);
  cfg.limit.therm_kp = field(word(LM_LIM_THERM_GAIN), 0, 16);
  cfg.limit.therm_ki = field(word(LM_LIM_THERM_GAIN), 16, 16);
  cfg.limit.aw_margin = field(word(LM_LIM_PKG), 0, 16);
  cfg.limit.pkg_max = field(word(LM_LIM_PKG), 16, 16);
  for (int r = 0; r < size_.rails; r++) cfg.limit.curr_limit[r] = field(word(LM_LIM_CURR_LIMIT(r)), 0, 16);
  for (int c = 0; c < size_.cores; c++) {
    const uint32_t core = word(LM_LIM_CORE(c));
    cfg.limit.temp_limit[c] = field(core, 0, 10);
    cfg.limit.core_max[c] = field(core, 16, 8);
    cfg.limit.request[c] = field(core, 24, 8);
    cfg.alloc.weight[c] = field(word(LM_ALLOC_CORE(c)), 0, 8);
    cfg.alloc.floor[c] = field(word(LM_ALLOC_CORE(c)), 8, 8);
  }

  for (int r = 0; r < size_.rails; r++) {
    cfg.vfseq.guardband[r] = field(word(LM_VF_GUARD(r)), 0, 8);
    for (int p = 0; p < 32; p++) {
      cfg.vfseq.vf_ratio[r][p] = field(word(LM_VF_TABLE(r, p)), 0, 8);
      cfg.vfseq.vf_vcode[r][p] = field(word(LM_VF_TABLE(r, p)), 8, 8);
    }
  }
  const uint32_t vrange = word(LM_VF_VRANGE);
  cfg.vfseq.vmin = field(vrange, 0, 8);
  cfg.vfseq.vmax = field(vrange, 8, 8);
  cfg.vfseq.boot_vcode = field(vrange, 16, 8);
  cfg.vfseq.slew = field(word(LM_VF_SLEW), 0, 3);
  cfg.vfseq.slew_step = field(word(LM_VF_SLEW), 16, 16);
  cfg.vfseq.vr_timeout = field(word(LM_VF_TIMEOUT), 0, 16);
  cfg.vfseq.clk_timeout = field(word(LM_VF_TIMEOUT), 16, 16);
  cfg.vfseq.vmean_spacing = field(word(LM_VF_VMEAN), 0, 16);
  cfg.vfseq.vmean_log2 = field(word(LM_VF_VMEAN), 16, 4);
  cfg.vfseq.incr_spacing = field(word(LM_VF_STAGGER), 0, 16);
  cfg.vfseq.incr_step = field(word(LM_VF_STAGGER), 16, 8);

  cfg.didt.capacity = field(word(LM_DIDT_BUCKET), 0, 8);
  cfg.didt.refill = field(word(LM_DIDT_BUCKET), 8, 8);
  cfg.didt.cost[0] = field(word(LM_DIDT_COST), 0, 8);
  cfg.didt.cost[1] = field(word(LM_DIDT_COST), 8, 8);
  cfg.didt.wait_bound = field(word(LM_DIDT_BOUND), 0, 10);
  cfg.agb.window = field(word(LM_AGB_WINDOW), 0, 8);
  cfg.agb.step = field(word(LM_AGB_WINDOW), 8, 4);
  cfg.agb.hold = field(word(LM_AGB_WINDOW), 16, 8);
  cfg.agb.low_target = field(word(LM_AGB_TARGET), 0, 16);
  cfg.agb.high_target = field(word(LM_AGB_TARGET), 16, 16);
  cfg.agb.quiet_gap = field(word(LM_AGB_BURST), 0, 8);
  cfg.agb.residency = field(word(LM_AGB_BURST), 8, 8);

  const uint32_t safe = word(LM_SAFE);
  cfg.safe.failsafe_ratio = field(safe, 0, 8);
  cfg.safe.failsafe_vcode = field(safe, 8, 8);
  cfg.safe.failsafe_throttle = field(safe, 16, 3);

  for (int r = 0; r < size_.rails; r++) cfg.valert.enable[r] = (word(kAlertEnableAddr) >> r) & 1;
  const uint32_t response = word(kAlertResponseAddr);
  cfg.valert.filter = field(response, 0, 4);
  cfg.valert.level = field(response, 8, 3);
  cfg.valert.step = field(response, 16, 8);
  cfg.valert.hold = field(word(kAlertHoldAddr), 0, 8);
  cfg.valert.stuck_timeout = field(word(kAlertTimeoutAddr), 0, 16);
  cfg.valert.handoff_timeout = field(word(kAlertTimeoutAddr), 16, 16);
  return cfg;
}

// APPLY CHECKS
// Returns 0 when legal, else the number of the first failing check.
uint32_t regs_model::check_config(const config& cfg, uint32_t& index) const {
  index = 0;
  if (cfg.ctrl.interval_cycles < LM_INTERVAL_CYCLES_MIN) return LM_CHECK_INTERVAL;
  if (cfg.snsif.vote < 1) return LM_CHECK_SNS_VOTE;
  if (!(cfg.snsif.range_lo < cfg.snsif.range_hi)) return LM_CHECK_SNS_RANGE;
  const bool l1_on_need = cfg.snsif.l1_ref == 0;
  for (int l = 0; l < 2; l++) {
    if (cfg.snsif.margin_rel[l] < cfg.snsif.margin_set[l]) {
      index = l;
      return LM_CHECK_SNS_MARGIN_REL;
    }
  }
  if (l1_on_need && cfg.snsif.margin_set[0] < cfg.snsif.margin_set[1]) return LM_CHECK_SNS_MARGIN_ORDER;
  if (cfg.droop.throttle_l1 < 1) return LM_CHECK_DROOP_L1;
  if (cfg.droop.throttle_l2 < cfg.droop.throttle_l1) return LM_CHECK_DROOP_ORDER;
  if (cfg.therm.warn_clr > cfg.therm.warn_set) return LM_CHECK_THERM_WARN_HYST;
  if (cfg.therm.high_clr > cfg.therm.high_set) return LM_CHECK_THERM_HIGH_HYST;
  if (cfg.therm.crit_clr > cfg.therm.crit_set) return LM_CHECK_THERM_CRIT_HYST;
  if (!(cfg.therm.warn_set <= cfg.therm.high_set && cfg.therm.high_set <= cfg.therm.crit_set)) {
    return LM_CHECK_THERM_TRIP_ORDER;
  }
  if (!(cfg.therm.range_lo < cfg.therm.range_hi)) return LM_CHECK_THERM_RANGE;
  for (int r = 0; r < size_.rails; r++) {
    if (cfg.pmeter.gain_init[r] < LM_PM_GAIN_INIT_MIN || cfg.pmeter.gain_init[r] > LM_PM_GAIN_INIT_MAX) {
      index = r;
      return LM_CHECK_PM_GAIN_INIT;
    }
  }
  if (cfg.limit.sust_shift > 20) return LM_CHECK_LIM_SUST_SHIFT;
  if (cfg.limit.burst_shift > 12) return LM_CHECK_LIM_BURST_SHIFT;
  if (!(cfg.vfseq.vmin <= cfg.vfseq.boot_vcode && cfg.vfseq.boot_vcode <= cfg.vfseq.vmax)) {
    return LM_CHECK_VF_BOOT;
  }
  for (int r = 0; r < size_.rails; r++) {
    for (int p = 1; p < 32; p++) {
      if (cfg.vfseq.vf_ratio[r][p] < cfg.vfseq.vf_ratio[r][p - 1] ||
          cfg.vfseq.vf_vcode[r][p] < cfg.vfseq.vf_vcode[r][p - 1]) {
        index = 32 * r + p;
        return LM_CHECK_VF_TABLE;
      }
    }
  }
  if (cfg.vfseq.vmean_spacing < 1 ||
      (uint64_t(cfg.vfseq.vmean_spacing) << cfg.vfseq.vmean_log2) > cfg.ctrl.interval_cycles) {
    return LM_CHECK_VF_VMEAN;
  }
  if (!(cfg.vfseq.vmin <= cfg.safe.failsafe_vcode && cfg.safe.failsafe_vcode <= cfg.vfseq.vmax)) {
    return LM_CHECK_SAFE_VCODE;
  }

  // Wake scheduler, so that every wait stays within the bound
  const uint64_t requesters = 2 * uint64_t(size_.cores_per_rail());
  const uint64_t latency = 2;
  const uint64_t cost_max = std::max(cfg.didt.cost[0], cfg.didt.cost[1]);
  const uint64_t bound = cfg.didt.wait_bound;
  if (cfg.didt.refill < 1) return LM_CHECK_DIDT_REFILL;
  for (int k = 0; k < 2; k++) {
    if (cfg.didt.cost[k] < 1) {
      index = k;
      return LM_CHECK_DIDT_COST;
    }
  }
  if (cfg.didt.capacity + 1 < cost_max + cfg.didt.refill) return LM_CHECK_DIDT_CAPACITY;
  if (bound < latency || bound - latency < requesters) return LM_CHECK_DIDT_BOUND;
  if ((bound - latency) * cfg.didt.refill < requesters * cost_max) return LM_CHECK_DIDT_RATE;
  if (cfg.agb.window == 0) return LM_CHECK_AGB_WINDOW;
  if (cfg.agb.low_target > cfg.agb.high_target) return LM_CHECK_AGB_TARGET;


  // Level 2 never below need, level 1 on Vnet below the quiet code
  if (cfg.snsif.margin_set[1] < 0 || cfg.snsif.margin_rel[1] < 0) return LM_CHECK_SNS_L2_MARGIN;
  if (!l1_on_need && !(cfg.snsif.margin_set[0] < cfg.snsif.margin_rel[0] && cfg.snsif.margin_rel[0] < 0)) {
    return LM_CHECK_SNS_L1_VNET;
  }
  if (cfg.snsif.l1_window > LM_SNS_L1_WINDOW_MAX) return LM_CHECK_SNS_L1_WINDOW;

  // Regulator alert: the hold covers the throttled telemetry, and the
  // handoff timeout the stepped targets and a clock-handshake timeout
  const valert_cfg& alert = cfg.valert;
  if (alert.filter < 1 || alert.filter > kAlertFilterMax) return kCheckAlertFilter;
  if (alert.hold < kAlertTelLag) return kCheckAlertHold;
  if (alert.stuck_timeout < 1) return kCheckAlertStuck;
  if (alert.handoff_timeout < kAlertTargetTicks ||
      uint64_t(alert.handoff_timeout - kAlertTargetTicks) * cfg.ctrl.interval_cycles < cfg.vfseq.clk_timeout) {
    return kCheckAlertHandoff;
  }
  return LM_CHECK_NONE;
}

// Smallest legal bound for the reset costs and refill, rounded up to 16
uint32_t regs_model::didt_bound_reset(const model_size& size) {
  const uint32_t requesters = 2 * uint32_t(size.cores_per_rail());
  const uint32_t refill = (LM_DIDT_BUCKET_RESET >> 8) & 0xff;
  const uint32_t cost_max = std::max(LM_DIDT_COST_RESET & 0xff, (LM_DIDT_COST_RESET >> 8) & 0xff);
  const uint32_t rate = (requesters * cost_max + refill - 1) / refill;
  const uint32_t bound = 2 + std::max(requesters, rate);
  return (bound + 15) / 16 * 16;
}

// STATE
void regs_model::reset(const model_size& size) {
  size_ = size;
  build_map();
  shadow = decode(true);
  active = decode(false);
  applied_pulse = false;
  commit_pending = false;
  lock = false;
  snsif_bad_clr.assign(size.cores, false);
  therm_fault_clr.assign(size.cores, false);
  bad_clr_next.assign(size.cores, false);
  fault_clr_next.assign(size.cores, false);
  violation_clr.assign(size.rails, false);
  worst_clr.assign(size.rails, false);
  violation_clr_next.assign(size.rails, false);
  worst_clr_next.assign(size.rails, false);
  safe_core_clr.assign(size.cores, 0);
  safe_core_clr_next.assign(size.cores, 0);
  safe_rail_clr.assign(size.rails, 0);
  safe_rail_clr_next.assign(size.rails, 0);
  safe_pkg_clr = safe_pkg_clr_next = 0;
  safe_pop = safe_pop_next = false;
  safe_overflow_clr = safe_overflow_clr_next = false;
  last_config_write = -1000;
  deferrals = 0;
  table_dirty.assign(size.rails, false);
  table_pending.assign(size.rails, false);
  apply_check = 0;
  apply_index = 0;
  apply_count = 0;
  irq_status = 0;
  irq_enable = 0;
  irq_q = false;
  overrun = 0;
  energy_pkg = 0;
  energy_rail.assign(size.rails, 0);
  energy_pkg_snap = 0;
  energy_rail_snap.assign(size.rails, 0);
  resid.assign(size.cores, 0);
  resid_known.assign(size.cores, true);
  alert_trips.assign(size.rails, 0);
}

bool regs_model::is_config(uint32_t addr) const { return map_.count(addr) != 0; }

bool regs_model::write(uint32_t addr, uint32_t data, uint32_t strobe, write_effect& effect, uint64_t cycle,
                       bool table_refused) {
  effect = write_effect();
  if (addr & 3) return false;
  if (strobe != 0xf) return false;
  auto it = map_.find(addr);
  if (it != map_.end()) {
    if (it->second.lockable && lock) return false;
    const int rail = table_rail(addr);
    if (rail >= 0 && table_refused) return false;
    it->second.shadow = data & it->second.mask;
    shadow = decode(true);
    last_config_write = int64_t(cycle);
    if (rail >= 0) table_dirty[rail] = true;
    return true;
  }
  const int words = (size_.cores + 31) / 32;
  switch (addr) {
    case LM_COMMIT:
      if (data & 1) commit_pending = true;
      return true;
    case LM_LOCK:
      if (lock) return false;
      if (data & 1) lock = true;
      return true;
    case LM_IRQ_STATUS:
      effect.irq_clear = data & kIrqAllMask;
      return true;
    case LM_IRQ_ENABLE:
      irq_enable = data & kIrqAllMask;
      return true;
    case LM_DIDT_CLR:
      for (int r = 0; r < size_.rails; r++) {
        if ((data >> r) & 1) violation_clr_next[r] = true;
        if ((data >> (8 + r)) & 1) worst_clr_next[r] = true;
      }
      return true;
    case LM_OVERRUN:
      effect.overrun_clear = data & LM_OVERRUN_MASK;
      return true;
    default:
      break;
  }
  for (uint32_t u = 0; u < 4; u++) {
    if (addr == LM_DONE_CYCLE(u)) {
      effect.done_clear = 1u << u;
      return true;
    }
  }
  for (int w = 0; w < words; w++) {
    if (addr == LM_SNS_BAD_CLR(w) || addr == LM_THERM_FAULT_CLR(w)) {
      const bool bad = addr == LM_SNS_BAD_CLR(w);
      for (int i = 0; i < 32 && 32 * w + i < size_.cores; i++) {
        if ((data >> i) & 1) (bad ? bad_clr_next : fault_clr_next)[32 * w + i] = true;
      }
      return true;
    }
  }
  for (int c = 0; c < size_.cores; c++) {
    if (addr == LM_RESID(c)) {
      effect.resid_clear = c + 1;
      return true;
    }
  }
  if (addr >= kAlertTripsBase && addr < kAlertTripsBase + 4u * uint32_t(size_.rails)) {
    effect.trips_clear = int((addr - kAlertTripsBase) / 4) + 1;
    return true;
  }

  // Supervision: W1C records, log pop and overflow clear, pulsed in the next cycle
  if (addr >= kSafeCoreBase && addr < kSafeCoreBase + 4u * uint32_t(size_.cores)) {
    safe_core_clr_next[(addr - kSafeCoreBase) / 4] |= uint8_t(data & ((1u << kSafeCoreKinds) - 1));
    return true;
  }
  if (addr >= kSafeRailBase && addr < kSafeRailBase + 4u * uint32_t(size_.rails)) {
    safe_rail_clr_next[(addr - kSafeRailBase) / 4] |= uint8_t(data & ((1u << kSafeRailKinds) - 1));
    return true;
  }
  switch (addr) {
    case kSafePkgAddr:
      safe_pkg_clr_next |= uint8_t(data & ((1u << kSafeUnits) - 1));
      return true;
    case kSafeLogPopAddr:
      if (data & 1) safe_pop_next = true;
      return true;
    case kSafeLogOverflowAddr:
      safe_overflow_clr_next = true;
      return true;
    default:
      return false;
  }
}

bool regs_model::apply() {
  commit_pending = false;
  const config candidate = decode(true);
  uint32_t index = 0;
  const uint32_t failed = check_config(candidate, index);
  apply_check = failed;
  apply_index = failed ? index : 0;
  if (failed) {
    irq_set |= 1u << LM_IRQ_APPLY_REJECT_SHIFT;
    return false;
  }
  // A dirty table becomes pending instead of active, and lm_vfseq adopts it
  for (auto& entry : map_) {
    if (table_rail(entry.first) < 0) entry.second.active = entry.second.shadow;
  }
  for (int r = 0; r < size_.rails; r++) {
    if (!table_dirty[r]) continue;
    table_dirty[r] = false;
    table_pending[r] = true;
  }
  active = decode(false);
  apply_count = (apply_count + 1) & 0xffff;
  irq_set |= 1u << LM_IRQ_APPLY_DONE_SHIFT;
  return true;
}

// A clear completing in a cycle with a trip leaves the counter at 1.
// Returns whether any rail tripped, the interrupt source.
bool regs_model::count_trips(const std::vector<bool>& pulse, int clear) {
  bool any = false;
  for (int r = 0; r < size_.rails; r++) {
    any = any || pulse[r];
    if (clear == r + 1) {
      alert_trips[r] = pulse[r] ? 1 : 0;
    } else if (pulse[r] && alert_trips[r] < kAlertTripsMax) {
      alert_trips[r]++;
    }
  }
  return any;
}

int regs_model::table_rail(uint32_t addr) const {
  if (addr < LM_VF_TABLE(0, 0) || addr >= LM_VF_TABLE(size_.rails, 0)) return -1;
  return int((addr - LM_VF_TABLE(0, 0)) / (LM_VF_TABLE(1, 0) - LM_VF_TABLE(0, 0)));
}

// The adoption pulse copies the rail's shadow table into the active copy
void regs_model::adopt(int rail) {
  if (!table_pending[rail]) return;
  table_pending[rail] = false;
  for (int p = 0; p < 32; p++) {
    cfg_reg& reg = map_.at(LM_VF_TABLE(rail, p));
    reg.active = reg.shadow;
    active.vfseq.vf_ratio[rail][p] = reg.active & 0xff;
    active.vfseq.vf_vcode[rail][p] = (reg.active >> 8) & 0xff;
  }
}

bool regs_model::config_read(uint32_t addr, uint32_t& data) const {
  auto it = map_.find(addr);
  if (it != map_.end()) {
    data = it->second.shadow;
    return true;
  }
  if (addr >= LM_ACTIVE_OFFSET && addr < 2 * LM_ACTIVE_OFFSET) {
    it = map_.find(addr - LM_ACTIVE_OFFSET);
    if (it != map_.end()) {
      data = it->second.active;
      return true;
    }
  }
  return false;
}

}  // namespace lm
